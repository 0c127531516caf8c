// Switch sequencer of one power domain (power control state machine).
// Function : keeps the domain's hardware mode (OFF at reset) and runs a request's transition:
//            going down, clocks stopped, isolation, retention save, reset, then the switch steps;
//            going up, the switch steps with the clocks opened from the first RAM step, then
//            retention restore, reset release, isolation off and the answer, the clock exit
//            running on until RUN (hardware mode ON then); between lower modes the steps only;
//            the pairs that need ON run up to ON and then down. A cancel taken before a down
//            leg's first switch step undoes its stages by the way up (clocks open, restore after
//            a save and reset, reset release, isolation off) and answers ABORTED with mode ON.
//            Acknowledge timeout -> FAULT (outputs held, isolation on, weights released); a
//            clear drives to OFF. Structure: the ordering stages (arp_seq_order), the step
//            engine (arp_seq_steps), the control flops (arp_seq_ctrl), the waits (arp_seq_wait)
//            and the shared timers (arp_seq_timer).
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

  // ----------------------------------------------------------------------------------------------
  // Signals between the parts
  // ----------------------------------------------------------------------------------------------
  // Ordering stages
  arp_seq_ph_e                ph_q;  // present stage
  arp_seq_ph_e                ph_d;  // next stage
  logic                       leg_up;  // current leg ends in ON
  logic                       undo;  // a cancel was taken: its undo runs
  logic                       clr_start;  // a fault clear starts now
  logic                       ph_dly_load;  // an ordering stage loads the delay counter
  logic           [DLY_W-1:0] ph_dly_val;

  // Controls (flops of arp_seq_ctrl)
  logic                       iso_q;
  logic                       save_q;
  logic                       restore_q;
  logic                       rst_req_q;
  arp_clk_dom_e               clk_req_q;

  // Timers (the delay counter is shared by the ordering stages and the step engine)
  logic                       dly_load;
  logic           [DLY_W-1:0] dly_val;
  logic                       dly_done;
  logic                       to_wait;  // waiting for an acknowledge that is not there
  logic                       to_restart;
  logic                       to_expired;

  // Fault report (arp_seq_wait)
  arp_step_e                  fault_step;
  arp_fault_e                 fault_code;

  // Step engine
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

  // ----------------------------------------------------------------------------------------------
  // Ordering stages: legs, the stage machine, the cancel and its undo, the response
  // ----------------------------------------------------------------------------------------------
  arp_seq_order u_order (
      .aon_clk_i    (aon_clk_i),
      .aon_rst_ni   (aon_rst_ni),
      .req_i        (req_i),
      .rsp_o        (rsp_o),
      .fault_clr_i  (fault_clr_i),
      .dly_iso_i    (dly_i[STEP_ISO]),
      .dly_save_i   (dly_i[STEP_SAVE]),
      .dly_restore_i(dly_i[STEP_RESTORE]),
      .ph_dly_load_o(ph_dly_load),
      .ph_dly_val_o (ph_dly_val),
      .dly_done_i   (dly_done),
      .to_expired_i (to_expired),
      .clk_state_i  (clk_rsp_i.state),
      .clk_denied_i (clk_rsp_i.denied),
      .rst_ack_i    (rst_ack_i),
      .iso_i        (iso_q),
      .rst_req_i    (rst_req_q),
      .clk_req_i    (clk_req_q),
      .ph_o         (ph_q),
      .ph_next_o    (ph_d),
      .leg_up_o     (leg_up),
      .undo_o       (undo),
      .clr_start_o  (clr_start),
      .steps_load_o (steps_load),
      .steps_list_o (steps_list),
      .steps_start_o(steps_start),
      .steps_end_i  (steps_end),
      .chain_flt_o  (chain_flt),
      .chain_clr_o  (chain_clr),
      .lgc_idle_i   (lgc_idle),
      .ram_idle_i   (ram_idle),
      .fault_step_i (fault_step),
      .fault_code_i (fault_code)
  );

  // ----------------------------------------------------------------------------------------------
  // Timers
  // ----------------------------------------------------------------------------------------------
  assign dly_load = ph_dly_load || steps_dly_load;
  assign dly_val  = steps_dly_load ? steps_dly_val : ph_dly_val;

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
  // Step engine: the leg's steps, the chains, the retention controls
  // ----------------------------------------------------------------------------------------------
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
      .clk_denied_i   (clk_rsp_i.denied),
      .rst_ack_i      (rst_ack_i),
      .rst_req_i      (rst_req_q),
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
      .flt_i         (to_expired),
      .clr_i         (clr_start),
      .dly_iso_zero_i(dly_i[STEP_ISO] == '0),
      .dly_done_i    (dly_done),
      .rst_ack_i     (rst_ack_i),
      .iso_o         (iso_q),
      .save_o        (save_q),
      .restore_o     (restore_q),
      .rst_req_o     (rst_req_q),
      .clk_req_o     (clk_req_q)
  );

  // ----------------------------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------------------------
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
  // Assertions (at the pins; the handshake and cancel checks are in arp_seq_order)
  // ----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic ctrl_on;  // the four controls at their ON values
  logic clk_safe;  // the domain's clocks are requested and reported stopped
  logic clk_open;

  assign ctrl_on  = !lgc_pwrn && lgcretn && !ram_pwrn && ramretn;
  assign clk_safe = (clk_req_q == CLKD_STOP) && (clk_rsp_i.state == CLKD_STOP);
  assign clk_open = (clk_rsp_i.state == CLKD_OPEN);
`endif

`ifdef ARP_CHECKERS
  // Retention bookkeeping of the checks below: a save not yet followed by the reset assertion
  // (cleared when isolation falls: the domain runs on with its state), and a restore owed
  logic ret_saved_q;
  logic ret_saved_d;
  logic ret_owed_q;
  logic ret_owed_d;
  logic lgc_lost;  // the logic neither powered nor retained

  assign lgc_lost    = lgc_pwrn && lgcretn;
  assign ret_saved_d = save_q || (ret_saved_q && iso_q && !rst_req_q);
  assign ret_owed_d  = (ret_owed_q || (ret_saved_q && rst_req_q)) && !restore_q && !lgc_lost;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      ret_saved_q <= 1'b0;
      ret_owed_q  <= 1'b0;
    end else begin
      ret_saved_q <= ret_saved_d;
      ret_owed_q  <= ret_owed_d;
    end
  end
`endif

  // Isolation and reset stay on unless the domain's controls are all at ON
  `ARP_ASSERT_EXPR(a_iso_unless_on, iso_q || ctrl_on, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rst_unless_on, rst_req_q || ctrl_on, aon_clk_i, aon_rst_ni)
  // Reset is released only after it was acknowledged asserted (four-phase)
  `ARP_ASSERT(a_rst_four_phase, $fell(rst_req_q) |-> $past(rst_ack_i), aon_clk_i, aon_rst_ni)
  // The step engine runs only in PH_STEP
  `ARP_ASSERT_EXPR(a_steps_in_step, !steps_busy || ph_q == PH_STEP || ph_q == PH_FAULT, aon_clk_i,
                   aon_rst_ni)
  // Clocks leave STOP only with the logic powered (power before clocks open)
  `ARP_ASSERT_EXPR(a_clk_after_lgc, (clk_req_q == CLKD_STOP) || (!lgc_pwrn && lgcretn), aon_clk_i,
                   aon_rst_ni)
  // Power is removed (a segment enable falls) only with the clocks requested and reported
  // stopped, in a down leg and in a fault clear alike
  `ARP_ASSERT(a_off_clk_stopped, (($past(lgc_seg_en_o) & ~lgc_seg_en_o) != '0) || (($past
                                 (ram_seg_en_o) & ~ram_seg_en_o) != '0) |-> $past(clk_safe),
              aon_clk_i, aon_rst_ni)
  // Reset is released only with every control at ON and the clocks requested and reported
  // OPEN (reset held until the clocks run: the reset synchronizers run on the ungated clocks),
  // in a cancel's undo as on the way up
  `ARP_ASSERT(a_rst_rel_open, $fell(rst_req_q) |-> $past(clk_open && clk_req_q == CLKD_OPEN)
                              && ctrl_on, aon_clk_i, aon_rst_ni)
  // A retention save followed by the reset assertion is owed a restore: no reset release until
  // the restore strobe has run. It is settled by the restore, or when the logic is neither
  // powered nor retained (its state is gone: a switch-off from FULL_RET, a fault clear). A save
  // with no reset after it (a cancel in the save) owes nothing: the logic kept its state.
  `ARP_ASSERT_EXPR(a_rst_rel_restored, rst_req_q || !ret_owed_q, aon_clk_i, aon_rst_ni)

  `ARP_ASSERT_KNOWN(a_rsp_known, rsp_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_ctrl_known, {lgcpwrn_o, lgcretn_o, rampwrn_o, ramretn_o, iso_en_o,
                                   ret_save_o, ret_restore_o, rst_req_o, clk_req_o}, aon_clk_i,
                    aon_rst_ni)

endmodule
