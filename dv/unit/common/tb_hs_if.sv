// Both sides of one arp_hs_cdc under test (data padded to 32 bits).
interface tb_hs_if;
  logic        src_clk;
  logic        src_rst_n;
  logic        src_valid;
  logic        src_ready;
  logic [31:0] src_data;
  logic        dst_clk;
  logic        dst_rst_n;
  logic        dst_valid;
  logic        dst_ready;
  logic [31:0] dst_data;
endinterface
