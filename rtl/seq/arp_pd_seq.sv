// Switch sequencer of one power domain (power control state machine).
// Function : keeps the domain's hardware mode (OFF at reset) and runs a request's transition:
//            going down, clocks stopped, isolation, retention save, reset, then the switch steps;
//            going up, the switch steps with the clocks opened from the first RAM step, then
//            retention restore, reset release, isolation off and the answer, the clock exit
//            running on until RUN (hardware mode ON then); between lower modes the steps only;
//            the pairs that need ON run up to ON and then down. A cancel taken before a down
//            leg's first switch step undoes its stages (reset, isolation, clocks) and answers
//            ABORTED with mode ON. The step engine (arp_seq_steps) runs each leg's steps, the
//            control flops are in arp_seq_ctrl, the waits in arp_seq_wait. Acknowledge timeout
//            -> FAULT (outputs held, isolation on, weights released); a clear drives to OFF.
// Latency  : request seen in cycle 0: an up or lower leg's first step (and inrush request) in
//            cycle 0, a down leg's clock stop in cycle 1; power-on segments 4 cycles for the
//            first of a step, 3 for each further one, with an immediate switch; one cycle per
//            other ordering-stage hand-off; a delay of n ticks adds n ticks.
// Handshake: req_i / rsp_o four-phase (result valid with ack); clock controller state match;
//            reset controller rst_req / rst_ack four-phase; arbiter per arp_arb_req_t; segment
//            en / ack four-phase (acknowledges synchronized in arp_seq_chain).
module arp_pd_seq
  import arp_pkg::*;
#(
    parameter int unsigned NUM_LGC_SEG = 2,
    parameter int unsigned NUM_RAM_SEG = 1
) (
    // Clock and reset
    input logic aon_clk_i,
    input logic aon_rst_ni,  // also sampled by assertions
    // Policy unit: transition request and result, fault clear pulse
    input arp_seq_req_t req_i,
    output arp_seq_rsp_t rsp_o,
    input logic fault_clr_i,
    // Configuration: step delays (delay ticks), delay tick pulse, acknowledge timeout
    input logic [NUM_DLY-1:0][DLY_W-1:0] dly_i,
    input logic dly_tick_i,
    input logic [TIMEOUT_W-1:0] ack_timeout_i,
    // Inrush arbiter
    output arp_arb_req_t arb_req_o,
    input logic arb_gnt_i,
    // Clock controller: state of the domain's clocks
    output arp_clk_dom_req_t clk_req_o,
    input arp_clk_dom_rsp_t clk_rsp_i,
    // Reset controller: the domain's reset domains
    output logic rst_req_o,
    input logic rst_ack_i,
    // Power and retention controls (active low)
    output logic lgcpwrn_o,
    output logic lgcretn_o,
    output logic rampwrn_o,
    output logic ramretn_o,
    // Switch segments (acknowledges asynchronous)
    output logic [NUM_LGC_SEG-1:0] lgc_seg_en_o,
    input logic [NUM_LGC_SEG-1:0] lgc_seg_ack_i,
    output logic [NUM_RAM_SEG-1:0] ram_seg_en_o,
    input logic [NUM_RAM_SEG-1:0] ram_seg_ack_i,
    // Isolation and retention strobes
    output logic iso_en_o,
    output logic ret_save_o,
    output logic ret_restore_o
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Parameters
  // ----------------------------------------------------------------------------------------------
  if (NUM_LGC_SEG < 1 || NUM_LGC_SEG > MAX_SEG) begin : g_chk_lgc_seg
    $error("arp_pd_seq: NUM_LGC_SEG out of range");
  end
  if (NUM_RAM_SEG < 1 || NUM_RAM_SEG > MAX_SEG) begin : g_chk_ram_seg
    $error("arp_pd_seq: NUM_RAM_SEG out of range");
  end

  // Ordering stages of a transition: arp_seq_ph_e (arp_pkg)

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

  // Controls (every output is a flop, in arp_seq_ctrl)
  logic iso_q;
  logic save_q;
  logic restore_q;
  logic rst_req_q;
  arp_clk_dom_e clk_req_q;

  // Response
  logic ack_q;
  logic ack_d;
  arp_result_e result_q;
  arp_result_e result_d;
  logic fault_q;
  logic fault_d;
  arp_step_e fault_step;
  arp_fault_e fault_code;
  logic clr_fail_q;  // a fault clear was abandoned in the previous cycle
  logic clr_fail_d;

  // ----------------------------------------------------------------------------------------------
  // Timers (the delay counter is shared by the ordering stages and the step engine)
  // ----------------------------------------------------------------------------------------------
  logic dly_load;
  logic [DLY_W-1:0] dly_val;
  logic ph_dly_load;  // an ordering stage loads its delay
  logic [DLY_W-1:0] ph_dly_val;
  logic dly_done;
  logic to_wait;  // waiting for an acknowledge that is not there
  logic to_restart;
  logic to_expired;

  arp_seq_timer u_timer (
      .aon_clk_i   (aon_clk_i),
      .aon_rst_ni  (aon_rst_ni),
      .dly_load_i  (dly_load),
      .dly_val_i   (dly_val),
      .dly_tick_i  (dly_tick_i),
      .dly_done_o  (dly_done),
      .to_wait_i   (to_wait),
      .to_restart_i(to_restart),
      .to_limit_i  (ack_timeout_i),
      .to_expired_o(to_expired)
  );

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
  assign clk_stopped   = (clk_rsp_i.state == CLKD_STOP);
  assign clk_open      = (clk_rsp_i.state == CLKD_OPEN);
  assign clk_run       = (clk_rsp_i.state == CLKD_RUN);
  assign clk_denied    = clk_rsp_i.denied;
  assign leg_up        = (leg_to_q == MODE_ON);
  assign to_full_ret   = (leg_to_q == MODE_FULL_RET);
  assign from_full_ret = (leg_from_q == MODE_FULL_RET);

  // Delays of the ordering stages; the retention strobes last at least one tick
  logic [DLY_W-1:0] dly_iso;
  logic [DLY_W-1:0] dly_save;
  logic [DLY_W-1:0] dly_restore;

  assign dly_iso     = dly_i[STEP_ISO];
  assign dly_save    = (dly_i[STEP_SAVE] == '0) ? DLY_W'(1) : dly_i[STEP_SAVE];
  assign dly_restore = (dly_i[STEP_RESTORE] == '0) ? DLY_W'(1) : dly_i[STEP_RESTORE];

  // ----------------------------------------------------------------------------------------------
  // Leg taken by a request seen in PH_IDLE: the first leg of the pair, from the hardware mode.
  // An up or lower leg starts its first step in the cycle the request is seen (idle_go).
  // ----------------------------------------------------------------------------------------------
  arp_mode_e      req_leg_to;
  arp_step_list_t req_steps;
  logic           idle_go;

  assign req_leg_to = arp_pair_via_on(mode_q, req_i.mode) ? MODE_ON : req_i.mode;
  assign req_steps = arp_step_list(mode_q, req_leg_to);
  assign idle_go    = (ph_q == PH_IDLE) && new_req && (req_i.mode != mode_q) &&
      !(mode_q == MODE_ON && req_leg_to != MODE_ON);

  // ----------------------------------------------------------------------------------------------
  // Step engine: the leg's steps. A down leg's list is loaded when the request is taken and its
  // first step starts in the first cycle of PH_STEP (go_q); an up or lower leg's list is loaded
  // and started in the request's cycle; the second leg of a pair through ON is loaded when the
  // up leg ends.
  // ----------------------------------------------------------------------------------------------
  logic                       steps_load;
  arp_step_list_t             steps_list;
  logic                       steps_start;
  logic                       steps_busy;
  logic                       steps_end;
  logic                       steps_ram_go;
  logic                       steps_dly_load;
  logic           [DLY_W-1:0] steps_dly_val;
  logic                       steps_wait;
  logic                       steps_restart;
  arp_step_e                  steps_wait_step;
  arp_fault_e                 steps_wait_code;
  logic                       lgc_idle;
  logic                       ram_idle;
  logic                       lgc_pwrn;
  logic                       lgcretn;
  logic                       ram_pwrn;
  logic                       ramretn;
  logic                       chain_flt;  // enter FAULT: both chains hold
  logic                       chain_clr;  // fault clear: both chains drop
  logic                       via_next;  // the up leg of a pair through ON ends: load the down leg

  assign steps_load  = (ph_q == PH_IDLE && new_req && req_i.mode != mode_q) || via_next;
  assign steps_list  = (ph_q == PH_IDLE) ? req_steps : arp_step_list(MODE_ON, tgt_q);
  assign steps_start = idle_go || (ph_q == PH_STEP && go_q);

  arp_seq_steps #(
      .NUM_LGC_SEG(NUM_LGC_SEG),
      .NUM_RAM_SEG(NUM_RAM_SEG)
  ) u_steps (
      .aon_clk_i    (aon_clk_i),
      .aon_rst_ni   (aon_rst_ni),
      .load_i       (steps_load),
      .list_i       (steps_list),
      .start_i      (steps_start),
      .busy_o       (steps_busy),
      .end_o        (steps_end),
      .ram_go_o     (steps_ram_go),
      .flt_i        (chain_flt),
      .clr_i        (chain_clr),
      .dly_i        (dly_i),
      .dly_load_o   (steps_dly_load),
      .dly_val_o    (steps_dly_val),
      .dly_done_i   (dly_done),
      .wait_o       (steps_wait),
      .restart_o    (steps_restart),
      .wait_step_o  (steps_wait_step),
      .wait_code_o  (steps_wait_code),
      .lgc_idle_o   (lgc_idle),
      .ram_idle_o   (ram_idle),
      .arb_req_o    (arb_req_o),
      .arb_gnt_i    (arb_gnt_i),
      .lgcpwrn_o    (lgc_pwrn),
      .lgcretn_o    (lgcretn),
      .rampwrn_o    (ram_pwrn),
      .ramretn_o    (ramretn),
      .lgc_seg_en_o (lgc_seg_en_o),
      .lgc_seg_ack_i(lgc_seg_ack_i),
      .ram_seg_en_o (ram_seg_en_o),
      .ram_seg_ack_i(ram_seg_ack_i)
  );

  assign dly_load = ph_dly_load || steps_dly_load;
  assign dly_val  = steps_dly_load ? steps_dly_val : ph_dly_val;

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

  // ----------------------------------------------------------------------------------------------
  // Acknowledge waits and the fault report
  // ----------------------------------------------------------------------------------------------
  arp_seq_wait u_wait (
      .aon_clk_i      (aon_clk_i),
      .aon_rst_ni     (aon_rst_ni),
      .ph_i           (ph_q),
      .ph_next_i      (ph_d),
      .undo_i         (undo),
      .clk_state_i    (clk_rsp_i.state),
      .clk_denied_i   (clk_denied),
      .rst_ack_i      (rst_ack_i),
      .steps_wait_i   (steps_wait),
      .steps_restart_i(steps_restart),
      .steps_step_i   (steps_wait_step),
      .steps_code_i   (steps_wait_code),
      .lgc_idle_i     (lgc_idle),
      .ram_idle_i     (ram_idle),
      .to_wait_o      (to_wait),
      .to_restart_o   (to_restart),
      .to_expired_i   (to_expired),
      .fault_step_o   (fault_step),
      .fault_code_o   (fault_code)
  );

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
  // removed under clocks that have not reported stopped.
  assign clr_start = (ph_q == PH_FAULT) && fault_clr_i;
  assign clk_safe  = (clk_req_q == CLKD_STOP) && clk_stopped;
  assign flt_now   = to_expired;
  assign via_next  = (ph_q == PH_EXIT) && via_q && clk_run && !iso_q && !flt_now;
  assign chain_flt = flt_now;
  assign chain_clr = (clr_start && clk_safe) || ((ph_q == PH_CLR_CLK) && clk_stopped);

  // The abandon of a clear: the clock stop wait of PH_CLR_CLK timed out
  always_comb begin : p_clr_fail
    clr_fail_d = (ph_q == PH_CLR_CLK) && flt_now;
  end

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
      PH_ISO: begin
        if (cncl_take) begin
          // Undo: isolation off after the STEP_ISO delay (PH_EXIT), then the clocks
          ph_d        = (dly_iso != '0) ? PH_EXIT : PH_CLK_BACK;
          ph_dly_load = (dly_iso != '0);
        end else if (dly_iso != '0) begin
          ph_d        = PH_ISO_DLY;
          ph_dly_load = 1'b1;
        end else if (to_full_ret) begin
          ph_d        = PH_SAVE;
          ph_dly_load = 1'b1;
          ph_dly_val  = dly_save;
        end else begin
          ph_d = PH_RST_ON;
        end
      end
      PH_ISO_DLY: begin
        if (cncl_take) begin
          // Undo: the STEP_ISO delay starts again, then isolation off
          ph_d        = (dly_iso != '0) ? PH_EXIT : PH_CLK_BACK;
          ph_dly_load = (dly_iso != '0);
        end else if (dly_done) begin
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
          // Undo: the save strobe ends now (the logic stayed powered), then isolation off
          ph_d        = (dly_iso != '0) ? PH_EXIT : PH_CLK_BACK;
          ph_dly_load = (dly_iso != '0);
        end else if (dly_done) begin
          ph_d = PH_RST_ON;
        end
      end
      PH_RST_ON: begin
        // With a cancel the reset is released once its assertion is acknowledged (four-phase),
        // instead of the first switch step
        if (rst_ack_i) begin
          if (undo) begin
            ph_d = PH_RST_OFF;
          end else begin
            ph_d = PH_STEP;
            go_d = 1'b1;
          end
        end
      end
      PH_STEP: begin
        if (steps_end) begin
          if (leg_up) begin
            // The clocks were asked to open at the first RAM step; if they already are, the
            // restore or the reset release starts now.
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
          end else begin
            // Down or between lower modes: the leg (and the request) is complete
            ph_d     = PH_IDLE;
            mode_d   = leg_to_q;
            ack_d    = 1'b1;
            result_d = RES_DONE;
          end
        end
      end
      PH_CLK_OPEN: begin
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
          if (undo) begin
            // A cancel's undo: isolation off after the STEP_ISO delay, the clocks still stopped
            ph_d        = (dly_iso != '0) ? PH_EXIT : PH_CLK_BACK;
            ph_dly_load = (dly_iso != '0);
          end else if (dly_iso != '0) begin
            ph_d        = PH_EXIT;
            ph_dly_load = 1'b1;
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
          // A cancel's undo: isolation off at the end of the delay, then the clocks
          if (dly_done) begin
            ph_d = PH_CLK_BACK;
          end
        end else if (iso_q && dly_done && !via_q) begin
          // End of the isolation delay: isolation off and the answer; the hardware mode becomes
          // ON once the clocks run
          ph_d     = clk_run ? PH_IDLE : PH_RUN_WAIT;
          mode_d   = clk_run ? MODE_ON : mode_q;
          ack_d    = 1'b1;
          result_d = RES_DONE;
        end else if (clk_run && !iso_q) begin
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
        if (lgc_idle && ram_idle) begin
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
  // Controls (flops): clock and reset requests, isolation, retention strobes
  // ----------------------------------------------------------------------------------------------
  arp_seq_ctrl u_ctrl (
      .aon_clk_i     (aon_clk_i),
      .aon_rst_ni    (aon_rst_ni),
      .ph_i          (ph_q),
      .ph_next_i     (ph_d),
      .leg_up_i      (leg_up),
      .undo_i        (undo),
      .ram_go_i      (steps_ram_go),
      .flt_i         (flt_now),
      .clr_i         (clr_start),
      .dly_iso_zero_i(dly_iso == '0),
      .dly_done_i    (dly_done),
      .rst_ack_i     (rst_ack_i),
      .iso_o         (iso_q),
      .save_o        (save_q),
      .restore_o     (restore_q),
      .rst_req_o     (rst_req_q),
      .clk_req_o     (clk_req_q)
  );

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
    rsp_o.fault_step  = fault_step;
    rsp_o.fault_code  = fault_code;
    rsp_o.clr_fail    = clr_fail_q;
    rsp_o.abort_stage = ab_stage_q;
  end

  // The clock-idle report goes to the policy unit directly; the sequencer does not use it.
  logic unused_clk_idle;

  assign unused_clk_idle = clk_rsp_i.idle;

  assign clk_req_o.state = clk_req_q;
  assign rst_req_o       = rst_req_q;
  assign lgcpwrn_o       = lgc_pwrn;
  assign lgcretn_o       = lgcretn;
  assign rampwrn_o       = ram_pwrn;
  assign ramretn_o       = ramretn;
  assign iso_en_o        = iso_q;
  assign ret_save_o      = save_q;
  assign ret_restore_o   = restore_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic ctrl_on;  // the four controls at their ON values

  assign ctrl_on = !lgc_pwrn && lgcretn && !ram_pwrn && ramretn;
`endif

  // Policy protocol: a request is held, with its mode, until acknowledged
  // (it may fall in the cycle the acknowledge is seen)
  `ARP_ASSERT(a_req_held, req_i.req && !rsp_o.ack |=> req_i.req || rsp_o.ack, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_req_mode_stable, req_i.req && !rsp_o.ack |=> !req_i.req || $stable(req_i.mode),
              aon_clk_i, aon_rst_ni)
  // The acknowledge rises only for a pending request
  `ARP_ASSERT(a_ack_for_req, $rose(rsp_o.ack) |-> $past(req_i.req), aon_clk_i, aon_rst_ni)
  // Isolation and reset stay on unless the domain's controls are all at ON
  `ARP_ASSERT_EXPR(a_iso_unless_on, iso_q || ctrl_on, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rst_unless_on, rst_req_q || ctrl_on, aon_clk_i, aon_rst_ni)
  // Isolation is on in FAULT
  `ARP_ASSERT_EXPR(a_fault_iso, !fault_q || iso_q, aon_clk_i, aon_rst_ni)
  // Reset is released only after it was acknowledged asserted (four-phase)
  `ARP_ASSERT(a_rst_four_phase, $fell(rst_req_q) |-> $past(rst_ack_i), aon_clk_i, aon_rst_ni)
  // The step engine runs only in PH_STEP, and an idle-cycle start finds a step to run
  `ARP_ASSERT_EXPR(a_steps_in_step, !steps_busy || ph_q == PH_STEP || ph_q == PH_FAULT, aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_idle_go_step, !idle_go || (req_steps.count != '0), aon_clk_i, aon_rst_ni)
  // Clocks leave STOP only with the logic powered (power before clocks open)
  `ARP_ASSERT_EXPR(a_clk_after_lgc, (clk_req_q == CLKD_STOP) || (!lgc_pwrn && lgcretn), aon_clk_i,
                   aon_rst_ni)
  // Power is removed (a segment enable falls) only with the clocks requested and reported
  // stopped, in a down leg and in a fault clear alike
  `ARP_ASSERT(a_off_clk_stopped, (($past(lgc_seg_en_o) & ~lgc_seg_en_o) != '0) || (($past
                                 (ram_seg_en_o) & ~ram_seg_en_o) != '0) |-> $past(clk_safe),
              aon_clk_i, aon_rst_ni)
  // A fault clear leaves PH_CLR_CLK only for the switch-off (clocks stopped) or back to FAULT
  `ARP_ASSERT(a_clr_clk_exit, $past(ph_q == PH_CLR_CLK)
                              && (ph_q != PH_CLR_CLK) |-> (ph_q == PH_CLR && $past(clk_stopped)
                              ) || (ph_q == PH_FAULT), aon_clk_i, aon_rst_ni)
  // Reset is released only with every control at ON and the clocks open (reset held until the
  // clocks run), or in a cancel's undo (the clocks stopped, the switches never touched)
  `ARP_ASSERT(a_rst_rel_open, $fell(rst_req_q) |-> ($past(clk_open) || $past(undo)) && ctrl_on,
              aon_clk_i, aon_rst_ni)

  // Cancel: only with a pending request of a down leg from ON (the hardware mode is ON until the
  // leg's steps complete); taken only before the first switch step, so no step of a cancelled
  // leg ever starts and no undo runs from PH_STEP on; the abort stage goes out only with
  // ABORTED, and ABORTED only with a stage of the sequencer's
  `ARP_ASSERT_EXPR(a_cancel_req, !req_i.cancel || req_i.req, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cancel_down,
                   !(req_i.cancel && !ack_q) || (req_i.mode != MODE_ON && mode_q == MODE_ON),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cancel_no_step, !(undo && steps_start), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(
      a_cancel_late,
      (cncl_q == ABORT_NONE) || !(ph_q inside {PH_STEP, PH_CLK_OPEN, PH_RESTORE, PH_RUN_WAIT, PH_FAULT, PH_CLR_CLK, PH_CLR}),
      aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cancel_leg, (cncl_q == ABORT_NONE) || (leg_from_q == MODE_ON && !leg_up),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(
      a_abort_stage,
      (rsp_o.result == RES_ABORTED) ? (rsp_o.abort_stage inside {ABORT_CLK_STOP, ABORT_ISO, ABORT_SAVE, ABORT_RST}) : (rsp_o.abort_stage == ABORT_NONE),
      aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_abort_mode_on,
                   !(rsp_o.ack && rsp_o.result == RES_ABORTED) || (rsp_o.mode == MODE_ON),
                   aon_clk_i, aon_rst_ni)

  // Cover points: a cancel taken in each stage (PH_RST_ON while the acknowledge is awaited and
  // in its cycle), a deny after a cancel, and a cancel ignored past the point of no return
  `ARP_COVER(c_cancel_clk_stop, cncl_take && ph_q == PH_CLK_STOP, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_iso, cncl_take && ph_q == PH_ISO, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_iso_dly, cncl_take && ph_q == PH_ISO_DLY, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_save, cncl_take && ph_q == PH_SAVE, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_rst_wait, cncl_take && ph_q == PH_RST_ON && !rst_ack_i, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_rst_ack, cncl_take && ph_q == PH_RST_ON && rst_ack_i, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_denied, undo && ph_q == PH_CLK_STOP && clk_denied, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cancel_ignored, req_i.cancel && new_req && ph_q == PH_STEP, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_aborted, ph_q == PH_CLK_BACK && ph_d == PH_IDLE && cncl_q != ABORT_NONE, aon_clk_i,
             aon_rst_ni)

  `ARP_ASSERT_KNOWN(a_rsp_known, rsp_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_ctrl_known, {lgcpwrn_o, lgcretn_o, rampwrn_o, ramretn_o, iso_en_o,
                                   ret_save_o, ret_restore_o, rst_req_o, clk_req_o}, aon_clk_i,
                    aon_rst_ni)

endmodule
