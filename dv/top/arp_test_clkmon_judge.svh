// A PLL that is off or relocking is not judged (specification: clock frequency monitors, rule 1
// and the judged input; PLL manager, states): PLL NUM_PLL - 1's monitor (window 128, RUN 1,
// FB_EN clear) with limits no count meets (1 to 1).
// - The PLL OFF: every decision is rule 1 and no fault, also with its clock stopped.
// - The PLL enabled: judged rises at LOCKED; the first window wholly in LOCKED is not judged, the
//   next is and faults: the first fault is at the window after the first one that starts at or
//   after judged's rise.
// - At the nominal limits, the clock stopping while the lock is low (the PLL model's stop while
//   unlocked): a relock to a new setting and a software disable give no fault; after the relock
//   the monitor judges again.
class arp_test_clkmon_judge extends arp_test_clkmon_base;
  localparam int unsigned W = 128;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task cm_body();
    int unsigned p;
    int unsigned n0;
    int unsigned r0;
    int          k1;
    p = NUM_PLL - 1;
    pll_timing(1024, 4, 2, 2);
    cm_setup(p, W, 1, 1, 1, 1'b0);
    // Off: not judged
    n0 = cm.n_rule[p][1];
    wait_dec(p, 5, "PLL off");
    check(cm.n_range[p] == 0 && cm.n_noedge[p] == 0, "a fault with the PLL off");
    check(cm.n_rule[p][1] - n0 >= 5, "a window judged with the PLL off");
    env.drv.pll[p].halt();
    wait_dec(p, 3, "PLL off, clock stopped");
    check(cm.n_noedge[p] == 0, "a no-edge fault with the PLL off");
    env.drv.pll[p].resume();
    // Three answered windows before the PLL locks, so that rule 3 does not apply after it
    wait_dec(p, 3, "PLL off, clock running again");
    cm_check(p, arp_cm_model::O_STATUS, "PLL off");
    // Enabled: the first fault at the second window wholly in LOCKED
    pll_start(p, 8'h30, "enable");
    wait_fault(p, 1'b0, 4, "limits failing once LOCKED");
    k1 = -1;
    foreach (cm.win_start[p][k]) begin
      if (k1 < 0 && cm.win_start[p][k] >= cm.judged_rise_t[p]) k1 = k;
    end
    check(cm.judged_rise_t[p] >= 0 && k1 >= 0 && cm.fault_ks[p][0] == k1 + 1, $sformatf(
          "first range fault at window %0d, judged rose at cycle %0d: expected window %0d",
          cm.fault_ks[p][0],
          cm.judged_rise_t[p],
          k1 + 1
          ));
    cm_check(p, arp_cm_model::O_STATUS, "PLL locked");
    // Relocking and disabled: not judged, the clock stopped while the lock is low
    cm_nominal(p, W, 1, 1'b0);
    wait_dec(p, 3, "nominal limits");
    env.drv.pll[p].stop_unlocked = 1'b1;
    env.drv.pll[p].lock_min      = 200;
    env.drv.pll[p].lock_max      = 300;
    n0                           = cm.n_noedge[p] + cm.n_range[p];
    r0                           = cm.n_rule[p][1];
    pll_ctrl(p, 1'b1, 8'h31);
    wait_pll(p, arp_pll_ref::P_LOCKED, 6000, "relock to a new setting");
    wait_dec(p, 4, "after the relock");
    check(cm.n_noedge[p] + cm.n_range[p] == n0, "a fault during the relock");
    check(cm.n_rule[p][1] - r0 >= 2, "the windows of the relock judged");
    check(cm.last_rule[p] == 4, "not judged after the relock");
    pll_ctrl(p, 1'b0, 8'h31);
    wait_pll(p, arp_pll_ref::P_OFF, 4000, "disable");
    wait_dec(p, 4, "disabled");
    check(cm.n_noedge[p] + cm.n_range[p] == n0, "a fault with the PLL disabled");
    cm_check(p, arp_cm_model::O_STATUS, "disabled");
    cm_check(p, arp_cm_model::O_EVT, "end");
    check_irq("end");
    cm_disable(p);
    chk.check_regs("end");
  endtask
endclass
