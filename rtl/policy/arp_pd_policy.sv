// Domain policy unit: request queue, software and dynamic target, transition orchestration.
// Function : runs one transition at a time towards the effective target (OFF while emerg_off_i,
//            else ON while dbg_hold_i or raise_i, else the system target while valid, else the own
//            target: queue head or activity-driven target, lowered to the idle mode while a
//            cluster holds the domain). Sub-modules: arp_pd_queue (request queue, software
//            target), arp_pd_dyn (dynamic target), arp_pd_tgt (effective target, system target,
//            cluster and debug holds and their drops), arp_pd_start (start rule, dependency
//            outputs, emergency retry), arp_pd_fsm (transition state machine, abort, fault clear,
//            request flops), arp_pd_sts (results, events, status). Once frozen_i is high
//            nothing starts.
// Latency  : a change of the effective target raises seq_req_o (or devch_req_o) one cycle
//            later; each acknowledge hands off to the next request in one cycle; a transition
//            leaving ON starts no earlier than the cycle after is_on_o fell. Events and status
//            follow a completion by one cycle.
// Handshake: push_i/push_ready_o valid/ready. devch and seq are four-phase level
//            request/acknowledge; a request rises only while its acknowledge is low and falls
//            in the cycle after the acknowledge is seen. evt_o fields, fault_clr_i and seq_clr_o
//            are one-cycle pulses (seq_clr_o in the fault_clr_i cycle when no entry is owed).
module arp_pd_policy
  import arp_pkg::*;
  import arp_pd_policy_pkg::*;
#(
    parameter int unsigned QDEPTH = 2
) (
    // Always-on clock and reset
    input  logic                           aon_clk_i,
    input  logic                           aon_rst_ni,
    // Request queue push from the register block (valid/ready)
    input  arp_pol_push_t                  push_i,
    output logic                           push_ready_o,
    // Domain configuration and masked wake level
    input  arp_pd_cfg_t                    cfg_i,
    input  logic                           wake_i,
    // Device activity from the device channel controller
    input  arp_mode_e                      dev_act_i,
    // Dependency matrix
    input  logic                           raise_i,
    input  logic                           parents_ready_i,
    input  logic                           children_clear_i,
    output logic                           need_on_o,
    output logic                           is_on_o,
    // Thermal manager: emergency OFF (level), the retry interval after a deny (cycles) and the
    // trip (level, high until power-on reset: no transition starts)
    input  logic                           emerg_off_i,
    input  logic           [TIMEOUT_W-1:0] emerg_retry_i,
    input  logic                           frozen_i,
    // Cluster unit: the own target is held at most at the cluster's idle mode (level)
    input  logic                           clu_hold_i,
    input  arp_mode_e                      clu_mode_i,
    // System power-state controller: the system target (level) and its drop after a deny,
    // abort or FAULT (level, until the target's valid falls)
    input  arp_sys_tgt_t                   sys_tgt_i,
    output logic                           sys_drop_o,
    // Debug power request: the effective target is ON while high, below the emergency (level)
    input  logic                           dbg_hold_i,
    // Device channel controller (four-phase)
    output arp_devch_req_t                 devch_req_o,
    input  arp_devch_rsp_t                 devch_rsp_i,
    // Switch sequencer (four-phase), and the software fault clear passed on to it (pulses)
    output arp_seq_req_t                   seq_req_o,
    input  arp_seq_rsp_t                   seq_rsp_i,
    input  logic                           fault_clr_i,
    output logic                           seq_clr_o,
    // Clock controller: every clock of the domain idle-gated
    input  logic                           clk_idle_i,
    // Status and event pulses to the register block
    output arp_pd_sts_t                    sts_o,
    output arp_pd_evt_t                    evt_o
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (QDEPTH < 1 || QDEPTH > MAX_QDEPTH) begin : g_chk_qdepth
    $error("arp_pd_policy: QDEPTH out of range");
  end

  // ----------------------------------------------------------------------------------------------
  // Signals between the sub-modules
  // ----------------------------------------------------------------------------------------------
  logic                            q_flush;  // queue held empty, pushes accepted and dropped
  logic                            q_nonempty;
  arp_mode_e                       q_head;
  logic             [QLEVEL_W-1:0] q_level;
  logic                            pop_now;  // head equals the settled mode: DONE at once
  arp_mode_e                       own_sw;
  arp_mode_e                       own_dyn;
  arp_mode_e                       own_base;  // software or dynamic own target
  arp_mode_e                       eff_tgt;
  logic                            sys_use;  // the system target sets the own target
  logic                            clu_hold;  // the cluster hold as applied to the own target
  logic                            clu_deny;  // a deny under the hold: not applied until it falls
  arp_pd_cause_e                   cause;  // source of the effective target
  logic                            start;  // a transition starts this cycle
  arp_pol_st_e                     state;
  arp_mode_e                       cur_mode;  // settled mode
  arp_mode_e                       tgt;  // target of the transition in progress
  logic                            head_done;  // the completing transition served the head
  arp_pol_res_t                    res;  // outcome of the state machine's cycle
  arp_abort_stage_e                abort_stg;  // where the transition in EXIT was cancelled
  logic                            clr_pend;  // a fault clear kept during the device exit
  logic                            idle;  // state IDLE: no transition in progress
  logic                            in_fault;  // state FAULT or FCLR: the domain is in FAULT
  logic                            settled;  // idle and the sequencer reports no FAULT

  // Fields used by other units of the domain (device channel, sequencer, arbiter). The settled
  // mode is kept here; the sequencer's hardware mode is used only to see a transition to ON
  // reach it (clocks running) before that transition completes.
  logic                            unused_in;
  assign unused_in = ^{cfg_i.dist_mode, cfg_i.lat_crit, cfg_i.lgc_weight, cfg_i.ram_weight,
                       cfg_i.dly};

  // Pushes in dynamic mode, during an emergency or the trip and while the system target is
  // valid are accepted and discarded, so the register block never stalls there.
  assign q_flush = cfg_i.dyn_en || emerg_off_i || frozen_i || sys_tgt_i.valid;
  assign idle = (state == ST_IDLE);
  assign in_fault = (state == ST_FAULT) || (state == ST_FCLR);
  assign settled = idle && !seq_rsp_i.fault;

  // ----------------------------------------------------------------------------------------------
  // Request queue and software target
  // ----------------------------------------------------------------------------------------------
  arp_pd_queue #(
      .QDEPTH(QDEPTH)
  ) u_queue (
      .aon_clk_i   (aon_clk_i),
      .aon_rst_ni  (aon_rst_ni),
      .push_i      (push_i),
      .push_ready_o(push_ready_o),
      .flush_i     (q_flush),
      .settled_i   (settled),
      .cur_mode_i  (cur_mode),
      .head_done_i (head_done),
      .res_i       (res),
      .in_fault_i  (in_fault),
      .nonempty_o  (q_nonempty),
      .head_o      (q_head),
      .level_o     (q_level),
      .pop_now_o   (pop_now),
      .own_sw_o    (own_sw)
  );

  // ----------------------------------------------------------------------------------------------
  // Dynamic target: activity, hysteresis and floor
  // ----------------------------------------------------------------------------------------------
  arp_pd_dyn u_dyn (
      .aon_clk_i   (aon_clk_i),
      .aon_rst_ni  (aon_rst_ni),
      .dyn_en_i    (cfg_i.dyn_en),
      .floor_mode_i(cfg_i.floor_mode),
      .idle_hyst_i (cfg_i.idle_hyst),
      .dev_act_i   (dev_act_i),
      .wake_i      (wake_i),
      .emerg_off_i (emerg_off_i),
      .sys_valid_i (sys_tgt_i.valid),
      .res_i       (res),
      .own_dyn_o   (own_dyn)
  );

  // ----------------------------------------------------------------------------------------------
  // Effective target: emergency, debug hold, raise, system target, cluster hold, own target
  // ----------------------------------------------------------------------------------------------
  arp_pd_tgt u_tgt (
      .aon_clk_i  (aon_clk_i),
      .aon_rst_ni (aon_rst_ni),
      .own_sw_i   (own_sw),
      .own_dyn_i  (own_dyn),
      .dyn_en_i   (cfg_i.dyn_en),
      .emerg_off_i(emerg_off_i),
      .dbg_hold_i (dbg_hold_i),
      .raise_i    (raise_i),
      .sys_tgt_i  (sys_tgt_i),
      .sys_drop_o (sys_drop_o),
      .clu_hold_i (clu_hold_i),
      .clu_mode_i (clu_mode_i),
      .res_i      (res),
      .own_base_o (own_base),
      .eff_tgt_o  (eff_tgt),
      .sys_use_o  (sys_use),
      .clu_hold_o (clu_hold),
      .clu_deny_o (clu_deny),
      .cause_o    (cause)
  );

  // ----------------------------------------------------------------------------------------------
  // Start rule, dependency outputs and emergency retry
  // ----------------------------------------------------------------------------------------------
  arp_pd_start u_start (
      .aon_clk_i       (aon_clk_i),
      .aon_rst_ni      (aon_rst_ni),
      .idle_i          (idle),
      .cur_mode_i      (cur_mode),
      .tgt_i           (tgt),
      .res_i           (res),
      .eff_tgt_i       (eff_tgt),
      .devch_ack_i     (devch_rsp_i.ack),
      .seq_ack_i       (seq_rsp_i.ack),
      .fault_lvl_i     (seq_rsp_i.fault),
      .parents_ready_i (parents_ready_i),
      .children_clear_i(children_clear_i),
      .need_on_o       (need_on_o),
      .is_on_o         (is_on_o),
      .emerg_off_i     (emerg_off_i),
      .emerg_retry_i   (emerg_retry_i),
      .frozen_i        (frozen_i),
      .start_o         (start)
  );

  // ----------------------------------------------------------------------------------------------
  // Transition state machine, abort, fault clear and request flops
  // ----------------------------------------------------------------------------------------------
  arp_pd_fsm u_fsm (
      .aon_clk_i   (aon_clk_i),
      .aon_rst_ni  (aon_rst_ni),
      .start_i     (start),
      .eff_tgt_i   (eff_tgt),
      .flush_i     (q_flush),
      .q_nonempty_i(q_nonempty),
      .q_head_i    (q_head),
      .clu_hold_i  (clu_hold),
      .dyn_en_i    (cfg_i.dyn_en),
      .abort_en_i  (cfg_i.abort_en),
      .emerg_off_i (emerg_off_i),
      .devch_req_o (devch_req_o),
      .devch_rsp_i (devch_rsp_i),
      .seq_req_o   (seq_req_o),
      .seq_rsp_i   (seq_rsp_i),
      .fault_clr_i (fault_clr_i),
      .seq_clr_o   (seq_clr_o),
      .state_o     (state),
      .cur_mode_o  (cur_mode),
      .tgt_o       (tgt),
      .head_done_o (head_done),
      .res_o       (res),
      .abort_stg_o (abort_stg),
      .clr_pend_o  (clr_pend)
  );

  // ----------------------------------------------------------------------------------------------
  // Results, events and status
  // ----------------------------------------------------------------------------------------------
  arp_pd_sts u_sts (
      .aon_clk_i      (aon_clk_i),
      .aon_rst_ni     (aon_rst_ni),
      .state_i        (state),
      .cur_mode_i     (cur_mode),
      .res_i          (res),
      .abort_stg_i    (abort_stg),
      .eff_tgt_i      (eff_tgt),
      .pop_now_i      (pop_now),
      .q_level_i      (q_level),
      .wake_i         (wake_i),
      .seq_rsp_i      (seq_rsp_i),
      .seq_clr_i      (seq_clr_o),
      .clr_pend_i     (clr_pend),
      .raise_i        (raise_i),
      .parents_ready_i(parents_ready_i),
      .clk_idle_i     (clk_idle_i),
      .start_i        (start),
      .cause_i        (cause),
      .sts_o          (sts_o),
      .evt_o          (evt_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Assertions across the sub-modules
  // ----------------------------------------------------------------------------------------------
  // Emergency and system target: the queue is flushed (arp_pd_queue checks it empty then)
  `ARP_ASSERT_EXPR(a_emerg_flush, !emerg_off_i || q_flush, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_sys_flush, !sys_tgt_i.valid || q_flush, aon_clk_i, aon_rst_ni)
  // After a deny under the hold, nothing leaves ON again while that hold stands but by the own
  // target itself, the system target or an emergency
  logic leave_on;  // the effective target is below the settled mode ON
  assign leave_on = (cur_mode == MODE_ON) && (eff_tgt != MODE_ON);
  `ARP_ASSERT_EXPR(
      a_clu_deny_no_retry,
      !(clu_deny && start && leave_on) || sys_use || emerg_off_i || (own_base != MODE_ON),
      aon_clk_i, aon_rst_ni)

  // For the cover point: the hold, had it been applied, would start the entry in this cycle
  logic held_start;
  assign held_start = idle && !devch_rsp_i.ack && !seq_rsp_i.ack &&
      (clu_mode_i < own_base) && (cur_mode == MODE_ON) && !sys_use && !raise_i &&
      !dbg_hold_i && !emerg_off_i;

  // The cycle in which the held target would have started the entry again after a deny under
  // the hold, had the hold been applied
  `ARP_COVER(c_clu_deny_blocked, clu_deny && clu_hold_i && held_start, aon_clk_i, aon_rst_ni)

endmodule
