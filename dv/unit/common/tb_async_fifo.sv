// Unit test of arp_async_fifo: three instances (8 x 8, 8 x 2, 32 x 16) run at once, each with its
// own random clocks, stalls and mid-traffic reset (see tb_fifo_test). Plusargs: +seed=<n>,
// +clk=apb_aon or +clk=aon_apb to pin the first phase's clocks. A simulated-time watchdog
// ends a hung test.
module tb_async_fifo;
  import tb_util_pkg::*;

  logic start;
  logic done_d8;
  logic done_d2;
  logic done_d16;

  tb_fifo_bench #(
      .WIDTH  (8),
      .DEPTH  (8),
      .N_ITEMS(3000),
      .NAME   ("fifo_8x8")
  ) u_d8 (
      .start_i(start),
      .done_o (done_d8)
  );

  tb_fifo_bench #(
      .WIDTH  (8),
      .DEPTH  (2),
      .N_ITEMS(1500),
      .NAME   ("fifo_8x2")
  ) u_d2 (
      .start_i(start),
      .done_o (done_d2)
  );

  tb_fifo_bench #(
      .WIDTH  (32),
      .DEPTH  (16),
      .N_ITEMS(3000),
      .NAME   ("fifo_32x16")
  ) u_d16 (
      .start_i(start),
      .done_o (done_d16)
  );

  initial begin
    int unsigned seed;
    start = 1'b0;
    seed  = seed_from_plusarg();
    $display("tb_async_fifo: seed %0d", seed);
    start = 1'b1;
    #1ns;  // every bench has cleared its done flag
    wait (done_d8 && done_d2 && done_d16);
    finish_test("tb_async_fifo");
  end

  initial begin
    #50ms;
    $fatal(1, "tb_async_fifo: watchdog: simulation time limit reached");
  end
endmodule
