// Thermal emergency sequencer.
// Function : started by a critical flag rising on an enabled sensor or by a TH_TRIG command; runs
//            once until power-on reset and cannot be cancelled. Step 1 (EMG_DVFS): emerg_o high to
//            every DVFS controller until every emg_done_i is high. Step 2 (EMG_PD_OFF): the OFF
//            request of every domain in the mask sampled at the step's start, until every masked
//            domain reports settled OFF. Step 3 (EMG_TRIPPED): trip_o and thermtrip_o high. A
//            non-zero trip timeout enters step 3 once 16 x timeout cycles have passed from the
//            start. emerg_o and the OFF requests stay high once raised.
// Latency  : start pulse in cycle c: step 1 and emerg_o from c+1. Step end condition in cycle c:
//            next step (and its outputs, status and event) from c+1; step 2 ends in its first
//            cycle at the earliest. Sequence started in cycle s: step 3 by timeout T from s + 16 T.
// Handshake: emerg_o / emg_done_i level (emg_done_i high only while emerg_o is high); off request
//            / pd_off_i level: pd_off_i[d] is high only once domain d's policy unit shows the OFF
//            request as its effective target, settled OFF and not in FAULT (so it never predates
//            the request it answers).
module arp_emg_seq
  import arp_pkg::*;
#(
    parameter int unsigned NUM_DVFS = 1,
    parameter int unsigned NUM_PD   = 3
) (
    // Clock and reset (power-on only: the sequence runs once until power-on reset)
    input  logic                           aon_clk_i,
    input  logic                           aon_rst_ni,   // also sampled by assertions
    // Configuration from the register file
    input  logic            [  NUM_PD-1:0] mask_i,       // TH_EMG_MASK
    input  arp_emg_timing_t                timing_i,
    // Start causes (one-cycle pulses)
    input  logic                           crit_i,       // a critical flag rose on a sensor
    input  logic                           trig_i,       // TH_TRIG written with the key
    // DVFS controllers
    output logic                           emerg_o,
    input  logic            [NUM_DVFS-1:0] emg_done_i,
    // Policy units
    output arp_emg_pd_t                    emg_pd_o,
    input  logic            [  NUM_PD-1:0] pd_off_i,     // domain settled OFF
    // Trip to the reset controller and the board (the same flop)
    output logic                           trip_o,
    output logic                           thermtrip_o,
    // Status and one-cycle events to the register file
    output arp_emg_sts_t                   sts_o,
    output arp_emg_evt_t                   evt_o
);

  `include "arp_assert.svh"

  localparam int unsigned TICK_W = 4;  // trip timeout unit: 2^TICK_W cycles
  localparam int unsigned CNT_W = TRIP_TO_W + TICK_W;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_dvfs
    $error("arp_emg_seq: NUM_DVFS out of range");
  end
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_pd
    $error("arp_emg_seq: NUM_PD out of range");
  end

  arp_emg_step_e              step_q;
  arp_emg_step_e              step_d;
  logic          [ CNT_W-1:0] cnt_q;  // cycles since the start (saturating)
  logic          [ CNT_W-1:0] cnt_d;
  logic          [NUM_PD-1:0] off_q;  // OFF requests: the mask sampled at step 2's start
  logic                       off_load;
  logic                       emerg_q;
  logic                       trip_q;
  logic                       by_trig_q;
  logic                       by_timeout_q;
  logic                       by_timeout_d;
  arp_emg_evt_t               evt_q;
  arp_emg_evt_t               evt_d;
  logic                       timeout;  // this cycle is the last before the trip timeout
  logic                       dvfs_low;  // every DVFS domain done
  logic                       pd_all_off;  // every masked domain settled OFF

  // ----------------------------------------------------------------------------------------------
  // Step conditions
  // ----------------------------------------------------------------------------------------------
  logic          [ CNT_W-1:0] limit;  // 16 x trip timeout
  assign limit      = {timing_i.trip_timeout, TICK_W'(0)};
  assign timeout    = (timing_i.trip_timeout != '0) && (cnt_q >= (limit - 1'b1));
  assign dvfs_low   = &emg_done_i;
  // pd_off_i carries its own acknowledgement of the OFF request (the domain's effective target
  // is OFF in it), so it is trusted from the first cycle of step 2.
  assign pd_all_off = &(pd_off_i | ~off_q);

  // ----------------------------------------------------------------------------------------------
  // Step order: IDLE -> DVFS -> PD_OFF -> TRIPPED, or straight to TRIPPED on the timeout. A
  // normal end of step 2 in the timeout's cycle counts as normal.
  // ----------------------------------------------------------------------------------------------
  always_comb begin
    step_d       = step_q;
    by_timeout_d = by_timeout_q;
    evt_d        = '0;
    off_load     = 1'b0;
    unique case (step_q)
      EMG_IDLE: begin
        if (crit_i || trig_i) begin
          step_d        = EMG_DVFS;
          evt_d.started = 1'b1;
        end
      end
      EMG_DVFS: begin
        if (timeout) begin
          step_d       = EMG_TRIPPED;
          by_timeout_d = 1'b1;
          evt_d.trip   = 1'b1;
        end else if (dvfs_low) begin
          step_d         = EMG_PD_OFF;
          off_load       = 1'b1;
          evt_d.dvfs_low = 1'b1;
        end
      end
      EMG_PD_OFF: begin
        if (pd_all_off) begin
          step_d       = EMG_TRIPPED;
          evt_d.pd_off = 1'b1;
          evt_d.trip   = 1'b1;
        end else if (timeout) begin
          step_d       = EMG_TRIPPED;
          by_timeout_d = 1'b1;
          evt_d.trip   = 1'b1;
        end
      end
      default: step_d = EMG_TRIPPED;  // held until power-on reset
    endcase
  end

  // ----------------------------------------------------------------------------------------------
  // Counter: cycles from the start (step 1's first cycle has count 0)
  // ----------------------------------------------------------------------------------------------
  always_comb begin
    cnt_d = cnt_q;
    if (step_q == EMG_IDLE) begin
      cnt_d = '0;
    end else if (cnt_q != CNT_MAX) begin
      cnt_d = cnt_q + 1'b1;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      step_q       <= EMG_IDLE;
      cnt_q        <= '0;
      emerg_q      <= 1'b0;
      trip_q       <= 1'b0;
      by_trig_q    <= 1'b0;
      by_timeout_q <= 1'b0;
      evt_q        <= '0;
    end else begin
      step_q       <= step_d;
      cnt_q        <= cnt_d;
      emerg_q      <= emerg_q || (step_d != EMG_IDLE);
      trip_q       <= trip_q || (step_d == EMG_TRIPPED);
      by_trig_q    <= by_trig_q || (step_q == EMG_IDLE && trig_i);
      by_timeout_q <= by_timeout_d;
      evt_q        <= evt_d;
    end
  end

  // OFF requests: loaded once, at step 2's start (control: reset, never cleared afterwards)
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      off_q <= '0;
    end else if (off_load) begin
      off_q <= mask_i;
    end
  end

  assign emerg_o             = emerg_q;
  assign emg_pd_o.off        = MAX_PD'(off_q);
  assign emg_pd_o.retry_ival = timing_i.retry_ival;
  assign emg_pd_o.frozen     = trip_q;
  assign trip_o              = trip_q;
  assign thermtrip_o         = trip_q;
  assign sts_o.step          = step_q;
  assign sts_o.by_timeout    = by_timeout_q;
  assign sts_o.by_trig       = by_trig_q;
  assign evt_o               = evt_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // The step never goes back.
  `ARP_ASSERT(a_step_monotonic, step_q >= $past(step_q), aon_clk_i, aon_rst_ni)
  // Steps are taken in order; only the trip (timeout) skips step 2.
  `ARP_ASSERT(a_step_order, step_q == $past(step_q)
              || step_q == EMG_TRIPPED || 2'(step_q) == 2'($past(step_q)) + 2'd1, aon_clk_i,
              aon_rst_ni)
  // Once high, the trip, the emergency and each OFF request stay high.
  `ARP_ASSERT(a_trip_stays, $past(trip_q) |-> trip_q, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_emerg_stays, $past(emerg_q) |-> emerg_q, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_off_stays, (off_q & $past(off_q)) == $past(off_q), aon_clk_i, aon_rst_ni)
  // The trip follows the step; emerg is high from step 1 on.
  `ARP_ASSERT_EXPR(a_trip_step, trip_q == (step_q == EMG_TRIPPED), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_emerg_step, emerg_q == (step_q != EMG_IDLE), aon_clk_i, aon_rst_ni)
  // An OFF request only once step 1 has completed (step 2 entered).
  `ARP_ASSERT(a_off_after_dvfs, $rose(|off_q) |-> $past(step_q == EMG_DVFS && dvfs_low), aon_clk_i,
              aon_rst_ni)
  `ARP_ASSERT_EXPR(a_off_in_step, off_q == '0 || step_q inside {EMG_PD_OFF, EMG_TRIPPED},
                   aon_clk_i, aon_rst_ni)
  // Step 2 ends normally only with every masked domain settled OFF (no fixed wait assumed).
  `ARP_ASSERT(a_pd_off_end, (step_q == EMG_TRIPPED) && $past(step_q == EMG_PD_OFF)
                            && !by_timeout_q |-> $past(&(pd_off_i | ~off_q)), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_trip_known, thermtrip_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_step_known, step_q, aon_clk_i, aon_rst_ni)

endmodule
