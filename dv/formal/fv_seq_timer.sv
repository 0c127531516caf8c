// Formal wrapper of the switch sequencer's timers (arp_seq_timer), also run in simulation.
// Function : properties of the specification's timer rules (switch sequencer microarchitecture,
//            "Timers") against a model of the ports: the delay loaded and the ticks seen since
//            the load, and the length of the current acknowledge wait. Every input is free.
// Latency  : none (the outputs are checked in the cycle they refer to).
// Handshake: none.
module fv_seq_timer
  import arp_pkg::*;
(
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Delay counter
    input  logic                 dly_load_i,
    input  logic [    DLY_W-1:0] dly_val_i,
    input  logic                 dly_tick_i,
    output logic                 dly_done_o,
    // Acknowledge timeout
    input  logic                 to_wait_i,
    input  logic                 to_restart_i,
    input  logic [TIMEOUT_W-1:0] to_limit_i,
    output logic                 to_expired_o
);

  `include "fv_prop.svh"

arp_seq_timer u_dut (
      .aon_clk_i   (clk_i),
      .aon_rst_ni  (rst_ni),
      .dly_load_i  (dly_load_i),
      .dly_val_i   (dly_val_i),
      .dly_tick_i  (dly_tick_i),
      .dly_done_o  (dly_done_o),
      .to_wait_i   (to_wait_i),
      .to_restart_i(to_restart_i),
      .to_limit_i  (to_limit_i),
      .to_expired_o(to_expired_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Model. Delay: n loaded at the end of a cycle; the delay is done in every cycle in which the
  // ticks seen since the load, this cycle's included, number n or more (zero ticks for n = 0,
  // also after reset). Timeout: the wait's length is the number of cycles in a row, this one
  // included, with to_wait_i high since a restart; it has expired once that length reaches the
  // limit (limit zero: never).
  // ----------------------------------------------------------------------------------------------
  logic [    DLY_W-1:0] dly_n_q;  // delay loaded
  logic [    DLY_W-1:0] ticks_q;  // ticks seen since the load, before this cycle (saturating)
  logic [      DLY_W:0] ticks_now;
  logic [  TIMEOUT_W:0] wait_len_q;  // cycles of the current wait before this one (saturating)
  logic [  TIMEOUT_W:0] wait_len;  // this cycle included
  logic                 restart_q;  // a restart was asked in the previous cycle
  logic [TIMEOUT_W-1:0] limit_q;

  localparam logic [DLY_W-1:0] TICKS_MAX = '1;
  localparam logic [TIMEOUT_W:0] LEN_MAX = '1;

  assign ticks_now = (DLY_W + 1)'(ticks_q) + (DLY_W + 1)'(dly_tick_i);
  always_comb begin
    if (!to_wait_i) wait_len = '0;
    else if (restart_q) wait_len = (TIMEOUT_W + 1)'(1);
    else if (wait_len_q == LEN_MAX) wait_len = LEN_MAX;
    else wait_len = wait_len_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dly_n_q    <= '0;
      ticks_q    <= '0;
      wait_len_q <= '0;
      restart_q  <= 1'b0;
      limit_q    <= '0;
    end else begin
      if (dly_load_i) begin
        dly_n_q <= dly_val_i;
        ticks_q <= '0;
      end else if (dly_tick_i && ticks_q != TICKS_MAX) begin
        ticks_q <= ticks_q + 1'b1;
      end
      wait_len_q <= wait_len;
      restart_q  <= to_restart_i;
      limit_q    <= to_limit_i;
    end
  end

  `FV_RESET_FIRST(clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------------------------
  // The delay is done exactly when the ticks since the load reach the delay loaded
  `FV_ASSERT(p_dly_done, dly_done_o == (ticks_now >= (DLY_W + 1)'(dly_n_q)), clk_i, rst_ni)
  // The wait expires exactly once it has lasted the limit (limit zero: never)
  logic expired;  // the wait has lasted its limit
  assign expired = to_wait_i && (to_limit_i != '0) && (wait_len >= (TIMEOUT_W + 1)'(to_limit_i));

  `FV_ASSERT(p_to_expired, to_expired_o == expired, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Proof lemmas: the model's counts against the counters (they name the unit's registers)
  // ----------------------------------------------------------------------------------------------
  logic dly_ok;
  logic to_ok;

  assign dly_ok = (ticks_q >= dly_n_q) ? (u_dut.dly_cnt_q == '0) :
      (u_dut.dly_cnt_q == DLY_W'(dly_n_q - ticks_q));
  assign to_ok = restart_q ? (u_dut.to_cnt_q == '0) :
      ((wait_len_q >= (TIMEOUT_W + 1)'({TIMEOUT_W{1'b1}})) ? (u_dut.to_cnt_q == '1) :
      ((TIMEOUT_W + 1)'(u_dut.to_cnt_q) == wait_len_q));

  `FV_ASSERT(l_dly, dly_ok, clk_i, rst_ni)
  `FV_ASSERT(l_to, to_ok, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Covers
  // ----------------------------------------------------------------------------------------------
  `FV_COVER(c_dly_done_late, dly_done_o && (dly_n_q >= DLY_W'(3)) && !dly_load_i, clk_i, rst_ni)
  `FV_COVER(c_to_expired, to_expired_o && (to_limit_i >= TIMEOUT_W'(3)), clk_i, rst_ni)
  `FV_COVER(c_to_limit_lowered, to_expired_o && (to_limit_i < limit_q), clk_i, rst_ni)

endmodule
