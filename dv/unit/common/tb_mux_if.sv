// Control and outputs of one arp_clk_mux under test (up to 16 sources).
interface tb_mux_if;
  logic        rst_n;
  logic [ 3:0] sel;
  logic        force_rel;
  logic        clk_o;
  logic [15:0] en;
endinterface
