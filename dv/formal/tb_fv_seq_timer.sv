// Simulation of the sequencer timers' formal wrapper (fv_seq_timer): random loads, ticks, waits,
// restarts and limits (small values mostly, so that delays complete and waits expire). Every
// property of the wrapper is checked in every cycle and every cover must be hit.
// Plusargs: +seed=<n>, +cycles=<n>.
module tb_fv_seq_timer;
  import arp_pkg::*;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 dly_load;
  logic [    DLY_W-1:0] dly_val;
  logic                 dly_tick;
  logic                 dly_done;
  logic                 to_wait;
  logic                 to_restart;
  logic [TIMEOUT_W-1:0] to_limit;
  logic                 to_expired;

  always #5 clk = ~clk;

  fv_seq_timer u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dly_load_i  (dly_load),
      .dly_val_i   (dly_val),
      .dly_tick_i  (dly_tick),
      .dly_done_o  (dly_done),
      .to_wait_i   (to_wait),
      .to_restart_i(to_restart),
      .to_limit_i  (to_limit),
      .to_expired_o(to_expired)
  );

  initial begin
    int unsigned seed;
    int unsigned cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    rst_n      = 1'b0;
    dly_load   = 1'b0;
    dly_val    = '0;
    dly_tick   = 1'b0;
    to_wait    = 1'b0;
    to_restart = 1'b0;
    to_limit   = TIMEOUT_W'(4);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      dly_load = ($urandom_range(15) == 0);
      dly_val  = ($urandom_range(9) == 0) ? DLY_W'($urandom()) : DLY_W'($urandom_range(6));
      dly_tick = ($urandom_range(1) == 0);
      if ($urandom_range(7) == 0) to_wait = ~to_wait;
      to_restart = ($urandom_range(19) == 0);
      if ($urandom_range(29) == 0) begin
        to_limit = ($urandom_range(9) == 0) ? TIMEOUT_W'($urandom()) :
            TIMEOUT_W'($urandom_range(8));
      end
    end
    @(negedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
