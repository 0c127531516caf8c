// Ports of one arp_clk_gen under test: the aon side (control and status structs), QACCEPTn and
// the two output clocks. The sources and aon_clk come from a tb_src_clk_if.
interface tb_cg_if;
  import arp_pkg::*;
  logic            aon_clk;
  logic            aon_rst_n;
  logic            dft_test_en;
  arp_clkgen_ctl_t ctl;
  arp_clkgen_sts_t sts;
  logic            qacceptn;
  logic            clk_o;
  logic            clk_free;
endinterface
