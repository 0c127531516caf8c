// One arp_clk_mux under test with its sources and test object; runs only when enabled_i, and
// done_o rises when its test has finished (at once when not enabled).
module tb_mux_bench #(
    parameter int unsigned NUM_SRC  = 2,
    parameter int unsigned N_SWITCH = 60,
    parameter string       NAME     = "mux"
) (
    input  logic start_i,
    input  logic enabled_i,
    output logic done_o
);
  import tb_mux_pkg::*;

  localparam int unsigned SEL_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;

  tb_src_clk_if u_clk ();
  tb_mux_if u_if ();

  logic [NUM_SRC-1:0] en;

  assign u_if.en = 16'(en);

  arp_clk_mux #(
      .NUM_SRC(NUM_SRC)
  ) u_dut (
      .clk_i  (u_clk.clk[NUM_SRC-1:0]),
      .rst_ni (u_if.rst_n),
      .sel_i  (u_if.sel[SEL_W-1:0]),
      .force_i(u_if.force_rel),
      .clk_o  (u_if.clk_o),
      .en_o   (en)
  );

  tb_mux_test test;

  initial begin
    done_o     = 1'b0;
    // reset high at time 0: the test's first assertion is an edge for the asynchronous reset
    u_if.rst_n = 1'b1;
    u_clk.clk  = '0;
    wait (start_i);
    if (enabled_i) begin
      test = new(NAME, u_if, u_clk, NUM_SRC, N_SWITCH);
      test.run();
    end
    done_o = 1'b1;
  end
endmodule
