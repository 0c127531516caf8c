// Results, events and status of the domain policy unit.
// Function : the last result (a completion's result, DENIED for a refused fault clear, DONE for
//            a request equal to the settled mode), the stage of the last ABORTED result, the
//            event pulses (done, denied, fault, wake edge, fault clear done or abandoned,
//            aborted) and the status fields to the register block. Busy is also high while a
//            fault clear is in progress: kept during the device exit, at the device entry, and
//            at the sequencer from its own cycle until FAULT is left at OFF or the clear is
//            abandoned (an acknowledge timeout of the clear, FAULT kept).
// Latency  : events and the last result follow their cause by one cycle (registers); the status
//            fields are combinational from registers and inputs.
// Handshake: evt_o fields are one-cycle pulses.
module arp_pd_sts
  import arp_pkg::*;
  import arp_pd_policy_pkg::*;
(
    // Always-on clock and reset
    input  logic                            aon_clk_i,
    input  logic                            aon_rst_ni,
    // Transition state machine: state, settled mode, outcome of the cycle, stage of the
    // transition in EXIT when cancelled
    input  arp_pol_st_e                     state_i,
    input  arp_mode_e                       cur_mode_i,
    input  arp_pol_res_t                    res_i,
    input  arp_abort_stage_e                abort_stg_i,
    // Effective target
    input  arp_mode_e                       eff_tgt_i,
    // Request queue: a request equal to the settled mode popped (pulse), and the fill level
    input  logic                            pop_now_i,
    input  logic             [QLEVEL_W-1:0] q_level_i,
    // Masked wake level
    input  logic                            wake_i,
    // Switch sequencer response (FAULT level, fault step and code, abandoned clear)
    input  arp_seq_rsp_t                    seq_rsp_i,
    // Fault clear sent to the sequencer in this cycle (pulse), and a fault clear kept during the
    // device exit, to be served when it is answered (level)
    input  logic                            seq_clr_i,
    input  logic                            clr_pend_i,
    // Dependency matrix levels shown in the status
    input  logic                            raise_i,
    input  logic                            parents_ready_i,
    // Clock controller: every clock of the domain idle-gated
    input  logic                            clk_idle_i,
    // A transition starts in this cycle, and the source of its effective target
    input  logic                            start_i,
    input  arp_pd_cause_e                   cause_i,
    // Status and event pulses to the register block
    output arp_pd_sts_t                     sts_o,
    output arp_pd_evt_t                     evt_o
);

  `include "arp_assert.svh"

  arp_result_e      last_result_q;
  arp_result_e      last_result_d;
  arp_abort_stage_e last_abort_q;  // stage of the last ABORTED result (status)
  arp_abort_stage_e last_abort_d;
  arp_pd_cause_e    cause_q;  // source of the effective target at the last start (status)
  arp_pd_evt_t      evt_q;
  arp_pd_evt_t      evt_d;
  logic             wake_q;  // wake level of the previous cycle
  logic             cmpl;  // a transition completes this cycle
  logic             fault_lvl;  // sequencer reports the domain in FAULT
  logic             clr_act_q;  // a fault clear sent to the sequencer is in progress
  logic             clr_act_d;

  // Fields used by the state machine, not by the status and events
  logic             unused_in;
  assign unused_in = ^{res_i.mode, seq_rsp_i.result, seq_rsp_i.mode, seq_rsp_i.abort_stage};

  assign cmpl      = (res_i.result != RES_NONE);
  assign fault_lvl = seq_rsp_i.fault;

  // Fault clear in progress: from the cycle after the clear reaches the sequencer while it
  // reports FAULT (taken in its FAULT stage; during a running clear it merges into that clear)
  // until the FAULT level falls (left at OFF) or the clear is abandoned (clr_fail pulse, in the
  // first cycle of FAULT again: a clear sent in that cycle is taken and starts anew). A clear
  // the sequencer ignores (no FAULT) sets nothing.
  always_comb begin : p_clr_act
    clr_act_d = fault_lvl && (seq_clr_i || (clr_act_q && !seq_rsp_i.clr_fail));
  end

  always_comb begin : p_result
    last_result_d = last_result_q;
    if (cmpl) last_result_d = res_i.result;
    else if (res_i.clr_denied) last_result_d = RES_DENIED;
    else if (pop_now_i) last_result_d = RES_DONE;
  end

  // Abort stage of the status: set by an ABORTED result, kept until the next one
  always_comb begin : p_last_abort
    last_abort_d = last_abort_q;
    if (res_i.result == RES_ABORTED) last_abort_d = abort_stg_i;
  end

  always_comb begin : p_evt
    evt_d.done    = (res_i.result == RES_DONE) || pop_now_i;
    evt_d.denied  = (res_i.result == RES_DENIED) || res_i.clr_denied;
    evt_d.fault   = res_i.fault;
    evt_d.wake    = wake_i && !wake_q;
    evt_d.aborted = (res_i.result == RES_ABORTED);
  end

  // The fault level falls only through a clear, which leaves FAULT at OFF in that cycle
  always_comb begin : p_evt_fclr
    evt_d.fclr_done = (state_i == ST_FAULT) && !fault_lvl && !seq_rsp_i.ack;
    evt_d.fclr_fail = seq_rsp_i.clr_fail;
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      last_result_q <= RES_NONE;
      last_abort_q  <= ABORT_NONE;
      cause_q       <= CAUSE_SW;
      evt_q         <= '0;
      wake_q        <= 1'b0;
      clr_act_q     <= 1'b0;
    end else begin
      clr_act_q     <= clr_act_d;
      last_result_q <= last_result_d;
      last_abort_q  <= last_abort_d;
      if (start_i) cause_q <= cause_i;
      evt_q  <= evt_d;
      wake_q <= wake_i;
    end
  end

  assign evt_o = evt_q;

  always_comb begin : p_sts
    sts_o.cur_mode = cur_mode_i;
    sts_o.tgt_mode = eff_tgt_i;
    // ST_FCLR counts; so do a clear kept during the exit (also in the one FAULT cycle before its
    // ST_FCLR), a clear at the sequencer from the cycle it is sent until its end (abandoned:
    // low from the clr_fail cycle), and FAULT left at the sequencer before the state follows
    sts_o.busy = ((state_i != ST_IDLE) && (state_i != ST_FAULT)) || clr_pend_i ||
        (seq_clr_i && fault_lvl) || (clr_act_q && !seq_rsp_i.clr_fail) ||
        ((state_i == ST_FAULT) && !fault_lvl);
    sts_o.fault = (state_i == ST_FAULT) || fault_lvl;
    sts_o.last_result = last_result_q;
    sts_o.q_level = q_level_i;
    sts_o.clk_idle = clk_idle_i && (cur_mode_i == MODE_ON);
    sts_o.fault_step = seq_rsp_i.fault_step;
    sts_o.fault_code = seq_rsp_i.fault_code;
    sts_o.raise = raise_i;
    sts_o.parents_ready = parents_ready_i;
    sts_o.abort_stage = last_abort_q;
    sts_o.cause = cause_q;
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // DONE, DENIED and ABORTED never together; a refused clear is not a completion
  `ARP_ASSERT_EXPR(a_evt_excl, !(evt_q.done && evt_q.denied), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_evt_abort_excl, !(evt_q.aborted && (evt_q.done || evt_q.denied)), aon_clk_i,
                   aon_rst_ni)
  // A fault clear is in progress at the sequencer only while the domain waits in FAULT; one kept
  // during the exit only in EXIT or the FAULT cycle that follows it
  `ARP_ASSERT_EXPR(a_clr_act_fault, !clr_act_q || (state_i == ST_FAULT), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_clr_pend_st, !clr_pend_i || (state_i inside {ST_EXIT, ST_FAULT}), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_clr_denied_alone, !(res_i.clr_denied && cmpl), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_sts, {sts_o, evt_o}, aon_clk_i, aon_rst_ni)
  // The cause is taken in a start's cycle and held until the next start
  `ARP_ASSERT(a_cause_start, start_i |=> (cause_q == $past(cause_i)), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_cause_held, !start_i |=> $stable(cause_q), aon_clk_i, aon_rst_ni)
  // A start is taken only when no transition is in progress
  `ARP_ASSERT_EXPR(a_cause_idle, !start_i || (state_i == ST_IDLE), aon_clk_i, aon_rst_ni)

endmodule
