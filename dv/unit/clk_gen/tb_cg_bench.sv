// One arp_clk_gen under test with its sources, aon_clk and test object; runs only when
// enabled_i, and done_o rises when its test has finished (at once when not enabled).
module tb_cg_bench #(
    parameter int unsigned NUM_SRC = 3,
    parameter int unsigned N_OPS   = 60,
    parameter string       NAME    = "clk_gen"
) (
    input  logic start_i,
    input  logic enabled_i,
    output logic done_o
);
  import tb_cg_pkg::*;

  tb_src_clk_if u_clk ();
  tb_cg_if u_if ();

  assign u_if.aon_clk = u_clk.clk[15];

  arp_clk_gen #(
      .NUM_SRC(NUM_SRC)
  ) u_dut (
      .aon_clk_i    (u_if.aon_clk),
      .aon_rst_ni   (u_if.aon_rst_n),
      .src_clk_i    (u_clk.clk[NUM_SRC-1:0]),
      .dft_test_en_i(u_if.dft_test_en),
      .ctl_i        (u_if.ctl),
      .sts_o        (u_if.sts),
      .qacceptn_i   (u_if.qacceptn),
      .droop_i      (1'b0),
      .thr_en_i     (1'b0),
      .thr_hold_i   (1'b0),
      .clk_o        (u_if.clk_o),
      .clk_free_o   (u_if.clk_free)
  );

  tb_cg_test test;

  initial begin
    done_o         = 1'b0;
    // reset high at time 0: the test's first assertion is an edge for the asynchronous reset
    u_if.aon_rst_n = 1'b1;
    u_clk.clk      = '0;
    wait (start_i);
    if (enabled_i) begin
      test = new(NAME, u_if, u_clk, NUM_SRC, N_OPS);
      test.run();
    end
    done_o = 1'b1;
  end
endmodule
