// Switch sequencer of one power domain (power control state machine).
// Function : keeps the domain's hardware mode (OFF at reset) and runs a request's transition:
//            going down, clocks stopped, isolation, retention save, reset, then the switch steps;
//            going up, the switch steps with the clocks opened from the first RAM step, then
//            retention restore, reset release, isolation off and the answer, the clock exit
//            running on until RUN (hardware mode ON then); between lower modes the steps only;
//            the pairs that need ON run up to ON and then down. The step engine (arp_seq_steps)
//            runs each leg's steps. Acknowledge timeout -> FAULT (outputs held, isolation on,
//            weights released); fault clear drives the domain to OFF.
// Latency  : request seen in cycle 0: an up or lower leg's first step (and inrush request) in
//            cycle 0, a down leg's clock stop in cycle 1; power-on segments 4 cycles for the
//            first of a step, 3 for each further one, with an immediate switch; one cycle per
//            other ordering-stage hand-off; a delay of n ticks adds n ticks. The specification's
//            microarchitecture section gives every count.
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

  // Ordering stages of a transition
  typedef enum logic [3:0] {
    PH_IDLE,      // no transition; answers requests
    PH_CLK_STOP,  // down: clocks to CLKD_STOP (or a deny)
    PH_CLK_BACK,  // down, denied: clocks back to CLKD_RUN
    PH_ISO,       // down: isolation on (one cycle)
    PH_ISO_DLY,   // down: STEP_ISO delay
    PH_SAVE,      // down to FULL_RET: retention save strobe
    PH_RST_ON,    // down: reset asserted, waiting for the acknowledge
    PH_STEP,      // the step engine runs the leg's steps and their delays
    PH_CLK_OPEN,  // up: clocks to CLKD_OPEN
    PH_RESTORE,   // up from FULL_RET: retention restore strobe
    PH_RST_OFF,   // up: reset released, waiting for the acknowledge
    PH_EXIT,      // up: clocks to CLKD_RUN; STEP_ISO delay, then isolation off (and the answer)
    PH_RUN_WAIT,  // up, answered: waiting for the clocks to reach CLKD_RUN (then mode ON)
    PH_FAULT,     // acknowledge timeout: outputs held until fault clear
    PH_CLR_CLK,   // fault clear with the clocks not stopped: CLKD_STOP first, switches held;
                  // a timeout returns to PH_FAULT (the switches are never dropped under clocks)
    PH_CLR        // fault clear: driving to OFF, waiting for every segment acknowledge low
  } phase_e;

  // ----------------------------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------------------------
  phase_e ph_q;
  phase_e ph_d;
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

  // Controls (every output is a flop)
  logic iso_q;
  logic iso_d;
  logic save_q;
  logic save_d;
  logic restore_q;
  logic restore_d;
  logic rst_req_q;
  logic rst_req_d;
  arp_clk_dom_e clk_req_q;
  arp_clk_dom_e clk_req_d;

  // Response
  logic ack_q;
  logic ack_d;
  arp_result_e result_q;
  arp_result_e result_d;
  logic fault_q;
  logic fault_d;
  arp_step_e fault_step_q;
  arp_step_e fault_step_d;
  arp_fault_e fault_code_q;
  arp_fault_e fault_code_d;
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
  // Acknowledge waits: what each stage waits for, and the fault it reports on a timeout
  // ----------------------------------------------------------------------------------------------
  arp_step_e  to_step;
  arp_fault_e to_code;

  always_comb begin
    to_wait = 1'b0;
    to_step = STEP_ISO;
    to_code = FLT_CLK;
    unique case (ph_q)
      PH_CLK_STOP:          to_wait = !clk_stopped && !clk_denied;
      PH_CLK_BACK:          to_wait = !(clk_run && !clk_denied);
      PH_CLK_OPEN: begin
        // Reset release waits for the reset acknowledge high first (four-phase)
        to_wait = !(clk_open && rst_ack_i);
        to_code = clk_open ? FLT_RST : FLT_CLK;
      end
      PH_EXIT, PH_RUN_WAIT: to_wait = !clk_run;
      PH_RST_ON: begin
        to_wait = !rst_ack_i;
        to_code = FLT_RST;
      end
      PH_RST_OFF: begin
        to_wait = rst_ack_i;
        to_code = FLT_RST;
      end
      PH_STEP: begin
        to_wait = steps_wait;
        to_step = steps_wait_step;
        to_code = steps_wait_code;
      end
      PH_CLR_CLK: begin
        // The clear's switch-off waits for the clocks: reported as that step with a clock code
        to_wait = !clk_stopped;
        to_step = STEP_LGC_OFF;
      end
      PH_CLR: begin
        to_wait = !(lgc_idle && ram_idle);
        to_step = lgc_idle ? STEP_RAM_OFF : STEP_LGC_OFF;
        to_code = lgc_idle ? FLT_SW_RAM : FLT_SW_LGC;
      end
      default:              ;
    endcase
  end

  // Each wait counts from its own start: a stage change, a segment grant or a switch-off
  assign to_restart = (ph_d != ph_q) || steps_restart;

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
  function automatic phase_e leg_first_phase(arp_mode_e from_mode, arp_mode_e to_mode);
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
        if (clk_denied) begin
          ph_d = PH_CLK_BACK;
        end else if (clk_stopped) begin
          ph_d = PH_ISO;
        end
      end
      PH_CLK_BACK: begin
        if (clk_run && !clk_denied) begin
          ph_d     = PH_IDLE;
          via_d    = 1'b0;
          ack_d    = 1'b1;
          result_d = RES_DENIED;
        end
      end
      PH_ISO: begin
        if (dly_iso != '0) begin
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
        if (dly_done) begin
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
        if (dly_done) begin
          ph_d = PH_RST_ON;
        end
      end
      PH_RST_ON: begin
        if (rst_ack_i) begin
          ph_d = PH_STEP;
          go_d = 1'b1;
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
          if (dly_iso != '0) begin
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
        if (iso_q && dly_done && !via_q) begin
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

  // Fault report
  always_comb begin
    fault_step_d = fault_step_q;
    fault_code_d = fault_code_q;
    if (flt_now) begin
      fault_step_d = to_step;
      fault_code_d = to_code;
    end else if (ph_q == PH_CLR && ph_d == PH_IDLE) begin
      fault_step_d = STEP_NONE;
      fault_code_d = FLT_NONE;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Controls. Each changes at the stage boundary where the specification orders it; in FAULT
  // everything holds except isolation, which is forced on.
  // ----------------------------------------------------------------------------------------------
  always_comb begin
    iso_d     = iso_q;
    save_d    = save_q;
    restore_d = restore_q;
    rst_req_d = rst_req_q;
    clk_req_d = clk_req_q;
    // Clocks
    if (ph_q != PH_CLK_STOP && ph_d == PH_CLK_STOP) begin
      clk_req_d = CLKD_STOP;
    end
    if (ph_d == PH_CLK_BACK) begin
      clk_req_d = CLKD_RUN;
    end
    // Up leg: the clocks open once the logic is powered, at the start of the first RAM step
    // (reset held, isolation on), or at the end of the steps at the latest
    if (leg_up && ph_q != PH_IDLE && clk_req_q == CLKD_STOP &&
        (steps_ram_go || (ph_q != PH_CLK_OPEN && ph_d == PH_CLK_OPEN))) begin
      clk_req_d = CLKD_OPEN;
    end
    if (ph_q == PH_RST_OFF && ph_d != PH_RST_OFF) begin
      clk_req_d = CLKD_RUN;
    end
    // Isolation: on entering PH_ISO; off when the reset release is seen (zero STEP_ISO delay) or
    // at the end of the STEP_ISO delay that starts then
    if (ph_d == PH_ISO) begin
      iso_d = 1'b1;
    end
    if (ph_q == PH_RST_OFF && !rst_ack_i && dly_iso == '0) begin
      iso_d = 1'b0;
    end
    if (ph_q == PH_EXIT && iso_q && dly_done) begin
      iso_d = 1'b0;
    end
    // Retention strobes: high for the whole stage
    save_d    = (ph_d == PH_SAVE);
    restore_d = (ph_d == PH_RESTORE);
    // Reset: asserted on entering PH_RST_ON, released on entering PH_RST_OFF
    if (ph_d == PH_RST_ON) begin
      rst_req_d = 1'b1;
    end
    if (ph_d == PH_RST_OFF) begin
      rst_req_d = 1'b0;
    end
    // Fault: hold, isolation on
    if (flt_now) begin
      iso_d     = 1'b1;
      save_d    = save_q;
      restore_d = restore_q;
      rst_req_d = rst_req_q;
      clk_req_d = clk_req_q;
    end else if (ph_q == PH_FAULT) begin
      save_d    = save_q;
      restore_d = restore_q;
    end
    // Fault clear: drive to the OFF state of the controls (the switches follow once the clocks
    // are stopped)
    if (clr_start) begin
      iso_d     = 1'b1;
      save_d    = 1'b0;
      restore_d = 1'b0;
      rst_req_d = 1'b1;
      clk_req_d = CLKD_STOP;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      ph_q         <= PH_IDLE;
      mode_q       <= MODE_OFF;
      tgt_q        <= MODE_OFF;
      leg_from_q   <= MODE_OFF;
      leg_to_q     <= MODE_OFF;
      via_q        <= 1'b0;
      go_q         <= 1'b0;
      iso_q        <= 1'b1;
      save_q       <= 1'b0;
      restore_q    <= 1'b0;
      rst_req_q    <= 1'b1;
      clk_req_q    <= CLKD_STOP;
      ack_q        <= 1'b0;
      result_q     <= RES_NONE;
      fault_q      <= 1'b0;
      fault_step_q <= STEP_NONE;
      fault_code_q <= FLT_NONE;
      clr_fail_q   <= 1'b0;
    end else begin
      ph_q         <= ph_d;
      mode_q       <= mode_d;
      tgt_q        <= tgt_d;
      leg_from_q   <= leg_from_d;
      leg_to_q     <= leg_to_d;
      via_q        <= via_d;
      go_q         <= go_d;
      iso_q        <= iso_d;
      save_q       <= save_d;
      restore_q    <= restore_d;
      rst_req_q    <= rst_req_d;
      clk_req_q    <= clk_req_d;
      ack_q        <= ack_d;
      result_q     <= result_d;
      fault_q      <= fault_d;
      fault_step_q <= fault_step_d;
      fault_code_q <= fault_code_d;
      clr_fail_q   <= clr_fail_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------------------------
  always_comb begin
    rsp_o            = '0;
    rsp_o.ack        = ack_q;
    rsp_o.result     = result_q;
    rsp_o.mode       = mode_q;
    rsp_o.fault      = fault_q;
    rsp_o.fault_step = fault_step_q;
    rsp_o.fault_code = fault_code_q;
    rsp_o.clr_fail   = clr_fail_q;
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
  // Retention strobes: never both; save with clocks stopped and isolation on; restore with
  // clocks open and reset held
  `ARP_ASSERT_EXPR(a_strobe_excl, !(save_q && restore_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_save_stopped, !save_q || (clk_req_q == CLKD_STOP && iso_q), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_restore_open, !restore_q || (clk_req_q == CLKD_OPEN && rst_req_q && iso_q),
                   aon_clk_i, aon_rst_ni)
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
  // clocks run)
  `ARP_ASSERT(a_rst_rel_open, $fell(rst_req_q) |-> $past(clk_open) && ctrl_on, aon_clk_i,
              aon_rst_ni)

  `ARP_ASSERT_KNOWN(a_rsp_known, rsp_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_ctrl_known, {lgcpwrn_o, lgcretn_o, rampwrn_o, ramretn_o, iso_en_o,
                                   ret_save_o, ret_restore_o, rst_req_o, clk_req_o}, aon_clk_i,
                    aon_rst_ni)

endmodule
