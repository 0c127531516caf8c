// Unit test of arp_hs_cdc: two instances (12 bits with a non-zero RESET_VAL, 32 bits with the
// default) run at once, each with its own random clocks, gaps, stalls and mid-traffic reset (see
// tb_hs_test). Plusarg: +seed=<n>. A simulated-time watchdog ends a hung test.
module tb_hs_cdc;
  import tb_util_pkg::*;

  logic start;
  logic done_w12;
  logic done_w32;

  tb_hs_bench #(
      .WIDTH    (12),
      .RESET_VAL(12'ha53),
      .N_ITEMS  (1500),
      .NAME     ("hs_w12")
  ) u_w12 (
      .start_i(start),
      .done_o (done_w12)
  );

  tb_hs_bench #(
      .WIDTH  (32),
      .N_ITEMS(1500),
      .NAME   ("hs_w32")
  ) u_w32 (
      .start_i(start),
      .done_o (done_w32)
  );

  initial begin
    int unsigned seed;
    start = 1'b0;
    seed  = seed_from_plusarg();
    $display("tb_hs_cdc: seed %0d", seed);
    start = 1'b1;
    #1ns;  // every bench has cleared its done flag
    wait (done_w12 && done_w32);
    finish_test("tb_hs_cdc");
  end

  initial begin
    #50ms;
    $fatal(1, "tb_hs_cdc: watchdog: simulation time limit reached");
  end
endmodule
