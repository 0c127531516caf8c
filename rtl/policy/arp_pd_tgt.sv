// Effective target of the domain policy unit and its external holds.
// Function : own base target = dynamic or software target. Own target = the system target while
//            it is valid and not dropped, else the lower of the own base target and the
//            cluster's idle mode while the cluster hold is applied, else the own base target.
//            Effective target = OFF in an emergency, else ON under the debug hold or the
//            dependency raise, else the own target. Two drops: a deny, abort or FAULT while the
//            system target is valid drops it until valid falls or the next load; a deny under
//            the cluster hold leaves the hold unapplied until it falls.
// Latency  : combinational from registers and inputs to eff_tgt_o; each drop is a flop set by
//            the completion's cycle and applied from the next cycle.
// Handshake: none (levels; sys_tgt_i.load and res_i valid in their cycle).
module arp_pd_tgt
  import arp_pkg::*;
  import arp_pd_policy_pkg::*;
(
    // Always-on clock and reset
    input  logic          aon_clk_i,
    input  logic          aon_rst_ni,
    // Own targets: software (request queue), dynamic, and which applies
    input  arp_mode_e     own_sw_i,
    input  arp_mode_e     own_dyn_i,
    input  logic          dyn_en_i,
    // Emergency OFF, debug hold and dependency raise (levels)
    input  logic          emerg_off_i,
    input  logic          dbg_hold_i,
    input  logic          raise_i,
    // System power-state controller: the system target and its drop (level, until valid falls)
    input  arp_sys_tgt_t  sys_tgt_i,
    output logic          sys_drop_o,
    // Cluster unit: the own target is held at most at the cluster's idle mode (level)
    input  logic          clu_hold_i,
    input  arp_mode_e     clu_mode_i,
    // Outcome of the state machine's cycle
    input  arp_pol_res_t  res_i,
    // Targets, and the holds as applied
    output arp_mode_e     own_base_o,
    output arp_mode_e     eff_tgt_o,
    output logic          sys_use_o,
    output logic          clu_hold_o,
    output logic          clu_deny_o,
    // Source of the effective target in this cycle (the cause of a transition starting now)
    output arp_pd_cause_e cause_o
);

  `include "arp_assert.svh"

  arp_mode_e own_base;  // software or dynamic own target
  arp_mode_e own_tgt;
  logic      sys_use;  // the system target sets the own target
  logic      sys_drop_q;  // system target dropped until its valid falls
  logic      sys_drop_d;
  logic      clu_hold;  // the cluster hold as applied to the own target
  logic      clu_deny_q;  // a deny under the hold: not applied until it falls
  logic      clu_deny_d;
  logic      deny;  // a DENIED completion
  logic      cancel;  // a DENIED or ABORTED completion

  assign deny   = (res_i.result == RES_DENIED);
  assign cancel = deny || (res_i.result == RES_ABORTED);

  // Fields of the outcome that the holds do not use
  logic unused_res;
  assign unused_res = ^{res_i.clr_denied, res_i.mode};

  assign own_base = dyn_en_i ? own_dyn_i : own_sw_i;
  // System target while valid (and not dropped), above the cluster hold: the lower of the own
  // target and the cluster's idle mode
  assign own_tgt = sys_use ? sys_tgt_i.mode :
      ((clu_hold && (clu_mode_i < own_base)) ? clu_mode_i : own_base);
  // The emergency OFF is above everything: debug hold, queue, dynamic target, wake and raise.
  assign eff_tgt_o = emerg_off_i ? MODE_OFF : ((dbg_hold_i || raise_i) ? MODE_ON : own_tgt);

  // System target. While valid the queue is held empty and both own targets follow the settled
  // mode, so when valid falls a software-mode domain keeps the mode reached and a dynamic-mode
  // domain starts its hysteresis from it. A deny, abort or FAULT while valid drops the system
  // target until valid falls or the next load, so that a refused move is not retried by itself
  // (the deny or abort has set the own target to the settled mode); the controller sees the
  // drop. The load is the later decision: it clears a drop standing or rising in its cycle and
  // the target is followed from the load's cycle on; a completion in the load's cycle (its event
  // one cycle later, after the load) raises the drop again.
  assign sys_use = sys_tgt_i.valid && (sys_tgt_i.load || !sys_drop_q);
  assign sys_drop_d = sys_tgt_i.valid && ((sys_drop_q && !sys_tgt_i.load) || cancel || res_i.fault);

  // Cluster hold as applied. A deny completed under the hold sets the own target to the settled
  // mode (ON), but the cluster unit sees the deny only through its pipeline and drops the hold
  // three cycles after the completion; the handshakes are back at zero before that, so the
  // lowered target would start the entry again at once. From the completion until the hold
  // falls the hold is therefore not applied: no attempt starts until the cluster unit has run
  // its residency count again and raised a new hold.
  assign clu_hold = clu_hold_i && !clu_deny_q;
  assign clu_deny_d = clu_hold_i && (clu_deny_q || deny);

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

  // Source of the effective target, in the precedence of its selection above: emergency, debug
  // hold, dependency raise, system target, cluster hold (only when it lowers the own target),
  // dynamic mode, software
  always_comb begin : p_cause
    if (emerg_off_i) cause_o = CAUSE_EMERG;
    else if (dbg_hold_i) cause_o = CAUSE_DBG;
    else if (raise_i) cause_o = CAUSE_DEP;
    else if (sys_use) cause_o = CAUSE_SYS;
    else if (clu_hold && (clu_mode_i < own_base)) cause_o = CAUSE_CLUSTER;
    else if (dyn_en_i) cause_o = CAUSE_DYN;
    else cause_o = CAUSE_SW;
  end

  assign own_base_o = own_base;
  assign sys_use_o  = sys_use;
  assign sys_drop_o = sys_drop_q;
  assign clu_hold_o = clu_hold;
  assign clu_deny_o = clu_deny_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // The cluster hold never asks for ON
  `ARP_ASSERT_EXPR(a_clu_mode, !clu_hold_i || (clu_mode_i != MODE_ON), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_clu, {clu_hold_i, clu_mode_i}, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_sys, {sys_tgt_i, sys_drop_o, dbg_hold_i}, aon_clk_i, aon_rst_ni)
  // A drop lasts only while valid
  `ARP_ASSERT(a_sys_drop, sys_drop_q |-> $past(sys_tgt_i.valid), aon_clk_i, aon_rst_ni)
  // A load clears the drop: it is high after a load only from a completion in the load's cycle
  `ARP_ASSERT(a_sys_drop_load, sys_tgt_i.load && !cancel && !res_i.fault |=> !sys_drop_q,
              aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_sys_load_drop_rise, sys_tgt_i.load && sys_drop_q && !$past(sys_drop_q), aon_clk_i,
             aon_rst_ni)
  // A deny under the cluster hold, and the hold falling after such a deny
  `ARP_COVER(c_clu_deny, deny && clu_hold_i, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_clu_deny_end, clu_deny_q && !clu_hold_i, aon_clk_i, aon_rst_ni)
  // The cause names a source whose target is the effective target
  `ARP_ASSERT_EXPR(a_cause_emerg, (cause_o != CAUSE_EMERG) || (eff_tgt_o == MODE_OFF), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cause_on, !(cause_o inside {CAUSE_DBG, CAUSE_DEP}) || (eff_tgt_o == MODE_ON),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cause_sys, (cause_o != CAUSE_SYS) || (eff_tgt_o == sys_tgt_i.mode), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cause_clu, (cause_o != CAUSE_CLUSTER) || (eff_tgt_o == clu_mode_i), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cause_own, !(cause_o inside {CAUSE_DYN, CAUSE_SW}) || (eff_tgt_o == own_base),
                   aon_clk_i, aon_rst_ni)

endmodule
