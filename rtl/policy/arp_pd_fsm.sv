// Transition state machine of the domain policy unit, with the abort and the fault clear.
// Function : one transition at a time towards the effective target: device entry when leaving
//            ON, sequencer, device exit when reaching ON; a deny rolls back. An abortable
//            transition (cluster hold, or dynamic mode with abort_en) whose target is ON again
//            before the sequencer's first switch step is cancelled, at the entry or by the
//            sequencer's cancel, and exits the devices (ABORTED). FAULT lasts until the sequencer
//            reports it cleared; a clear goes to the sequencer at once or, after a device exit,
//            once a device entry to OFF was accepted.
// Latency  : start_i raises seq_req_o (or devch_req_o) in the next cycle; each acknowledge hands
//            off to the next request in one cycle; res_o is valid in the completion's cycle.
// Handshake: devch and seq are four-phase level request/acknowledge; a request rises only while
//            its acknowledge is low and falls in the cycle after the acknowledge is seen.
//            fault_clr_i and seq_clr_o are one-cycle pulses (seq_clr_o in the fault_clr_i cycle
//            when no entry is owed).
module arp_pd_fsm
  import arp_pkg::*;
  import arp_pd_policy_pkg::*;
(
    // Always-on clock and reset
    input  logic             aon_clk_i,
    input  logic             aon_rst_ni,
    // Start rule: a transition starts in this cycle, towards the effective target
    input  logic             start_i,
    input  arp_mode_e        eff_tgt_i,
    // Request queue: flushed, non-empty, head (whether the transition serves the head)
    input  logic             flush_i,
    input  logic             q_nonempty_i,
    input  arp_mode_e        q_head_i,
    // Abortable start: the cluster hold as applied, dynamic mode and its abort enable
    input  logic             clu_hold_i,
    input  logic             dyn_en_i,
    input  logic             abort_en_i,
    // Emergency OFF (level): cancels a pending abort
    input  logic             emerg_off_i,
    // Device channel controller (four-phase)
    output arp_devch_req_t   devch_req_o,
    input  arp_devch_rsp_t   devch_rsp_i,
    // Switch sequencer (four-phase), and the software fault clear passed on to it (pulses)
    output arp_seq_req_t     seq_req_o,
    input  arp_seq_rsp_t     seq_rsp_i,
    input  logic             fault_clr_i,
    output logic             seq_clr_o,
    // State, settled mode, target of the transition in progress, the completing transition
    // served the queue head (pulse), the outcome of the cycle, and where the transition in EXIT
    // was cancelled
    output arp_pol_st_e      state_o,
    output arp_mode_e        cur_mode_o,
    output arp_mode_e        tgt_o,
    output logic             head_done_o,
    output arp_pol_res_t     res_o,
    output arp_abort_stage_e abort_stg_o,
    // A fault clear written during the device exit is kept, to be served once it is answered
    output logic             clr_pend_o
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  arp_pol_st_e      state_q;
  arp_pol_st_e      state_d;
  arp_mode_e        cur_mode_q;  // settled mode
  arp_mode_e        cur_mode_d;
  arp_mode_e        tgt_q;  // target of the transition in progress
  arp_mode_e        tgt_d;
  logic             for_head_q;  // the transition serves the queue head
  logic             for_head_d;
  logic             deny_exit_q;  // device exit after a clock deny
  logic             deny_exit_d;
  logic             exit_ack_q;  // the device exit of ST_EXIT has been answered
  logic             exit_ack_d;
  logic             abortable_q;  // the transition leaving ON may be aborted
  logic             abortable_d;
  logic             abort_pend_q;  // the target returned to ON during the entry
  logic             abort_pend_d;
  logic             abort_exit_q;  // device exit after an aborted entry
  logic             abort_exit_d;
  arp_abort_stage_e abort_stg_q;  // where the transition in EXIT was cancelled
  arp_abort_stage_e abort_stg_d;
  logic             seq_cancel_q;  // cancel of the sequencer's down leg
  logic             seq_cancel_d;
  logic             devch_req_q;
  logic             devch_req_d;
  arp_mode_e        devch_mode_q;
  arp_mode_e        devch_mode_d;
  logic             seq_req_q;
  logic             seq_req_d;
  logic             dev_out_q;  // FAULT after the device exit: a clear owes an entry
  logic             dev_out_d;
  logic             clr_pend_q;  // clear written with the exit in flight
  logic             clr_pend_d;
  logic             clr_fwd_q;  // the clear's entry accepted: clear now
  logic             clr_fwd_d;

  // ----------------------------------------------------------------------------------------------
  // Combinational signals
  // ----------------------------------------------------------------------------------------------
  logic             fault_lvl;  // sequencer reports the domain in FAULT
  logic             cmpl;  // a transition completes this cycle
  arp_result_e      cmpl_res;
  logic             fault_enter;  // entering FAULT this cycle
  logic             clr_denied;  // the clear's entry was denied
  logic             abort_cmpl;  // an abort: cancels the own target as a deny does
  logic             abort_cond;  // abortable entry with the effective target ON
  logic             cancel_cond;  // the abort condition during the sequencer request
  logic             owe_entry;  // a clear needs the device entry first
  logic             clr_req;  // a clear to serve in FAULT (now or pending)

  // Fields of the sequencer's response that go to the status only
  logic             unused_rsp;
  assign unused_rsp = ^{seq_rsp_i.fault_step, seq_rsp_i.fault_code, seq_rsp_i.clr_fail};

  assign fault_lvl  = seq_rsp_i.fault;

  // ----------------------------------------------------------------------------------------------
  // Transition state machine
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_fsm
    state_d      = state_q;
    cur_mode_d   = cur_mode_q;
    tgt_d        = tgt_q;
    for_head_d   = for_head_q && !flush_i;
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
        end else if (start_i) begin
          tgt_d        = eff_tgt_i;
          for_head_d   = !flush_i && q_nonempty_i && (q_head_i == eff_tgt_i);
          deny_exit_d  = 1'b0;
          abort_exit_d = 1'b0;
          // Leaving ON under a cluster hold, or in dynamic mode with the abort enabled
          abortable_d  = (cur_mode_q == MODE_ON) && (clu_hold_i || (dyn_en_i && abort_en_i));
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

  // ----------------------------------------------------------------------------------------------
  // Abort of an entry: the effective target back at ON in any cycle of the entry, while the
  // transition is abortable. Kept until the entry's acknowledge; an emergency cancels it (the
  // effective target is then OFF).
  // ----------------------------------------------------------------------------------------------
  assign abort_cond = (state_q == ST_ENTRY) && abortable_q && (eff_tgt_i == MODE_ON);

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
  assign cancel_cond = (state_q == ST_SEQ) && seq_req_q && abortable_q && (eff_tgt_i == MODE_ON);

  always_comb begin : p_seq_cancel
    seq_cancel_d = 1'b0;
    if (state_q == ST_SEQ && state_d == ST_SEQ && seq_req_q) begin
      seq_cancel_d = seq_cancel_q || cancel_cond;
    end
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
  // fallen, stays high until its acknowledge, and falls in the cycle after. The device exit is
  // requested once per ST_EXIT: after its answer the state waits for the hardware mode ON (the
  // clocks may still be on their way to RUN), with no second request once the acknowledge falls.
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_devch_req
    devch_req_d  = devch_req_q;
    devch_mode_d = devch_mode_q;
    if (devch_req_q) begin
      if (devch_rsp_i.ack) devch_req_d = 1'b0;
    end else if ((state_d == ST_ENTRY || (state_d == ST_EXIT && !exit_ack_d) ||
                  state_d == ST_FCLR) && !devch_rsp_i.ack) begin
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

  assign abort_cmpl = cmpl && (cmpl_res == RES_ABORTED);

  // ----------------------------------------------------------------------------------------------
  // Register update
  // ----------------------------------------------------------------------------------------------
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      state_q      <= ST_IDLE;
      cur_mode_q   <= MODE_OFF;
      tgt_q        <= MODE_OFF;
      for_head_q   <= 1'b0;
      deny_exit_q  <= 1'b0;
      abortable_q  <= 1'b0;
      abort_pend_q <= 1'b0;
      abort_exit_q <= 1'b0;
      abort_stg_q  <= ABORT_NONE;
      seq_cancel_q <= 1'b0;
      exit_ack_q   <= 1'b0;
      devch_req_q  <= 1'b0;
      devch_mode_q <= MODE_OFF;
      seq_req_q    <= 1'b0;
      dev_out_q    <= 1'b0;
      clr_pend_q   <= 1'b0;
      clr_fwd_q    <= 1'b0;
    end else begin
      state_q      <= state_d;
      cur_mode_q   <= cur_mode_d;
      tgt_q        <= tgt_d;
      for_head_q   <= for_head_d;
      deny_exit_q  <= deny_exit_d;
      abortable_q  <= abortable_d;
      abort_pend_q <= abort_pend_d;
      abort_exit_q <= abort_exit_d;
      abort_stg_q  <= abort_stg_d;
      seq_cancel_q <= seq_cancel_d;
      exit_ack_q   <= exit_ack_d;
      devch_req_q  <= devch_req_d;
      devch_mode_q <= devch_mode_d;
      seq_req_q    <= seq_req_d;
      dev_out_q    <= dev_out_d;
      clr_pend_q   <= clr_pend_d;
      clr_fwd_q    <= clr_fwd_d;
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
  assign state_o          = state_q;
  assign cur_mode_o       = cur_mode_q;
  assign tgt_o            = tgt_q;
  assign head_done_o      = cmpl && for_head_q;
  assign abort_stg_o      = abort_stg_q;
  assign clr_pend_o       = clr_pend_q;

  always_comb begin : p_res
    res_o.result     = cmpl_res;
    res_o.fault      = fault_enter;
    res_o.clr_denied = clr_denied;
    res_o.mode       = cur_mode_d;
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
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
  // One device exit per ST_EXIT: none in flight once the exit has been answered
  `ARP_ASSERT_EXPR(a_exit_once, !(state_q == ST_EXIT && exit_ack_q && devch_req_q), aon_clk_i,
                   aon_rst_ni)
  // Fault clear: the sequencer gets a clear only with the devices quiesced (no entry owed)
  `ARP_ASSERT_EXPR(a_clr_quiesced, !seq_clr_o || !dev_out_q, aon_clk_i, aon_rst_ni)
  // The clear's device entry runs only in FAULT with the devices exited, towards OFF
  `ARP_ASSERT_EXPR(a_fclr_entry, (state_q != ST_FCLR) || (dev_out_q && fault_lvl), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_fclr_mode, !(devch_req_q && state_q == ST_FCLR) || (devch_mode_q == MODE_OFF),
                   aon_clk_i, aon_rst_ni)
  // Abort: only for an abortable entry that was not denied, or for a cancel the sequencer took;
  // the abort exit never overlaps a sequencer request, and it ends with the domain ON
  `ARP_ASSERT_EXPR(
      a_abort_entry,
      !(state_q == ST_ENTRY && state_d == ST_EXIT) || (abortable_q && !devch_rsp_i.denied),
      aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_abort_no_seq, !(abort_exit_q && (seq_req_q || state_q == ST_SEQ)), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_abort_on, !abort_cmpl || (cur_mode_d == MODE_ON), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_abort_pend, !abort_pend_q || (state_q == ST_ENTRY && abortable_q), aon_clk_i,
                   aon_rst_ni)
  // For the checks of the sequencer's cancel: the sequencer request of an abortable down leg
  // from ON, its acknowledge seen, and a stage the sequencer can take a cancel in
  logic seq_down_leg;
  logic seq_ack_seen;
  logic seq_stage;

  assign seq_down_leg = (state_q == ST_SEQ) && seq_req_q && abortable_q &&
      (cur_mode_q == MODE_ON) && (tgt_q != MODE_ON);
  assign seq_ack_seen = (state_q == ST_SEQ) && seq_req_q && seq_rsp_i.ack;
  assign seq_stage = seq_rsp_i.abort_stage inside {ABORT_CLK_STOP, ABORT_ISO, ABORT_SAVE,
                                                   ABORT_RST};

  // The sequencer's cancel: only with the sequencer request of an abortable down leg from ON;
  // ABORTED from the sequencer only to a cancel, with a sequencer stage
  `ARP_ASSERT_EXPR(a_cancel_down, !seq_cancel_q || seq_down_leg, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(
      a_abort_seq,
      !(seq_ack_seen && seq_rsp_i.result == RES_ABORTED) || (seq_cancel_q && seq_stage), aon_clk_i,
      aon_rst_ni)
  `ARP_ASSERT_EXPR(a_abort_stg, !abort_exit_q || (abort_stg_q != ABORT_NONE), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_req, {devch_req_o, seq_req_o}, aon_clk_i, aon_rst_ni)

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
  `ARP_COVER(c_past_point, seq_ack_seen && seq_cancel_q && seq_rsp_i.result == RES_DONE, aon_clk_i,
             aon_rst_ni)
  `ARP_COVER(c_aborted, abort_cmpl, aon_clk_i, aon_rst_ni)

endmodule
