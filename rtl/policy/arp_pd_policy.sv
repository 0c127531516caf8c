// Domain policy unit: request queue, software and dynamic target, transition orchestration.
// Function : runs one transition at a time towards the effective target (OFF while emerg_off_i,
//            else ON while dbg_hold_i or raise_i, else the system target while valid, else the own
//            target: queue head or activity-driven target, lowered to the idle mode while a
//            cluster holds the domain): device entry when leaving ON, sequencer, device exit when
//            reaching ON. A deny rolls back (in an emergency, retried emerg_retry_i cycles later;
//            under a cluster hold, the hold is not applied again until it has fallen);
//            an abortable transition (cluster hold, or dynamic mode with abort_en) whose target is
//            ON again before the sequencer's first switch step is cancelled (at the entry, or by
//            the sequencer's cancel) and exits the devices (ABORTED). FAULT lasts until the
//            sequencer reports it cleared; a clear goes to the sequencer at once or, after a device
//            exit, once a device entry to OFF was accepted. Once frozen_i is high nothing starts.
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

  localparam int unsigned PTR_W = (QDEPTH > 1) ? $clog2(QDEPTH) : 1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(QDEPTH - 1);
  localparam logic [QLEVEL_W-1:0] Q_FULL = QLEVEL_W'(QDEPTH);

  // Transition state machine
  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,  // settled, no transition
    ST_ENTRY = 3'd1,  // device channel entry into the target mode
    ST_SEQ   = 3'd2,  // switch sequencer request
    ST_EXIT  = 3'd3,  // device channel exit to ON (after DONE to ON, or after a clock deny)
    ST_FAULT = 3'd4,  // waiting for the sequencer to report the fault cleared
    ST_FCLR  = 3'd5   // fault clear: device entry to OFF before the sequencer's clear
  } st_e;

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  st_e                         state_q;
  st_e                         state_d;
  arp_mode_e                   cur_mode_q;  // settled mode
  arp_mode_e                   cur_mode_d;
  arp_mode_e                   tgt_q;  // target of the transition in progress
  arp_mode_e                   tgt_d;
  logic                        for_head_q;  // the transition serves the queue head
  logic                        for_head_d;
  logic                        deny_exit_q;  // device exit after a clock deny
  logic                        exit_ack_q;  // the device exit of ST_EXIT has been answered
  logic                        exit_ack_d;
  logic                        deny_exit_d;
  logic                        abortable_q;  // the transition leaving ON may be aborted
  logic                        abortable_d;
  logic                        abort_pend_q;  // the target returned to ON during the entry
  logic                        abort_pend_d;
  logic                        abort_exit_q;  // device exit after an aborted entry
  logic                        abort_exit_d;
  logic                        devch_req_q;
  logic                        devch_req_d;
  arp_mode_e                   devch_mode_q;
  arp_mode_e                   devch_mode_d;
  logic                        seq_req_q;
  logic                        seq_req_d;
  arp_result_e                 last_result_q;
  arp_result_e                 last_result_d;
  arp_pd_evt_t                 evt_q;
  arp_pd_evt_t                 evt_d;
  logic                        wake_q;  // wake level of the previous cycle
  logic                        is_on_q;  // is_on_o of the previous cycle
  arp_mode_e                   sw_tgt_q;  // software target once the queue is empty
  arp_mode_e                   sw_tgt_d;
  arp_mode_e                   dyn_hold_q;  // dynamic target held through the hysteresis
  arp_mode_e                   dyn_hold_d;
  logic        [   HYST_W-1:0] hyst_cnt_q;  // consecutive cycles of lower activity
  logic        [   HYST_W-1:0] hyst_cnt_d;
  logic        [TIMEOUT_W-1:0] retry_cnt_q;  // emergency: cycles left before a denied retry
  logic        [TIMEOUT_W-1:0] retry_cnt_d;
  logic                        dev_out_q;  // FAULT after the device exit: a clear owes an entry
  logic                        dev_out_d;
  logic                        clr_pend_q;  // clear written with the exit in flight
  logic                        clr_pend_d;
  logic                        clr_fwd_q;  // the clear's entry accepted: clear now
  logic                        clr_fwd_d;

  // Request queue
  arp_mode_e   [   QDEPTH-1:0] q_mem_q;
  logic        [    PTR_W-1:0] q_wr_ptr_q;
  logic        [    PTR_W-1:0] q_wr_ptr_d;
  logic        [    PTR_W-1:0] q_rd_ptr_q;
  logic        [    PTR_W-1:0] q_rd_ptr_d;
  logic        [ QLEVEL_W-1:0] q_cnt_q;
  logic        [ QLEVEL_W-1:0] q_cnt_d;

  // ----------------------------------------------------------------------------------------------
  // Combinational signals
  // ----------------------------------------------------------------------------------------------
  logic                        q_full;
  logic                        q_nonempty;
  logic                        q_push;  // store the pushed mode (software mode only)
  logic                        q_pop;  // drop the head
  arp_mode_e                   q_head;
  arp_mode_e                   act_lvl;  // highest mode asked by floor, devices and wake
  arp_mode_e                   own_dyn;
  arp_mode_e                   own_sw;
  arp_mode_e                   own_base;  // software or dynamic own target
  arp_mode_e                   own_tgt;
  arp_mode_e                   eff_tgt;
  logic                        hyst_expired;
  logic                        fault_lvl;  // sequencer reports the domain in FAULT
  logic                        pair_up;  // pending pair needs ON first (parents_ready)
  logic                        pair_down;  // pending pair leaves ON (children_clear)
  logic                        start;  // a transition starts this cycle
  logic                        pop_now;  // head equals the settled mode: DONE at once
  logic                        cmpl;  // a transition completes this cycle
  arp_result_e                 cmpl_res;
  logic                        fault_enter;  // entering FAULT this cycle
  logic                        deny_cmpl;  // a deny: cancels the own target
  logic                        abort_cmpl;  // an abort: cancels the own target as a deny does
  logic                        abort_cond;  // abortable entry with the effective target ON
  logic                        q_flush;  // queue held empty, pushes accepted and dropped
  logic                        retry_wait;  // emergency: a denied attempt waits for its retry
  logic                        owe_entry;  // a clear needs the device entry first
  logic                        clr_req;  // a clear to serve in FAULT (now or pending)
  logic                        clr_denied;  // the clear's entry was denied
  logic                        sys_use;  // the system target sets the own target
  logic                        sys_drop_q;  // system target dropped until its valid falls
  logic                        sys_drop_d;
  logic                        clu_hold;  // the cluster hold as applied to the own target
  logic                        clu_deny_q;  // a deny under the hold: not applied until it falls
  logic                        clu_deny_d;

  assign fault_lvl = seq_rsp_i.fault;

  // Fields used by other units of the domain (device channel, sequencer, arbiter). The settled
  // mode is kept here; the sequencer's hardware mode is used only to see a transition to ON
  // reach it (clocks running) before that transition completes.
  logic unused_in;
  assign unused_in = ^{cfg_i.dist_mode, cfg_i.lat_crit, cfg_i.lgc_weight, cfg_i.ram_weight,
                       cfg_i.dly};

  // ----------------------------------------------------------------------------------------------
  // Request queue: QDEPTH modes, in order; flushed while dynamic mode is on
  // ----------------------------------------------------------------------------------------------
  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] p);
    return (p == PTR_LAST) ? '0 : p + PTR_W'(1);
  endfunction

  assign q_full       = (q_cnt_q == Q_FULL);
  assign q_nonempty   = (q_cnt_q != '0);
  assign q_head       = q_mem_q[q_rd_ptr_q];
  // Pushes in dynamic mode and during an emergency are accepted and discarded, so the register
  // block never stalls there.
  assign q_flush      = cfg_i.dyn_en || emerg_off_i || frozen_i || sys_tgt_i.valid;
  assign push_ready_o = !q_full || q_flush;
  assign q_push       = push_i.valid && push_ready_o && !q_flush;
  assign q_pop        = q_nonempty && (pop_now || (cmpl && for_head_q));

  always_comb begin : p_queue_ptr
    q_wr_ptr_d = q_wr_ptr_q;
    q_rd_ptr_d = q_rd_ptr_q;
    q_cnt_d    = q_cnt_q;
    if (q_flush) begin
      q_wr_ptr_d = '0;
      q_rd_ptr_d = '0;
      q_cnt_d    = '0;
    end else begin
      if (q_push) q_wr_ptr_d = ptr_inc(q_wr_ptr_q);
      if (q_pop) q_rd_ptr_d = ptr_inc(q_rd_ptr_q);
      if (q_push && !q_pop) q_cnt_d = q_cnt_q + QLEVEL_W'(1);
      else if (q_pop && !q_push) q_cnt_d = q_cnt_q - QLEVEL_W'(1);
    end
  end

  // Storage: a datapath register written only at the write pointer.
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      q_mem_q <= {QDEPTH{MODE_OFF}};
    end else if (q_push) begin
      q_mem_q[q_wr_ptr_q] <= push_i.mode;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Own target. Software mode: the queue head, or with an empty queue the mode of the last
  // request popped (so a domain raised by a child returns to it afterwards). Dynamic mode: the
  // highest of floor, device activity and wake; it rises at once (act_lvl enters own_dyn
  // directly) and falls to act_lvl at the end of the idle_hyst-th consecutive cycle of lower
  // activity (idle_hyst 0 acts as 1). While dynamic mode is off the held target follows the
  // settled mode, so enabling it starts the hysteresis from the current mode.
  // ----------------------------------------------------------------------------------------------
  assign act_lvl = arp_mode_max(
      arp_mode_max(cfg_i.floor_mode, dev_act_i), wake_i ? MODE_ON : MODE_OFF
  );
  assign own_dyn = arp_mode_max(act_lvl, dyn_hold_q);
  assign own_sw = q_nonempty ? q_head : sw_tgt_q;
  assign own_base = cfg_i.dyn_en ? own_dyn : own_sw;
  // System target while valid (and not dropped), above the cluster hold: the lower of the own
  // target and the cluster's idle mode
  assign own_tgt = sys_use ? sys_tgt_i.mode :
      ((clu_hold && (clu_mode_i < own_base)) ? clu_mode_i : own_base);
  // The emergency OFF is above everything: debug hold, queue, dynamic target, wake and raise.
  assign eff_tgt = emerg_off_i ? MODE_OFF : ((dbg_hold_i || raise_i) ? MODE_ON : own_tgt);
  assign hyst_expired = ({1'b0, hyst_cnt_q} + (HYST_W + 1)'(1)) >= {1'b0, cfg_i.idle_hyst};

  // A deny leaves the domain where it is and a fault ends at OFF: either cancels the software
  // target, so a denied transition is not retried by itself. In dynamic mode and during an
  // emergency the software target follows the settled mode, so leaving either keeps the domain
  // where it is.
  always_comb begin : p_sw_target
    sw_tgt_d = sw_tgt_q;
    if (q_flush) sw_tgt_d = cur_mode_d;
    else if (fault_enter) sw_tgt_d = MODE_OFF;
    else if (deny_cmpl || abort_cmpl) sw_tgt_d = cur_mode_d;
    else if (q_pop) sw_tgt_d = q_head;
  end

  always_comb begin : p_dyn_target
    dyn_hold_d = dyn_hold_q;
    hyst_cnt_d = hyst_cnt_q;
    if (!cfg_i.dyn_en || deny_cmpl || abort_cmpl || emerg_off_i || sys_tgt_i.valid) begin
      dyn_hold_d = cur_mode_d;
      hyst_cnt_d = '0;
    end else if (act_lvl >= dyn_hold_q) begin
      dyn_hold_d = act_lvl;
      hyst_cnt_d = '0;
    end else if (hyst_expired) begin
      dyn_hold_d = act_lvl;
      hyst_cnt_d = '0;
    end else begin
      hyst_cnt_d = hyst_cnt_q + HYST_W'(1);
    end
  end

  // System target. While valid the queue is held empty and both own targets follow the settled
  // mode (above), so when valid falls a software-mode domain keeps the mode reached and a
  // dynamic-mode domain starts its hysteresis from it. A deny, abort or FAULT while valid drops
  // the system target until valid falls or the next load, so that a refused move is not retried
  // by itself (the deny or abort has set the own target to the settled mode); the controller
  // sees the drop. The load is the later decision: it clears a drop standing or rising in its
  // cycle and the target is followed from the load's cycle on; a completion in the load's cycle
  // (its event one cycle later, after the load) raises the drop again.
  assign sys_use = sys_tgt_i.valid && (sys_tgt_i.load || !sys_drop_q);
  assign sys_drop_d = sys_tgt_i.valid &&
      ((sys_drop_q && !sys_tgt_i.load) || deny_cmpl || abort_cmpl || fault_enter);
  assign sys_drop_o = sys_drop_q;

  // Cluster hold as applied. A deny completed under the hold sets the own target to the settled
  // mode (ON), but the cluster unit sees the deny only through its pipeline and drops the hold
  // three cycles after the completion; the handshakes are back at zero before that, so the
  // lowered target would start the entry again at once. From the completion until the hold
  // falls the hold is therefore not applied: no attempt starts until the cluster unit has run
  // its residency count again and raised a new hold.
  assign clu_hold = clu_hold_i && !clu_deny_q;
  assign clu_deny_d = clu_hold_i && (clu_deny_q || deny_cmpl);

  // For the cover point: the hold, had it been applied, would start the entry in this cycle
  logic held_start;
  assign held_start = (state_q == ST_IDLE) && !devch_rsp_i.ack && !seq_rsp_i.ack &&
      (clu_mode_i < own_base) && (cur_mode_q == MODE_ON) && !sys_use && !raise_i &&
      !dbg_hold_i && !emerg_off_i;

  // The two drops: of the system target and of the cluster hold
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      sys_drop_q <= 1'b0;
      clu_deny_q <= 1'b0;
    end else begin
      sys_drop_q <= sys_drop_d;
      clu_deny_q <= clu_deny_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Start conditions and dependency outputs
  // ----------------------------------------------------------------------------------------------
  // A pair that needs ON on the way (to ON, or through ON) waits for parents_ready_i. A pair
  // that leaves ON waits for children_clear_i and for is_on_o to have been low for a cycle: the
  // dependency matrix publishes is_on_o one cycle late, so a child that saw this domain ON in the
  // previous cycle may start towards ON now; dropping is_on_o first closes that window.
  assign pair_up = (eff_tgt == MODE_ON) || arp_pair_via_on(cur_mode_q, eff_tgt);
  assign pair_down = (cur_mode_q == MODE_ON) && (eff_tgt != MODE_ON);

  assign start = (state_q == ST_IDLE) && !fault_lvl && (eff_tgt != cur_mode_q) &&
      !devch_rsp_i.ack && !seq_rsp_i.ack && (!pair_up || parents_ready_i) &&
      (!pair_down || (children_clear_i && !is_on_q)) && !retry_wait && !frozen_i;

  assign pop_now = (state_q == ST_IDLE) && !fault_lvl && !q_flush && q_nonempty &&
      (q_head == cur_mode_q);

  // Emergency retry: a deny while emerg_off_i is high blocks the next start until emerg_retry_i
  // cycles after the completion cycle (the count is loaded with the interval less one, so an
  // interval R lets the retry start in the R-th cycle after the completion; the handshakes'
  // return to zero makes that at least the third).
  assign retry_wait = emerg_off_i && (retry_cnt_q != '0);

  always_comb begin : p_retry
    retry_cnt_d = '0;
    if (emerg_off_i) begin
      if (deny_cmpl) begin
        retry_cnt_d = (emerg_retry_i == '0) ? '0 : emerg_retry_i - TIMEOUT_W'(1);
      end else if (retry_cnt_q != '0) begin
        retry_cnt_d = retry_cnt_q - TIMEOUT_W'(1);
      end
    end
  end

  always_comb begin : p_need_on
    need_on_o = (cur_mode_q == MODE_ON) || (eff_tgt == MODE_ON);
    if (state_q == ST_IDLE) begin
      if (arp_pair_uses_on(cur_mode_q, eff_tgt)) need_on_o = 1'b1;
    end else begin
      if (arp_pair_uses_on(cur_mode_q, tgt_q)) need_on_o = 1'b1;
    end
  end

  // ON, idle, and no transition pending (the effective target is ON as well).
  assign is_on_o = (cur_mode_q == MODE_ON) && (state_q == ST_IDLE) && (eff_tgt == MODE_ON) &&
      !fault_lvl;

  // Abort stages and the sequencer's cancel
  arp_abort_stage_e abort_stg_q;  // where the transition in EXIT was cancelled
  arp_abort_stage_e abort_stg_d;
  arp_abort_stage_e last_abort_q;  // stage of the last ABORTED result (status)
  arp_abort_stage_e last_abort_d;
  logic             seq_cancel_q;  // cancel of the sequencer's down leg
  logic             seq_cancel_d;
  logic             cancel_cond;  // the abort condition during the sequencer request

  // ----------------------------------------------------------------------------------------------
  // Transition state machine
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_fsm
    state_d      = state_q;
    cur_mode_d   = cur_mode_q;
    tgt_d        = tgt_q;
    for_head_d   = for_head_q && !q_flush;
    deny_exit_d  = deny_exit_q;
    abortable_d  = abortable_q;
    abort_exit_d = abort_exit_q;
    abort_stg_d  = abort_stg_q;
    exit_ack_d   = exit_ack_q;
    dev_out_d    = dev_out_q;
    clr_fwd_d    = 1'b0;
    clr_denied   = 1'b0;
    cmpl         = 1'b0;
    cmpl_res     = RES_NONE;
    fault_enter  = 1'b0;
    unique case (state_q)
      ST_IDLE: begin
        if (fault_lvl) begin
          state_d     = ST_FAULT;
          fault_enter = 1'b1;
        end else if (start) begin
          tgt_d        = eff_tgt;
          for_head_d   = !q_flush && q_nonempty && (q_head == eff_tgt);
          deny_exit_d  = 1'b0;
          abort_exit_d = 1'b0;
          // Leaving ON under a cluster hold, or in dynamic mode with the abort enabled
          abortable_d  = (cur_mode_q == MODE_ON) && (clu_hold || (cfg_i.dyn_en && cfg_i.abort_en));
          state_d      = (cur_mode_q == MODE_ON) ? ST_ENTRY : ST_SEQ;
        end
      end
      ST_ENTRY: begin
        if (devch_req_q && devch_rsp_i.ack) begin
          if (devch_rsp_i.denied) begin
            cmpl     = 1'b1;
            cmpl_res = RES_DENIED;
            state_d  = ST_IDLE;
          end else if (abort_pend_q || abort_cond) begin
            // Cancelled before the sequencer request: the devices, all of which accepted, exit
            // again
            abort_exit_d = 1'b1;
            abort_stg_d  = ABORT_DEVCH;
            state_d      = ST_EXIT;
          end else begin
            state_d = ST_SEQ;
          end
        end
      end
      ST_SEQ: begin
        if (seq_req_q && seq_rsp_i.ack) begin
          unique case (seq_rsp_i.result)
            RES_DENIED: begin
              deny_exit_d = 1'b1;
              state_d     = ST_EXIT;
            end
            RES_FAULT: begin
              cmpl        = 1'b1;
              cmpl_res    = RES_FAULT;
              fault_enter = 1'b1;
              state_d     = ST_FAULT;
            end
            RES_ABORTED: begin
              // The cancel was taken before the first switch step and the sequencer has undone
              // its stages (mode ON): the devices, all of which accepted, exit again
              abort_exit_d = 1'b1;
              abort_stg_d  = seq_rsp_i.abort_stage;
              state_d      = ST_EXIT;
            end
            default: begin
              if (tgt_q == MODE_ON) begin
                state_d = ST_EXIT;
              end else begin
                cur_mode_d = tgt_q;
                cmpl       = 1'b1;
                cmpl_res   = RES_DONE;
                state_d    = ST_IDLE;
              end
            end
          endcase
        end
      end
      ST_EXIT: begin
        // The sequencer answers a transition to ON once reset is released and isolation is off,
        // while the clocks still go from OPEN to RUN, so the device exit runs in parallel with
        // the clock exit. The request completes when the device exit is answered and the
        // hardware mode reads ON (clocks running); a timeout of the clocks' RUN (sequencer
        // FAULT) completes it as FAULT, once the device exit, which cannot be abandoned, is
        // answered.
        if (devch_req_q && devch_rsp_i.ack) begin
          exit_ack_d = 1'b1;
        end
        if (exit_ack_d) begin
          if (fault_lvl) begin
            // The devices are out of their low-power state: a clear owes them an entry first
            cmpl        = 1'b1;
            cmpl_res    = RES_FAULT;
            fault_enter = 1'b1;
            exit_ack_d  = 1'b0;
            dev_out_d   = 1'b1;
            state_d     = ST_FAULT;
          end else if (seq_rsp_i.mode == MODE_ON) begin
            cur_mode_d = MODE_ON;
            cmpl       = 1'b1;
            cmpl_res   = abort_exit_q ? RES_ABORTED : (deny_exit_q ? RES_DENIED : RES_DONE);
            exit_ack_d = 1'b0;
            state_d    = ST_IDLE;
          end
        end
      end
      ST_FAULT: begin
        if (!fault_lvl && !seq_rsp_i.ack) begin
          cur_mode_d = MODE_OFF;
          dev_out_d  = 1'b0;
          state_d    = ST_IDLE;
        end else if (clr_req && dev_out_q) begin
          state_d = ST_FCLR;
        end
      end
      ST_FCLR: begin
        // Fault clear of a domain whose devices were exited: entry to OFF first. Accepted: the
        // clear goes on to the sequencer; denied (the channel has backed out the accepted
        // slots): the clear is refused, the domain stays in FAULT with its devices running.
        if (devch_req_q && devch_rsp_i.ack) begin
          state_d = ST_FAULT;
          if (devch_rsp_i.denied) begin
            clr_denied = 1'b1;
          end else begin
            dev_out_d = 1'b0;
            clr_fwd_d = 1'b1;
          end
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  assign deny_cmpl  = cmpl && (cmpl_res == RES_DENIED);
  assign abort_cmpl = cmpl && (cmpl_res == RES_ABORTED);

  // ----------------------------------------------------------------------------------------------
  // Abort of an entry: the effective target back at ON in any cycle of the entry, while the
  // transition is abortable. Kept until the entry's acknowledge; an emergency cancels it (the
  // effective target is then OFF).
  // ----------------------------------------------------------------------------------------------
  assign abort_cond = (state_q == ST_ENTRY) && abortable_q && (eff_tgt == MODE_ON);

  always_comb begin : p_abort_pend
    abort_pend_d = 1'b0;
    if (state_q == ST_ENTRY && state_d == ST_ENTRY && !emerg_off_i) begin
      abort_pend_d = abort_pend_q || abort_cond;
    end
  end

  // Past the entry, up to the sequencer's first switch step: the same condition while the
  // sequencer request of the down leg is high raises the sequencer's cancel (a flop, so the
  // sequencer sees it one cycle after the condition), kept until the sequencer's acknowledge.
  // The sequencer ignores it once its first switch step has started.
  assign cancel_cond = (state_q == ST_SEQ) && seq_req_q && abortable_q && (eff_tgt == MODE_ON);

  always_comb begin : p_seq_cancel
    seq_cancel_d = 1'b0;
    if (state_q == ST_SEQ && state_d == ST_SEQ && seq_req_q) begin
      seq_cancel_d = seq_cancel_q || cancel_cond;
    end
  end

  // Abort stage of the status: set by an ABORTED result, kept until the next one
  always_comb begin : p_last_abort
    last_abort_d = last_abort_q;
    if (abort_cmpl) last_abort_d = abort_stg_q;
  end

  // ----------------------------------------------------------------------------------------------
  // Fault clear. Without an entry owed the pulse goes to the sequencer in its own cycle (the
  // sequencer ignores it outside FAULT). A clear written while the device exit of a faulted
  // transition is still in flight is kept and served once that exit is answered.
  // ----------------------------------------------------------------------------------------------
  assign owe_entry = dev_out_q || (state_q == ST_EXIT) || (state_q == ST_FCLR);
  assign clr_req   = fault_clr_i || clr_pend_q;
  assign seq_clr_o = (fault_clr_i && !owe_entry) || clr_fwd_q;

  always_comb begin : p_clr_pend
    clr_pend_d = 1'b0;
    if (state_q == ST_EXIT && (state_d == ST_EXIT || state_d == ST_FAULT)) begin
      clr_pend_d = clr_pend_q || (fault_clr_i && fault_lvl);
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Request flops: a request rises when its state is entered and the previous acknowledge has
  // fallen, stays high until its acknowledge, and falls in the cycle after.
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_devch_req
    devch_req_d  = devch_req_q;
    devch_mode_d = devch_mode_q;
    if (devch_req_q) begin
      if (devch_rsp_i.ack) devch_req_d = 1'b0;
    end else if ((state_d == ST_ENTRY || state_d == ST_EXIT || state_d == ST_FCLR) &&
                 !devch_rsp_i.ack) begin
      devch_req_d = 1'b1;
      unique case (state_d)
        ST_EXIT: devch_mode_d = MODE_ON;
        ST_FCLR: devch_mode_d = MODE_OFF;
        default: devch_mode_d = tgt_d;
      endcase
    end
  end

  always_comb begin : p_seq_req
    seq_req_d = seq_req_q;
    if (seq_req_q) begin
      if (seq_rsp_i.ack) seq_req_d = 1'b0;
    end else if (state_d == ST_SEQ && !seq_rsp_i.ack) begin
      seq_req_d = 1'b1;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Results and events
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_result
    last_result_d = last_result_q;
    if (cmpl) last_result_d = cmpl_res;
    else if (clr_denied) last_result_d = RES_DENIED;
    else if (pop_now) last_result_d = RES_DONE;
  end

  always_comb begin : p_evt
    evt_d.done    = (cmpl && (cmpl_res == RES_DONE)) || pop_now;
    evt_d.denied  = (cmpl && (cmpl_res == RES_DENIED)) || clr_denied;
    evt_d.fault   = fault_enter;
    evt_d.wake    = wake_i && !wake_q;
    evt_d.aborted = abort_cmpl;
  end

  // The fault level falls only through a clear, which leaves FAULT at OFF in that cycle
  always_comb begin : p_evt_fclr
    evt_d.fclr_done = (state_q == ST_FAULT) && !fault_lvl && !seq_rsp_i.ack;
    evt_d.fclr_fail = seq_rsp_i.clr_fail;
  end

  // ----------------------------------------------------------------------------------------------
  // Register update
  // ----------------------------------------------------------------------------------------------
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      state_q       <= ST_IDLE;
      cur_mode_q    <= MODE_OFF;
      tgt_q         <= MODE_OFF;
      for_head_q    <= 1'b0;
      deny_exit_q   <= 1'b0;
      abortable_q   <= 1'b0;
      abort_pend_q  <= 1'b0;
      abort_exit_q  <= 1'b0;
      abort_stg_q   <= ABORT_NONE;
      last_abort_q  <= ABORT_NONE;
      seq_cancel_q  <= 1'b0;
      exit_ack_q    <= 1'b0;
      devch_req_q   <= 1'b0;
      devch_mode_q  <= MODE_OFF;
      seq_req_q     <= 1'b0;
      last_result_q <= RES_NONE;
      evt_q         <= '0;
      wake_q        <= 1'b0;
      is_on_q       <= 1'b0;
      sw_tgt_q      <= MODE_OFF;
      dyn_hold_q    <= MODE_OFF;
      hyst_cnt_q    <= '0;
      retry_cnt_q   <= '0;
      dev_out_q     <= 1'b0;
      clr_pend_q    <= 1'b0;
      clr_fwd_q     <= 1'b0;
      q_wr_ptr_q    <= '0;
      q_rd_ptr_q    <= '0;
      q_cnt_q       <= '0;
    end else begin
      state_q       <= state_d;
      cur_mode_q    <= cur_mode_d;
      tgt_q         <= tgt_d;
      for_head_q    <= for_head_d;
      deny_exit_q   <= deny_exit_d;
      abortable_q   <= abortable_d;
      abort_pend_q  <= abort_pend_d;
      abort_exit_q  <= abort_exit_d;
      abort_stg_q   <= abort_stg_d;
      last_abort_q  <= last_abort_d;
      seq_cancel_q  <= seq_cancel_d;
      exit_ack_q    <= exit_ack_d;
      devch_req_q   <= devch_req_d;
      devch_mode_q  <= devch_mode_d;
      seq_req_q     <= seq_req_d;
      last_result_q <= last_result_d;
      evt_q         <= evt_d;
      wake_q        <= wake_i;
      is_on_q       <= is_on_o;
      sw_tgt_q      <= sw_tgt_d;
      dyn_hold_q    <= dyn_hold_d;
      hyst_cnt_q    <= hyst_cnt_d;
      retry_cnt_q   <= retry_cnt_d;
      dev_out_q     <= dev_out_d;
      clr_pend_q    <= clr_pend_d;
      clr_fwd_q     <= clr_fwd_d;
      q_wr_ptr_q    <= q_wr_ptr_d;
      q_rd_ptr_q    <= q_rd_ptr_d;
      q_cnt_q       <= q_cnt_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------------------------
  assign devch_req_o.req  = devch_req_q;
  assign devch_req_o.mode = devch_mode_q;
  assign seq_req_o.req    = seq_req_q;
  assign seq_req_o.mode   = tgt_q;
  assign seq_req_o.cancel = seq_cancel_q;
  assign evt_o            = evt_q;

  always_comb begin : p_sts
    sts_o.cur_mode      = cur_mode_q;
    sts_o.tgt_mode      = eff_tgt;
    sts_o.busy          = (state_q != ST_IDLE) && (state_q != ST_FAULT);  // ST_FCLR counts
    sts_o.fault         = (state_q == ST_FAULT) || fault_lvl;
    sts_o.last_result   = last_result_q;
    sts_o.q_level       = q_cnt_q;
    sts_o.clk_idle      = clk_idle_i && (cur_mode_q == MODE_ON);
    sts_o.fault_step    = seq_rsp_i.fault_step;
    sts_o.fault_code    = seq_rsp_i.fault_code;
    sts_o.raise         = raise_i;
    sts_o.parents_ready = parents_ready_i;
    sts_o.abort_stage   = last_abort_q;
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // Queue
  `ARP_ASSERT_EXPR(a_q_level, q_cnt_q <= Q_FULL, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_push_hold, push_i.valid && !push_ready_o |=> push_i.valid && $stable(push_i.mode),
              aon_clk_i, aon_rst_ni)
  // Device channel four-phase handshake
  `ARP_ASSERT(a_devch_rise, $rose(devch_req_q) |-> $past(!devch_rsp_i.ack), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_devch_fall, $fell(devch_req_q) |-> $past(devch_rsp_i.ack), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_devch_mode, devch_req_q && $past(devch_req_q) |-> $stable(devch_mode_q), aon_clk_i,
              aon_rst_ni)
  `ARP_ASSERT(a_devch_ack_rise, $rose(devch_rsp_i.ack) |-> $past(devch_req_q), aon_clk_i,
              aon_rst_ni)
  `ARP_ASSERT(a_devch_ack_fall, $fell(devch_rsp_i.ack) |-> $past(!devch_req_q), aon_clk_i,
              aon_rst_ni)
  // Sequencer four-phase handshake
  `ARP_ASSERT(a_seq_rise, $rose(seq_req_q) |-> $past(!seq_rsp_i.ack), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_seq_fall, $fell(seq_req_q) |-> $past(seq_rsp_i.ack), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_seq_mode, seq_req_q && $past(seq_req_q) |-> $stable(tgt_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_seq_ack_rise, $rose(seq_rsp_i.ack) |-> $past(seq_req_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_seq_ack_fall, $fell(seq_rsp_i.ack) |-> $past(!seq_req_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_seq_result, !(seq_req_q && seq_rsp_i.ack) || (seq_rsp_i.result != RES_NONE),
                   aon_clk_i, aon_rst_ni)
  // One request at a time towards the two units
  `ARP_ASSERT_EXPR(a_one_req, !(devch_req_q && seq_req_q), aon_clk_i, aon_rst_ni)
  // Dependency rule, as seen by this domain
  `ARP_ASSERT_EXPR(a_up_parents, !(start && pair_up) || parents_ready_i, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_down_children, !(start && pair_down) || children_clear_i, aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_busy_need_on, (state_q == ST_IDLE) || !arp_pair_uses_on(cur_mode_q, tgt_q
                   ) || need_on_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_is_on_idle, !is_on_o || (state_q == ST_IDLE), aon_clk_i, aon_rst_ni)
  // Emergency: no transition starts towards ON, the queue stays empty, and a denied attempt
  // waits for its retry interval
  `ARP_ASSERT_EXPR(a_emerg_no_up, !(emerg_off_i && start) || (eff_tgt == MODE_OFF), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_emerg_flush, !emerg_off_i || (q_cnt_d == '0), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_emerg_retry, !(emerg_off_i && start) || (retry_cnt_q == '0), aon_clk_i,
                   aon_rst_ni)
  // Trip: nothing starts once frozen (the thermal sequencer holds frozen until power-on reset)
  `ARP_ASSERT_EXPR(a_frozen_no_start, !(frozen_i && start), aon_clk_i, aon_rst_ni)
  // Fault clear: the sequencer gets a clear only with the devices quiesced (no entry owed)
  `ARP_ASSERT_EXPR(a_clr_quiesced, !seq_clr_o || !dev_out_q, aon_clk_i, aon_rst_ni)
  // The clear's device entry runs only in FAULT with the devices exited, towards OFF
  `ARP_ASSERT_EXPR(a_fclr_entry, (state_q != ST_FCLR) || (dev_out_q && fault_lvl), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_fclr_mode, !(devch_req_q && state_q == ST_FCLR) || (devch_mode_q == MODE_OFF),
                   aon_clk_i, aon_rst_ni)
  // Cluster hold and abort: the hold never asks for ON; an abort only for an abortable entry
  // that was not denied, or for a cancel the sequencer took; the abort exit never overlaps a
  // sequencer request, and it ends with the domain ON
  `ARP_ASSERT_EXPR(a_clu_mode, !clu_hold_i || (clu_mode_i != MODE_ON), aon_clk_i, aon_rst_ni)
  // After a deny under the hold, nothing leaves ON again while that hold stands but by the own
  // target itself, the system target or an emergency
  `ARP_ASSERT_EXPR(
      a_clu_deny_no_retry,
      !(clu_deny_q && start && pair_down) || sys_use || emerg_off_i || (own_base != MODE_ON),
      aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(
      a_abort_entry,
      !(state_q == ST_ENTRY && state_d == ST_EXIT) || (abortable_q && !devch_rsp_i.denied),
      aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_abort_no_seq, !(abort_exit_q && (seq_req_q || state_q == ST_SEQ)), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_abort_on, !abort_cmpl || (cur_mode_d == MODE_ON), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_abort_pend, !abort_pend_q || (state_q == ST_ENTRY && abortable_q), aon_clk_i,
                   aon_rst_ni)
  // The sequencer's cancel: only with the sequencer request of an abortable down leg from ON;
  // ABORTED from the sequencer only to a cancel, with a sequencer stage
  `ARP_ASSERT_EXPR(
      a_cancel_down,
      !seq_cancel_q || (state_q == ST_SEQ && seq_req_q && abortable_q && cur_mode_q == MODE_ON && tgt_q != MODE_ON),
      aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(
      a_abort_seq,
      !(state_q == ST_SEQ && seq_req_q && seq_rsp_i.ack && seq_rsp_i.result == RES_ABORTED) || (seq_cancel_q && seq_rsp_i.abort_stage inside {ABORT_CLK_STOP, ABORT_ISO, ABORT_SAVE, ABORT_RST}),
      aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_abort_stg, !abort_exit_q || (abort_stg_q != ABORT_NONE), aon_clk_i, aon_rst_ni)
  // Events
  `ARP_ASSERT_EXPR(a_evt_excl, !(evt_q.done && evt_q.denied), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_evt_abort_excl, !(evt_q.aborted && (evt_q.done || evt_q.denied)), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_req, {devch_req_o, seq_req_o}, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_dep, {need_on_o, is_on_o, push_ready_o}, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_emerg, {emerg_off_i, frozen_i}, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_clu, {clu_hold_i, clu_mode_i}, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_sys, {sys_tgt_i, sys_drop_o, dbg_hold_i}, aon_clk_i, aon_rst_ni)
  // System target: the queue stays empty while it is valid, and a drop lasts only while valid
  `ARP_ASSERT_EXPR(a_sys_flush, !sys_tgt_i.valid || (q_cnt_d == '0), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_sys_drop, sys_drop_q |-> $past(sys_tgt_i.valid), aon_clk_i, aon_rst_ni)
  // A load clears the drop: it is high after a load only from a completion in the load's cycle
  `ARP_ASSERT(a_sys_drop_load,
              sys_tgt_i.load && !deny_cmpl && !abort_cmpl && !fault_enter |=> !sys_drop_q,
              aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_sys_load_drop_rise, sys_tgt_i.load && sys_drop_q && !$past(sys_drop_q), aon_clk_i,
             aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_sts, {sts_o, evt_o}, aon_clk_i, aon_rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Cover points of the abort: where the abort condition is first seen, a deny winning over a
  // pending abort, an emergency cancelling it, the sequencer's cancel raised, answered ABORTED
  // and ignored past the point of no return (the down leg completed DONE), an ABORTED completion
  // ----------------------------------------------------------------------------------------------
  `ARP_COVER(c_abort_wait, abort_cond && !abort_pend_q && devch_req_q && !devch_rsp_i.ack,
             aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_abort_at_ack,
             abort_cond && !abort_pend_q && devch_req_q && devch_rsp_i.ack && !devch_rsp_i.denied,
             aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_abort_denied,
             (abort_pend_q || abort_cond) && devch_req_q && devch_rsp_i.ack && devch_rsp_i.denied,
             aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_abort_emerg, abort_pend_q && emerg_off_i, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_seq_cancel, cancel_cond && !seq_cancel_q, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_seq_aborted, (state_q == ST_SEQ) && state_d == ST_EXIT && abort_exit_d, aon_clk_i,
             aon_rst_ni)
  `ARP_COVER(
      c_past_point,
      (state_q == ST_SEQ) && seq_cancel_q && seq_req_q && seq_rsp_i.ack && seq_rsp_i.result == RES_DONE,
      aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_aborted, abort_cmpl, aon_clk_i, aon_rst_ni)
  // A deny under the cluster hold; the cycle in which the held target would have started the
  // entry again had the hold been applied; the hold falling after such a deny
  `ARP_COVER(c_clu_deny, deny_cmpl && clu_hold_i, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_clu_deny_blocked, clu_deny_q && clu_hold_i && held_start, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_clu_deny_end, clu_deny_q && !clu_hold_i, aon_clk_i, aon_rst_ni)

endmodule
