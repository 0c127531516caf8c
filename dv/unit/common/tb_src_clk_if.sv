// Test-bench clock sources: up to 16 free-running clocks driven by tb_clk_src objects.
interface tb_src_clk_if;
  logic [15:0] clk;
endinterface
