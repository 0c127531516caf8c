// Dynamic-mode target of the domain policy unit: activity, hysteresis and floor.
// Function : the activity level is the highest of the software floor, the device activity and
//            ON while the wake level is high. The dynamic target is the higher of the activity
//            level and a held target: the held target rises with the activity at once and
//            falls to it at the end of the idle_hyst-th consecutive cycle of lower activity
//            (idle_hyst 0 acts as 1). While dynamic mode is off, during an emergency or a system
//            target, and at a deny or abort, the held target is the settled mode of the next
//            cycle with the count at zero, so the hysteresis starts again from there.
// Latency  : a rise reaches own_dyn_o in the cycle of the activity (no register stage); a fall
//            in the cycle after the hysteresis expired.
// Handshake: none (levels; res_i valid in its cycle).
module arp_pd_dyn
  import arp_pkg::*;
  import arp_pd_policy_pkg::*;
(
    // Always-on clock and reset
    input  logic                      aon_clk_i,
    input  logic                      aon_rst_ni,
    // Domain configuration: dynamic mode enable, software floor, idle hysteresis (cycles)
    input  logic                      dyn_en_i,
    input  arp_mode_e                 floor_mode_i,
    input  logic         [HYST_W-1:0] idle_hyst_i,
    // Device activity and the masked wake level
    input  arp_mode_e                 dev_act_i,
    input  logic                      wake_i,
    // Emergency OFF and the system target's valid (levels): the held target follows the
    // settled mode meanwhile
    input  logic                      emerg_off_i,
    input  logic                      sys_valid_i,
    // Outcome of the state machine's cycle
    input  arp_pol_res_t              res_i,
    // Dynamic own target
    output arp_mode_e                 own_dyn_o
);

  `include "arp_assert.svh"

  arp_mode_e              dyn_hold_q;  // dynamic target held through the hysteresis
  arp_mode_e              dyn_hold_d;
  logic      [HYST_W-1:0] hyst_cnt_q;  // consecutive cycles of lower activity
  logic      [HYST_W-1:0] hyst_cnt_d;
  arp_mode_e              act_lvl;  // highest mode asked by floor, devices and wake
  logic                   hyst_expired;
  logic                   cancel;  // a DENIED or ABORTED completion: the hysteresis restarts

  // Fields of the outcome that the dynamic target does not use
  logic                   unused_res;
  assign unused_res = ^{res_i.fault, res_i.clr_denied};

  assign act_lvl = arp_mode_max(arp_mode_max(floor_mode_i, dev_act_i), wake_i ? MODE_ON : MODE_OFF);
  // One 17-bit add and compare
  assign hyst_expired = ({1'b0, hyst_cnt_q} + (HYST_W + 1)'(1)) >= {1'b0, idle_hyst_i};

  assign cancel = (res_i.result == RES_DENIED) || (res_i.result == RES_ABORTED);

  always_comb begin : p_dyn_target
    dyn_hold_d = dyn_hold_q;
    hyst_cnt_d = hyst_cnt_q;
    if (!dyn_en_i || cancel || emerg_off_i || sys_valid_i) begin
      dyn_hold_d = res_i.mode;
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

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      dyn_hold_q <= MODE_OFF;
      hyst_cnt_q <= '0;
    end else begin
      dyn_hold_q <= dyn_hold_d;
      hyst_cnt_q <= hyst_cnt_d;
    end
  end

  assign own_dyn_o = arp_mode_max(act_lvl, dyn_hold_q);

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // The count stops at the hysteresis (at most 2^16 - 2 after an increment): it never wraps
  `ARP_ASSERT_EXPR(a_hyst_no_wrap, hyst_cnt_q != '1, aon_clk_i, aon_rst_ni)
  // Dynamic mode off: no count
  `ARP_ASSERT(a_hyst_off, !dyn_en_i |=> hyst_cnt_q == '0, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_dyn, own_dyn_o, aon_clk_i, aon_rst_ni)

endmodule
