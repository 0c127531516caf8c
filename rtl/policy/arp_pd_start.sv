// Start rule, dependency outputs and emergency retry of the domain policy unit.
// Function : a transition from the settled mode A to the effective target B starts when the
//            state machine is idle, the sequencer reports no FAULT, A != B, both acknowledges are
//            low, a pair that needs ON has parents_ready_i, a pair leaving ON has
//            children_clear_i and is_on_o low in the previous cycle, no emergency retry waits and
//            the trip has not frozen the domain. need_on_o and is_on_o to the dependency matrix.
//            A deny during an emergency blocks starts for emerg_retry_i cycles after it.
// Latency  : start_o, need_on_o and is_on_o are combinational from registers and inputs; the
//            retry count is loaded in the deny's cycle and counts down every cycle.
// Handshake: none (levels; res_i valid in its cycle).
module arp_pd_start
  import arp_pkg::*;
  import arp_pd_policy_pkg::*;
(
    // Always-on clock and reset
    input  logic                         aon_clk_i,
    input  logic                         aon_rst_ni,
    // Transition state machine: idle, settled mode, target of the transition in progress, and
    // the outcome of its cycle
    input  logic                         idle_i,
    input  arp_mode_e                    cur_mode_i,
    input  arp_mode_e                    tgt_i,
    input  arp_pol_res_t                 res_i,
    // Effective target
    input  arp_mode_e                    eff_tgt_i,
    // Acknowledge levels of the device channel and the sequencer, and the sequencer's FAULT
    input  logic                         devch_ack_i,
    input  logic                         seq_ack_i,
    input  logic                         fault_lvl_i,
    // Dependency matrix
    input  logic                         parents_ready_i,
    input  logic                         children_clear_i,
    output logic                         need_on_o,
    output logic                         is_on_o,
    // Thermal manager: emergency OFF (level), the retry interval after a deny (cycles) and the
    // trip (level)
    input  logic                         emerg_off_i,
    input  logic         [TIMEOUT_W-1:0] emerg_retry_i,
    input  logic                         frozen_i,
    // A transition starts in this cycle
    output logic                         start_o
);

  `include "arp_assert.svh"

  logic                 is_on_q;  // is_on_o of the previous cycle
  logic [TIMEOUT_W-1:0] retry_cnt_q;  // emergency: cycles left before a denied retry
  logic [TIMEOUT_W-1:0] retry_cnt_d;
  logic                 pair_up;  // pending pair needs ON first (parents_ready)
  logic                 pair_down;  // pending pair leaves ON (children_clear)
  logic                 retry_wait;  // emergency: a denied attempt waits for its retry
  logic                 start;

  // Only a DENIED result loads the retry count
  logic                 unused_res;
  assign unused_res = ^{res_i.fault, res_i.clr_denied, res_i.mode};

  // A pair that needs ON on the way (to ON, or through ON) waits for parents_ready_i. A pair
  // that leaves ON waits for children_clear_i and for is_on_o to have been low for a cycle: the
  // dependency matrix publishes is_on_o one cycle late, so a child that saw this domain ON in the
  // previous cycle may start towards ON now; dropping is_on_o first closes that window.
  assign pair_up = (eff_tgt_i == MODE_ON) || arp_pair_via_on(cur_mode_i, eff_tgt_i);
  assign pair_down = (cur_mode_i == MODE_ON) && (eff_tgt_i != MODE_ON);

  assign start = idle_i && !fault_lvl_i && (eff_tgt_i != cur_mode_i) && !devch_ack_i &&
      !seq_ack_i && (!pair_up || parents_ready_i) &&
      (!pair_down || (children_clear_i && !is_on_q)) && !retry_wait && !frozen_i;

  // Emergency retry: a deny while emerg_off_i is high blocks the next start until emerg_retry_i
  // cycles after the completion cycle (the count is loaded with the interval less one, so an
  // interval R lets the retry start in the R-th cycle after the completion; the handshakes'
  // return to zero makes that at least the third).
  assign retry_wait = emerg_off_i && (retry_cnt_q != '0);

  always_comb begin : p_retry
    retry_cnt_d = '0;
    if (emerg_off_i) begin
      if (res_i.result == RES_DENIED) begin
        retry_cnt_d = (emerg_retry_i == '0) ? '0 : emerg_retry_i - TIMEOUT_W'(1);
      end else if (retry_cnt_q != '0) begin
        retry_cnt_d = retry_cnt_q - TIMEOUT_W'(1);
      end
    end
  end

  always_comb begin : p_need_on
    need_on_o = (cur_mode_i == MODE_ON) || (eff_tgt_i == MODE_ON);
    if (idle_i) begin
      if (arp_pair_uses_on(cur_mode_i, eff_tgt_i)) need_on_o = 1'b1;
    end else begin
      if (arp_pair_uses_on(cur_mode_i, tgt_i)) need_on_o = 1'b1;
    end
  end

  // ON, idle, and no transition pending (the effective target is ON as well).
  assign is_on_o = (cur_mode_i == MODE_ON) && idle_i && (eff_tgt_i == MODE_ON) && !fault_lvl_i;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      is_on_q     <= 1'b0;
      retry_cnt_q <= '0;
    end else begin
      is_on_q     <= is_on_o;
      retry_cnt_q <= retry_cnt_d;
    end
  end

  assign start_o = start;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // Dependency rule, as seen by this domain
  `ARP_ASSERT_EXPR(a_up_parents, !(start && pair_up) || parents_ready_i, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_down_children, !(start && pair_down) || children_clear_i, aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_busy_need_on, idle_i || !arp_pair_uses_on(cur_mode_i, tgt_i) || need_on_o,
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_is_on_idle, !is_on_o || idle_i, aon_clk_i, aon_rst_ni)
  // Emergency: no transition starts towards ON, and a denied attempt waits for its retry
  // interval
  `ARP_ASSERT_EXPR(a_emerg_no_up, !(emerg_off_i && start) || (eff_tgt_i == MODE_OFF), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_emerg_retry, !(emerg_off_i && start) || (retry_cnt_q == '0), aon_clk_i,
                   aon_rst_ni)
  // Trip: nothing starts once frozen (the thermal sequencer holds frozen until power-on reset)
  `ARP_ASSERT_EXPR(a_frozen_no_start, !(frozen_i && start), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_dep, {need_on_o, is_on_o, start_o}, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_emerg, {emerg_off_i, frozen_i}, aon_clk_i, aon_rst_ni)

endmodule
