// One arp_hs_cdc under test with its clocks and test object; done_o rises when its test has
// finished.
module tb_hs_bench #(
    parameter int unsigned             WIDTH     = 8,
    parameter logic        [WIDTH-1:0] RESET_VAL = '0,
    parameter int unsigned             N_ITEMS   = 1000,
    parameter string                   NAME      = "hs"
) (
    input  logic start_i,
    output logic done_o
);
  import tb_hs_pkg::*;

  tb_src_clk_if u_clk ();
  tb_hs_if u_if ();

  logic [WIDTH-1:0] dst_data;

  assign u_if.src_clk  = u_clk.clk[0];
  assign u_if.dst_clk  = u_clk.clk[1];
  assign u_if.dst_data = 32'(dst_data);

  arp_hs_cdc #(
      .WIDTH    (WIDTH),
      .RESET_VAL(RESET_VAL)
  ) u_dut (
      .src_clk_i  (u_if.src_clk),
      .src_rst_ni (u_if.src_rst_n),
      .src_valid_i(u_if.src_valid),
      .src_ready_o(u_if.src_ready),
      .src_data_i (u_if.src_data[WIDTH-1:0]),
      .dst_clk_i  (u_if.dst_clk),
      .dst_rst_ni (u_if.dst_rst_n),
      .dst_valid_o(u_if.dst_valid),
      .dst_ready_i(u_if.dst_ready),
      .dst_data_o (dst_data)
  );

  tb_hs_test test;

  initial begin
    done_o         = 1'b0;
    // reset high at time 0: the test's first assertion is an edge for the asynchronous resets
    u_if.src_rst_n = 1'b1;
    u_if.dst_rst_n = 1'b1;
    u_clk.clk      = '0;
    wait (start_i);
    test = new(NAME, u_if, u_clk, WIDTH, 32'(RESET_VAL), N_ITEMS);
    test.run();
    done_o = 1'b1;
  end
endmodule
