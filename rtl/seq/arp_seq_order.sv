// Switch sequencer ordering stages: the state machine of one domain's transitions.
// Function : keeps the hardware mode (OFF at reset) and the ordering stage (arp_seq_ph_e); splits
//            a request into legs (a pair through ON: up to ON, then down); orders a down leg's
//            clock stop, isolation, retention save and reset before its steps, an up leg's clock
//            open, restore, reset release and isolation off after them; takes a cancel before a
//            down leg's first switch step and undoes its stages by the way up from the clocks'
//            opening (answer ABORTED, mode ON, the stage); answers the request (DONE, DENIED,
//            FAULT, ABORTED); enters FAULT on a timeout and runs the fault clear. Controls,
//            waits and steps are the sibling modules'.
// Latency  : request seen in cycle 0: an up or lower leg's first step starts in cycle 0, a down
//            leg's clock stop is requested in cycle 1; each stage hand-off one cycle; the answer
//            one cycle after the completion is seen.
// Handshake: req_i / rsp_o four-phase (result valid with ack; the acknowledge falls after the
//            request); ph_o / ph_next_o are the present and next stage for the controls and the
//            waits; steps_load_o and steps_start_o are one-cycle commands to the step engine.
module arp_seq_order
  import arp_pkg::*;
(
    // Clock and reset
    input  logic                       aon_clk_i,
    input  logic                       aon_rst_ni,     // also sampled by assertions
    // Policy unit: transition request and result, fault clear pulse
    input  arp_seq_req_t               req_i,
    output arp_seq_rsp_t               rsp_o,
    input  logic                       fault_clr_i,
    // Delays of the ordering stages (delay ticks): STEP_ISO, STEP_SAVE, STEP_RESTORE
    input  logic           [DLY_W-1:0] dly_iso_i,
    input  logic           [DLY_W-1:0] dly_save_i,
    input  logic           [DLY_W-1:0] dly_restore_i,
    // Shared timers: a stage's delay load, the delay done, the acknowledge timeout expired
    output logic                       ph_dly_load_o,
    output logic           [DLY_W-1:0] ph_dly_val_o,
    input  logic                       dly_done_i,
    input  logic                       to_expired_i,
    // Clock controller state and deny, reset acknowledge
    input  arp_clk_dom_e               clk_state_i,
    input  logic                       clk_denied_i,
    input  logic                       rst_ack_i,
    // Controls as they are (arp_seq_ctrl flops): isolation, reset request, clock request
    input  logic                       iso_i,
    input  logic                       rst_req_i,
    input  arp_clk_dom_e               clk_req_i,
    // Stage and what the transition does, for the controls and the waits
    output arp_seq_ph_e                ph_o,
    output arp_seq_ph_e                ph_next_o,
    output logic                       leg_up_o,       // current leg ends in ON
    output logic                       undo_o,         // a cancel was taken: its undo runs
    output logic                       clr_start_o,    // a fault clear starts now
    // Step engine: leg list load, start and end; the chains' fault hold, clear and idle
    output logic                       steps_load_o,
    output arp_step_list_t             steps_list_o,
    output logic                       steps_start_o,
    input  logic                       steps_end_i,
    output logic                       chain_flt_o,
    output logic                       chain_clr_o,
    input  logic                       lgc_idle_i,
    input  logic                       ram_idle_i,
    // Fault report (arp_seq_wait)
    input  arp_step_e                  fault_step_i,
    input  arp_fault_e                 fault_code_i
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------------------------
  arp_seq_ph_e ph_q;
  arp_seq_ph_e ph_d;
  arp_mode_e mode_q;  // hardware mode: changes when a leg of a transition completes
  arp_mode_e mode_d;
  arp_mode_e tgt_q;  // target of the request
  arp_mode_e tgt_d;
  arp_mode_e leg_from_q;  // current leg: from -> to (a direct pair of the step table)
  arp_mode_e leg_from_d;
  arp_mode_e leg_to_q;
  arp_mode_e leg_to_d;
  logic via_q;  // a second leg ON -> tgt follows the current one
  logic via_d;
  logic go_q;  // start the first step of a down leg in this cycle
  logic go_d;

  // Cancel: the stage a cancel was taken in while its undo runs (ABORT_NONE otherwise), and the
  // stage reported with an ABORTED answer
  arp_abort_stage_e cncl_q;
  arp_abort_stage_e cncl_d;
  arp_abort_stage_e ab_stage_q;
  arp_abort_stage_e ab_stage_d;

  // Response
  logic ack_q;
  logic ack_d;
  arp_result_e result_q;
  arp_result_e result_d;
  logic fault_q;
  logic fault_d;
  logic clr_fail_q;  // a fault clear was abandoned in the previous cycle
  logic clr_fail_d;

  // Delay load of a stage
  logic ph_dly_load;
  logic [DLY_W-1:0] ph_dly_val;

  // ----------------------------------------------------------------------------------------------
  // Decoded conditions
  // ----------------------------------------------------------------------------------------------
  logic new_req;  // a request not yet answered
  logic clk_stopped;
  logic clk_open;
  logic clk_run;
  logic clk_denied;
  logic leg_up;  // current leg ends in ON
  logic to_full_ret;  // current leg goes down to FULL_RET
  logic from_full_ret;  // current leg comes up from FULL_RET

  assign new_req       = req_i.req && !ack_q;
  assign clk_stopped   = (clk_state_i == CLKD_STOP);
  assign clk_open      = (clk_state_i == CLKD_OPEN);
  assign clk_run       = (clk_state_i == CLKD_RUN);
  assign clk_denied    = clk_denied_i;
  assign leg_up        = (leg_to_q == MODE_ON);
  assign to_full_ret   = (leg_to_q == MODE_FULL_RET);
  assign from_full_ret = (leg_from_q == MODE_FULL_RET);

  // Delays of the ordering stages; the retention strobes last at least one tick
  logic             dly_done;  // the delay counter's done
  logic [DLY_W-1:0] dly_iso;
  logic [DLY_W-1:0] dly_save;
  logic [DLY_W-1:0] dly_restore;

  assign dly_done    = dly_done_i;
  assign dly_iso     = dly_iso_i;
  assign dly_save    = (dly_save_i == '0) ? DLY_W'(1) : dly_save_i;
  assign dly_restore = (dly_restore_i == '0) ? DLY_W'(1) : dly_restore_i;

  // ----------------------------------------------------------------------------------------------
  // Leg taken by a request seen in PH_IDLE: the first leg of the pair, from the hardware mode.
  // An up or lower leg starts its first step in the cycle the request is seen (idle_go).
  // ----------------------------------------------------------------------------------------------
  arp_mode_e      req_leg_to;
  arp_step_list_t req_steps;
  logic           idle_go;
  logic           via_next;  // the up leg of a pair through ON ends: load the down leg

  assign req_leg_to = arp_pair_via_on(mode_q, req_i.mode) ? MODE_ON : req_i.mode;
  assign req_steps = arp_step_list(mode_q, req_leg_to);
  assign idle_go    = (ph_q == PH_IDLE) && new_req && (req_i.mode != mode_q) &&
      !(mode_q == MODE_ON && req_leg_to != MODE_ON);

  // Step engine commands: a down leg's list is loaded when the request is taken and its first
  // step starts in the first cycle of PH_STEP (go_q); an up or lower leg's list is loaded and
  // started in the request's cycle; the second leg of a pair through ON is loaded when the up leg
  // ends.
  assign steps_load_o = (ph_q == PH_IDLE && new_req && req_i.mode != mode_q) || via_next;
  assign steps_list_o = (ph_q == PH_IDLE) ? req_steps : arp_step_list(MODE_ON, tgt_q);
  assign steps_start_o = idle_go || (ph_q == PH_STEP && go_q);

  // ----------------------------------------------------------------------------------------------
  // Cancel: taken in the ordering stages before a down leg's first switch step (in PH_RST_ON
  // also in the cycle the reset acknowledge arrives); ignored from PH_STEP on. undo: a cancel
  // taken now or before, whose undo runs until the answer.
  // ----------------------------------------------------------------------------------------------
  arp_abort_stage_e cncl_at;  // the stage a cancel would be taken in now
  logic             cncl_take;
  logic             undo;

  always_comb begin : p_cncl_at
    cncl_at = ABORT_NONE;
    unique case (ph_q)
      PH_CLK_STOP:        cncl_at = ABORT_CLK_STOP;
      PH_ISO, PH_ISO_DLY: cncl_at = ABORT_ISO;
      PH_SAVE:            cncl_at = ABORT_SAVE;
      PH_RST_ON:          cncl_at = ABORT_RST;
      default:            ;
    endcase
  end

  assign cncl_take = req_i.cancel && new_req && (cncl_q == ABORT_NONE) && (cncl_at != ABORT_NONE);
  assign undo      = cncl_take || (cncl_q != ABORT_NONE);


  // Isolation off, on the way up and in a cancel's undo: through the STEP_ISO delay in PH_EXIT
  // (loaded on the way there), or with a zero delay at once (the undo then awaits the clocks'
  // RUN in PH_CLK_BACK)
  arp_seq_ph_e iso_off_ph;
  logic        iso_off_dly;

  assign iso_off_dly = (dly_iso != '0);
  assign iso_off_ph  = iso_off_dly ? PH_EXIT : PH_CLK_BACK;

  // ----------------------------------------------------------------------------------------------
  // Ordering stages
  // ----------------------------------------------------------------------------------------------
  logic flt_now;  // enter FAULT at the end of this cycle
  logic clr_start;  // software clears the fault in this cycle
  logic clk_safe;  // the domain's clocks are requested and reported stopped

  // A fault clear drops the switches only with the clocks stopped: a fault after the clocks were
  // asked to open (up leg from its first RAM step on, or a clock wait) first requests CLKD_STOP
  // and waits for it. If that wait times out the clear is abandoned: back to PH_FAULT with the
  // switches, isolation, reset and the clock request as they are, the report naming the clear's
  // switch-off (STEP_LGC_OFF) and the clocks (FLT_CLK); software may clear again. Power is never
  // removed under clocks that have not reported stopped. A timeout of PH_CLR's wait for every
  // segment acknowledge low ends the clear the same way (its switch step and code reported).
  assign clr_start = (ph_q == PH_FAULT) && fault_clr_i;
  assign clk_safe  = (clk_req_i == CLKD_STOP) && clk_stopped;
  assign flt_now   = to_expired_i;
  assign via_next  = (ph_q == PH_EXIT) && via_q && clk_run && !iso_i && !flt_now;

  // The abandon of a clear: the clock stop wait of PH_CLR_CLK or the switch-off wait of PH_CLR
  // timed out (both back to PH_FAULT, the fault level kept high)
  always_comb begin : p_clr_fail
    clr_fail_d = ((ph_q == PH_CLR_CLK) || (ph_q == PH_CLR)) && flt_now;
  end

  // A cancel's undo runs the way up from PH_CLK_OPEN: the clocks open with isolation on and the
  // reset, if it was asserted, held; then with the reset asserted the restore (a leg to FULL_RET
  // saved before its reset) and the release; then CLKD_RUN and isolation off. The reset
  // synchronizers run on the ungated clocks and the reset takes the logic's state, so a release
  // with the gates closed, or without the restore after a save, would lose the state.
  logic undo_rst;  // the undo has a reset assertion to release
  logic undo_restore;  // ... and a retention save before it to restore

  assign undo_rst     = rst_req_i;
  assign undo_restore = rst_req_i && to_full_ret;

  // Leg start: from the settled hardware mode (or ON after the first leg of a pair through ON)
  function automatic arp_seq_ph_e leg_first_phase(arp_mode_e from_mode, arp_mode_e to_mode);
    return (from_mode == MODE_ON && to_mode != MODE_ON) ? PH_CLK_STOP : PH_STEP;
  endfunction

  always_comb begin
    ph_d        = ph_q;
    mode_d      = mode_q;
    tgt_d       = tgt_q;
    leg_from_d  = leg_from_q;
    leg_to_d    = leg_to_q;
    via_d       = via_q;
    go_d        = 1'b0;
    ph_dly_load = 1'b0;
    ph_dly_val  = dly_iso;
    ack_d       = ack_q && req_i.req;  // the acknowledge falls after the request
    result_d    = result_q;
    fault_d     = fault_q;
    unique case (ph_q)
      PH_IDLE: begin
        if (new_req) begin
          if (req_i.mode == mode_q) begin
            ack_d    = 1'b1;
            result_d = RES_DONE;
          end else begin
            tgt_d      = req_i.mode;
            via_d      = arp_pair_via_on(mode_q, req_i.mode);
            leg_from_d = mode_q;
            leg_to_d   = arp_pair_via_on(mode_q, req_i.mode) ? MODE_ON : req_i.mode;
            ph_d       = leg_first_phase(leg_from_d, leg_to_d);
          end
        end
      end
      PH_CLK_STOP: begin
        // A cancel lets the stop in flight complete (its Q-Channel handshakes cannot be
        // withdrawn, and the clock controller reports no state between RUN and STOP), then the
        // clocks go back as after a deny; a deny is answered DENIED, cancel or not.
        if (clk_denied) begin
          ph_d = PH_CLK_BACK;
        end else if (clk_stopped) begin
          ph_d = undo ? PH_CLK_BACK : PH_ISO;
        end
      end
      PH_CLK_BACK: begin
        if (clk_run && !clk_denied) begin
          ph_d     = PH_IDLE;
          via_d    = 1'b0;
          ack_d    = 1'b1;
          result_d = (cncl_q != ABORT_NONE) ? RES_ABORTED : RES_DENIED;
        end
      end
      PH_ISO, PH_ISO_DLY: begin
        // Isolation on, then the STEP_ISO delay (PH_ISO_DLY, skipped when zero), then the
        // retention save of a leg to FULL_RET or the reset. A cancel in either stage opens the
        // clocks first (a delay counting in PH_ISO_DLY is abandoned).
        if (cncl_take) begin
          ph_d = PH_CLK_OPEN;
        end else if (ph_q == PH_ISO && dly_iso != '0) begin
          ph_d        = PH_ISO_DLY;
          ph_dly_load = 1'b1;
        end else if (ph_q == PH_ISO || dly_done) begin
          if (to_full_ret) begin
            ph_d        = PH_SAVE;
            ph_dly_load = 1'b1;
            ph_dly_val  = dly_save;
          end else begin
            ph_d = PH_RST_ON;
          end
        end
      end
      PH_SAVE: begin
        if (cncl_take) begin
          // Undo: the save strobe ends now (the logic was never reset: nothing to restore), then
          // the clocks open
          ph_d = PH_CLK_OPEN;
        end else if (dly_done) begin
          ph_d = PH_RST_ON;
        end
      end
      PH_RST_ON: begin
        // With a cancel, once the assertion is acknowledged (four-phase), the clocks open with
        // the reset held instead of the first switch step
        if (rst_ack_i) begin
          if (undo) begin
            ph_d = PH_CLK_OPEN;
          end else begin
            ph_d = PH_STEP;
            go_d = 1'b1;
          end
        end
      end
      PH_STEP, PH_CLK_OPEN: begin
        if (undo) begin
          // A cancel's undo (only ever in PH_CLK_OPEN): once the clocks are open, the restore,
          // the reset release, or with no reset asserted CLKD_RUN and isolation off
          if (clk_open && (rst_ack_i || !undo_rst)) begin
            if (undo_restore) begin
              ph_d        = PH_RESTORE;
              ph_dly_load = 1'b1;
              ph_dly_val  = dly_restore;
            end else if (undo_rst) begin
              ph_d = PH_RST_OFF;
            end else begin
              ph_d        = iso_off_ph;
              ph_dly_load = iso_off_dly;
            end
          end
        end else if (ph_q == PH_STEP && steps_end_i && !leg_up) begin
          // Down or between lower modes: the leg (and the request) is complete
          ph_d     = PH_IDLE;
          mode_d   = leg_to_q;
          ack_d    = 1'b1;
          result_d = RES_DONE;
        end else if (ph_q == PH_CLK_OPEN || steps_end_i) begin
          // An up leg's steps have ended: the clocks were asked to open at the first RAM step
          // (or now); once they are open with the reset held, the restore of a leg from
          // FULL_RET or the reset release starts, in the steps' last cycle if they already are.
          ph_d = PH_CLK_OPEN;
          if (clk_open && rst_ack_i) begin
            if (from_full_ret) begin
              ph_d        = PH_RESTORE;
              ph_dly_load = 1'b1;
              ph_dly_val  = dly_restore;
            end else begin
              ph_d = PH_RST_OFF;
            end
          end
        end
      end
      PH_RESTORE: begin
        if (dly_done) begin
          ph_d = PH_RST_OFF;
        end
      end
      PH_RST_OFF: begin
        // Reset released: CLKD_RUN now; the isolation delay starts now, and with a zero delay
        // isolation goes off and the request is answered in this cycle, so the policy unit exits
        // the devices while the clock Q-Channels exit.
        if (!rst_ack_i) begin
          if (undo || iso_off_dly) begin
            // Isolation off after the STEP_ISO delay; a cancel's undo with a zero delay turns
            // it off at once and awaits the clocks' RUN
            ph_d        = iso_off_ph;
            ph_dly_load = iso_off_dly;
          end else if (via_q) begin
            ph_d = PH_EXIT;
          end else begin
            ph_d     = PH_RUN_WAIT;
            ack_d    = 1'b1;
            result_d = RES_DONE;
          end
        end
      end
      PH_EXIT: begin
        if (undo) begin
          // A cancel's undo: isolation off at the end of the delay, then the clocks' RUN
          if (dly_done) begin
            ph_d = PH_CLK_BACK;
          end
        end else if (iso_i && dly_done && !via_q) begin
          // End of the isolation delay: isolation off and the answer; the hardware mode becomes
          // ON once the clocks run
          ph_d     = clk_run ? PH_IDLE : PH_RUN_WAIT;
          mode_d   = clk_run ? MODE_ON : mode_q;
          ack_d    = 1'b1;
          result_d = RES_DONE;
        end else if (clk_run && !iso_i) begin
          // Pair through ON: the up leg ends with the clocks running and isolation off
          mode_d = MODE_ON;
          if (via_q) begin
            // Second leg of a pair through ON: ON -> target, down
            via_d      = 1'b0;
            leg_from_d = MODE_ON;
            leg_to_d   = tgt_q;
            ph_d       = PH_CLK_STOP;
          end else begin
            ph_d     = PH_IDLE;
            ack_d    = 1'b1;
            result_d = RES_DONE;
          end
        end
      end
      PH_RUN_WAIT: begin
        // The request was answered; the hardware mode reads ON from the cycle after the clocks
        // report RUN, which is what the policy unit waits for before it completes the request
        if (clk_run) begin
          ph_d   = PH_IDLE;
          mode_d = MODE_ON;
        end
      end
      PH_FAULT: begin
        if (new_req) begin
          ack_d    = 1'b1;
          result_d = RES_FAULT;
        end
        if (fault_clr_i) begin
          ph_d = clk_safe ? PH_CLR : PH_CLR_CLK;
        end
      end
      PH_CLR_CLK: begin
        if (new_req) begin
          ack_d    = 1'b1;
          result_d = RES_FAULT;
        end
        if (clk_stopped) begin
          ph_d = PH_CLR;
        end
      end
      PH_CLR: begin
        if (new_req) begin
          ack_d    = 1'b1;
          result_d = RES_FAULT;
        end
        if (lgc_idle_i && ram_idle_i) begin
          ph_d    = PH_IDLE;
          fault_d = 1'b0;
          mode_d  = MODE_OFF;
        end
      end
      default: ph_d = PH_IDLE;
    endcase
    // Acknowledge timeout: the request in progress completes with FAULT. In PH_RUN_WAIT the
    // request has been answered already; its acknowledge and result are left as they are.
    if (flt_now) begin
      ph_d    = PH_FAULT;
      fault_d = 1'b1;
      via_d   = 1'b0;
      go_d    = 1'b0;
      if (!ack_q) begin
        ack_d    = req_i.req;  // answers the pending request, if any
        result_d = RES_FAULT;
      end
    end
  end

  // Cancel: the stage is kept from the take until the answer; a deny of the clock stop, FAULT
  // or the answer ends it. The stage goes out with an ABORTED answer and is held with it.
  always_comb begin : p_cncl
    cncl_d = cncl_take ? cncl_at : cncl_q;
    if ((ph_q == PH_CLK_STOP && clk_denied) || ph_d == PH_IDLE || flt_now) begin
      cncl_d = ABORT_NONE;
    end
  end

  always_comb begin : p_ab_stage
    ab_stage_d = ab_stage_q;
    if (result_d != RES_ABORTED) begin
      ab_stage_d = ABORT_NONE;
    end else if (ph_q == PH_CLK_BACK && ph_d == PH_IDLE) begin
      ab_stage_d = cncl_q;
    end
  end


  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      ph_q       <= PH_IDLE;
      mode_q     <= MODE_OFF;
      tgt_q      <= MODE_OFF;
      leg_from_q <= MODE_OFF;
      leg_to_q   <= MODE_OFF;
      via_q      <= 1'b0;
      go_q       <= 1'b0;
      cncl_q     <= ABORT_NONE;
      ab_stage_q <= ABORT_NONE;
      ack_q      <= 1'b0;
      result_q   <= RES_NONE;
      fault_q    <= 1'b0;
      clr_fail_q <= 1'b0;
    end else begin
      ph_q       <= ph_d;
      mode_q     <= mode_d;
      tgt_q      <= tgt_d;
      leg_from_q <= leg_from_d;
      leg_to_q   <= leg_to_d;
      via_q      <= via_d;
      go_q       <= go_d;
      cncl_q     <= cncl_d;
      ab_stage_q <= ab_stage_d;
      ack_q      <= ack_d;
      result_q   <= result_d;
      fault_q    <= fault_d;
      clr_fail_q <= clr_fail_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------------------------
  always_comb begin
    rsp_o             = '0;
    rsp_o.ack         = ack_q;
    rsp_o.result      = result_q;
    rsp_o.mode        = mode_q;
    rsp_o.fault       = fault_q;
    rsp_o.fault_step  = fault_step_i;
    rsp_o.fault_code  = fault_code_i;
    rsp_o.clr_fail    = clr_fail_q;
    rsp_o.abort_stage = ab_stage_q;
  end

  assign ph_o          = ph_q;
  assign ph_next_o     = ph_d;
  assign leg_up_o      = leg_up;
  assign undo_o        = undo;
  assign clr_start_o   = clr_start;
  assign chain_flt_o   = flt_now;
  assign chain_clr_o   = (clr_start && clk_safe) || ((ph_q == PH_CLR_CLK) && clk_stopped);
  assign ph_dly_load_o = ph_dly_load;
  assign ph_dly_val_o  = ph_dly_val;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // Policy protocol: a request is held, with its mode, until acknowledged
  // (it may fall in the cycle the acknowledge is seen)
  `ARP_ASSERT(a_req_held, req_i.req && !rsp_o.ack |=> req_i.req || rsp_o.ack, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_req_mode_stable, req_i.req && !rsp_o.ack |=> !req_i.req || $stable(req_i.mode),
              aon_clk_i, aon_rst_ni)
  // The acknowledge rises only for a pending request
  `ARP_ASSERT(a_ack_for_req, $rose(rsp_o.ack) |-> $past(req_i.req), aon_clk_i, aon_rst_ni)
  // Isolation is on in FAULT
  `ARP_ASSERT_EXPR(a_fault_iso, !fault_q || iso_i, aon_clk_i, aon_rst_ni)
  // An idle-cycle start finds a step to run
  `ARP_ASSERT_EXPR(a_idle_go_step, !idle_go || (req_steps.count != '0), aon_clk_i, aon_rst_ni)
  // A fault clear leaves PH_CLR_CLK only for the switch-off (clocks stopped) or back to FAULT
  `ARP_ASSERT(a_clr_clk_exit, $past(ph_q == PH_CLR_CLK)
                              && (ph_q != PH_CLR_CLK) |-> (ph_q == PH_CLR && $past(clk_stopped)
                              ) || (ph_q == PH_FAULT), aon_clk_i, aon_rst_ni)

  // Cancel: only with a pending request of a down leg from ON (the hardware mode is ON until the
  // leg's steps complete); taken only before the first switch step, so no step of a cancelled
  // leg ever starts and no undo runs in PH_STEP or PH_RUN_WAIT (it reuses the up leg's stages
  // from PH_CLK_OPEN on); the abort stage goes out only with ABORTED, and ABORTED only with a
  // stage of the sequencer's
  `ARP_ASSERT_EXPR(a_cancel_req, !req_i.cancel || req_i.req, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cancel_down,
                   !(req_i.cancel && !ack_q) || (req_i.mode != MODE_ON && mode_q == MODE_ON),
                   aon_clk_i, aon_rst_ni)
  // Phases that no undo uses: from the first switch step on, FAULT and its clear; the stages at
  // which the sequencer takes a cancel (its ABORTED answers)
  logic ph_past_first_step;
  logic abort_stage_seq;
  assign ph_past_first_step = ph_q inside {PH_STEP, PH_RUN_WAIT, PH_FAULT, PH_CLR_CLK, PH_CLR};
  assign abort_stage_seq = rsp_o.abort_stage inside {ABORT_CLK_STOP, ABORT_ISO, ABORT_SAVE,
                                                     ABORT_RST};
  `ARP_ASSERT_EXPR(a_cancel_no_step, !(undo && steps_start_o), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cancel_late, (cncl_q == ABORT_NONE) || !ph_past_first_step, aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cancel_leg, (cncl_q == ABORT_NONE) || (leg_from_q == MODE_ON && !leg_up),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(
      a_abort_stage,
      (rsp_o.result == RES_ABORTED) ? abort_stage_seq : (rsp_o.abort_stage == ABORT_NONE),
      aon_clk_i, aon_rst_ni)
  // An undo's restore only after the reset of a leg to FULL_RET; an undo's reset release only
  // from PH_CLK_OPEN (clocks open) or after its restore
  logic undo_to_restore;
  logic undo_to_rel;
  logic undo_rel_ok;
  assign undo_to_restore = undo && (ph_q != PH_RESTORE) && (ph_d == PH_RESTORE);
  assign undo_to_rel     = undo && (ph_q != PH_RST_OFF) && (ph_d == PH_RST_OFF);
  assign undo_rel_ok     = (ph_q == PH_RESTORE) || (ph_q == PH_CLK_OPEN && clk_open);
  `ARP_ASSERT_EXPR(a_undo_restore, !undo_to_restore || (cncl_q == ABORT_RST && to_full_ret),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_undo_rel, !undo_to_rel || undo_rel_ok, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_abort_mode_on,
                   !(rsp_o.ack && rsp_o.result == RES_ABORTED) || (rsp_o.mode == MODE_ON),
                   aon_clk_i, aon_rst_ni)

  // Cover points: a cancel taken in each stage (PH_RST_ON while the acknowledge is awaited and
  // in its cycle), a deny after a cancel, an undo's restore, and a cancel ignored past the point
  // of no return
  `ARP_COVER(c_cancel_clk_stop, cncl_take && ph_q == PH_CLK_STOP, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_iso, cncl_take && ph_q == PH_ISO, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_iso_dly, cncl_take && ph_q == PH_ISO_DLY, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_save, cncl_take && ph_q == PH_SAVE, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_rst_wait, cncl_take && ph_q == PH_RST_ON && !rst_ack_i, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_rst_ack, cncl_take && ph_q == PH_RST_ON && rst_ack_i, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_denied, undo && ph_q == PH_CLK_STOP && clk_denied, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_undo_restore, undo && ph_q == PH_RESTORE, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_ignored, req_i.cancel && new_req && ph_q == PH_STEP, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_aborted, ph_q == PH_CLK_BACK && ph_d == PH_IDLE && cncl_q != ABORT_NONE, aon_clk_i,
             aon_rst_ni)

  `ARP_ASSERT_KNOWN(a_rsp_known, rsp_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_stage_known, {ph_q, mode_q, cncl_q, undo, steps_load_o, steps_start_o},
                    aon_clk_i, aon_rst_ni)

endmodule
