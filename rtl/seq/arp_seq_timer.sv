// Switch sequencer timers: programmable delay and acknowledge timeout.
// Function : delay counter: loaded with a count of delay ticks, counts dly_tick_i pulses down;
//            dly_done_o marks the cycle that completes the delay (count zero, or one with a tick
//            in this cycle). Timeout counter: counts the cycles of the current acknowledge wait;
//            to_expired_o marks the cycle in which the wait has lasted to_limit_i cycles without
//            its acknowledge (limit zero: never).
// Latency  : delay of n ticks loaded at the edge into cycle a, tick every cycle: dly_done_o in
//            cycle a+n-1 (n >= 1), or in cycle a (n = 0). Wait starting in cycle w, limit L:
//            to_expired_o in cycle w+L-1.
// Handshake: none (dly_load_i and to_restart_i are single-cycle commands).
module arp_seq_timer
  import arp_pkg::*;
(
    // Clock and reset
    input  logic                 aon_clk_i,
    input  logic                 aon_rst_ni,    // also sampled by assertions
    // Delay counter
    input  logic                 dly_load_i,    // load dly_val_i at the end of this cycle
    input  logic [    DLY_W-1:0] dly_val_i,
    input  logic                 dly_tick_i,    // delay tick pulse
    output logic                 dly_done_o,
    // Acknowledge timeout
    input  logic                 to_wait_i,     // waiting, and the acknowledge is not there
    input  logic                 to_restart_i,  // a new wait starts in the next cycle
    input  logic [TIMEOUT_W-1:0] to_limit_i,
    output logic                 to_expired_o
);

  `include "arp_assert.svh"

  localparam logic [TIMEOUT_W-1:0] TO_MAX = '1;

  // ----------------------------------------------------------------------------------------------
  // Delay counter
  // ----------------------------------------------------------------------------------------------
  logic [DLY_W-1:0] dly_cnt_q;
  logic [DLY_W-1:0] dly_cnt_d;

  always_comb begin
    dly_cnt_d = dly_cnt_q;
    if (dly_load_i) begin
      dly_cnt_d = dly_val_i;
    end else if (dly_tick_i && dly_cnt_q != '0) begin
      dly_cnt_d = dly_cnt_q - 1'b1;
    end
  end

  assign dly_done_o = (dly_cnt_q == '0) || (dly_cnt_q == DLY_W'(1) && dly_tick_i);

  // ----------------------------------------------------------------------------------------------
  // Timeout counter: cycles of the current wait before this one
  // ----------------------------------------------------------------------------------------------
  logic [TIMEOUT_W-1:0] to_cnt_q;
  logic [TIMEOUT_W-1:0] to_cnt_d;

  always_comb begin
    if (to_restart_i || !to_wait_i) begin
      to_cnt_d = '0;
    end else if (to_cnt_q != TO_MAX) begin
      to_cnt_d = to_cnt_q + 1'b1;
    end else begin
      to_cnt_d = to_cnt_q;
    end
  end

  // This cycle is the L-th of the wait: to_cnt_q == L - 1 (>= for a limit lowered mid-wait)
  assign to_expired_o = to_wait_i && (to_limit_i != '0) && (to_cnt_q >= (to_limit_i - 1'b1));

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      dly_cnt_q <= '0;
      to_cnt_q  <= '0;
    end else begin
      dly_cnt_q <= dly_cnt_d;
      to_cnt_q  <= to_cnt_d;
    end
  end

  `ARP_ASSERT_KNOWN(a_dly_done_known, dly_done_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_to_expired_known, to_expired_o, aon_clk_i, aon_rst_ni)

endmodule
