// One arp_async_fifo under test with its clocks and test object; done_o rises when its test
// has finished.
module tb_fifo_bench #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned N_ITEMS = 2000,
    parameter string       NAME    = "fifo"
) (
    input  logic start_i,
    output logic done_o
);
  import tb_fifo_pkg::*;

  tb_src_clk_if u_clk ();
  tb_fifo_if u_if ();

  logic [WIDTH-1:0] rdata;

  assign u_if.wclk  = u_clk.clk[0];
  assign u_if.rclk  = u_clk.clk[1];
  assign u_if.rdata = 32'(rdata);

  arp_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wclk_i  (u_if.wclk),
      .wrst_ni (u_if.wrst_n),
      .wvalid_i(u_if.wvalid),
      .wready_o(u_if.wready),
      .wdata_i (u_if.wdata[WIDTH-1:0]),
      .rclk_i  (u_if.rclk),
      .rrst_ni (u_if.rrst_n),
      .rvalid_o(u_if.rvalid),
      .rready_i(u_if.rready),
      .rdata_o (rdata)
  );

  tb_fifo_test test;

  initial begin
    done_o      = 1'b0;
    // reset high at time 0: the test's first assertion is an edge for the asynchronous resets
    u_if.wrst_n = 1'b1;
    u_if.rrst_n = 1'b1;
    u_clk.clk   = '0;
    wait (start_i);
    test = new(NAME, u_if, u_clk, WIDTH, DEPTH, N_ITEMS);
    test.run();
    done_o = 1'b1;
  end
endmodule
