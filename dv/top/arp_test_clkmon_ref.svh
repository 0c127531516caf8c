// The reference clock's monitor (specification: clock frequency monitors, interaction with the
// PLL manager: the reference clock's fault is reported only): PLL NUM_PLL - 1 locked with its own
// monitor enabled at the nominal limits with FB_EN set; the reference clock's monitor (window
// 256, RUN 2) at the nominal limits, its CM_CTRL written with FB_EN set (the bit reads 0). The
// reference clock 10 % slow: a range fault every second window, CM_EVT of the reference block,
// the secure pending bit of source 24; no PLL loses its lock or restarts. Then the reference
// clock stopped for three windows with every power domain OFF: a no-edge fault every window,
// again no PLL event; after the restart the monitor judges normally with no fault.
class arp_test_clkmon_ref extends arp_test_clkmon_base;
  localparam int unsigned W = 256;
  localparam int unsigned R = NUM_PLL;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task cm_body();
    int unsigned p;
    int unsigned f0;
    int unsigned n0;
    int unsigned r0;
    real         x;
    p = NUM_PLL - 1;
    pll_timing(1024, 4, 2, 2);
    pll_start(p, 8'h66, "start");
    cm_nominal(p, W, 1, 1'b1);
    x = x_of(W, nom_ps(R));
    cm_wr(R, arp_cm_model::O_WIN, 32'(W));
    cm_wr(R, arp_cm_model::O_LOW, 32'(int'($floor(x)) - 4));
    cm_wr(R, arp_cm_model::O_HIGH, 32'(int'($ceil(x)) + 4));
    cm_wr(R, arp_cm_model::O_CTRL, cm_ctrl(1'b1, 1'b1, 2));
    cm_check(R, arp_cm_model::O_CTRL, "FB_EN of the reference block");
    wait_dec(R, 5, "nominal");
    check(cm.n_range[R] == 0 && cm.n_noedge[R] == 0, "a fault at the nominal frequency");
    // 10 % slow
    ref_period(err_period(R, 1.10));
    wait_fault(R, 1'b0, 6, "reference clock 10 % slow");
    f0 = cm.n_range[R];
    wait_dec(R, 4, "reference clock slow, four more windows");
    check(cm.n_range[R] - f0 == 2, $sformatf(
          "RUN 2: %0d range faults in four windows out of range, expected 2", cm.n_range[R] - f0));
    cm_check(R, arp_cm_model::O_EVT, "reference clock slow");
    cm_check(R, arp_cm_model::O_STATUS, "reference clock slow");
    check_irq("reference clock slow");
    ref_period(0);
    wait_dec(R, 3, "reference clock back");
    // Stopped for three windows
    f0                   = cm.n_range[R];
    env.pmu_vif.ref_stop = 1'b1;
    wait_fault(R, 1'b1, 3, "reference clock stopped");
    n0 = cm.n_noedge[R];
    wait_dec(R, 2, "reference clock stopped, two more windows");
    check(cm.n_noedge[R] - n0 == 2, $sformatf(
          "%0d no-edge faults in two windows of a stopped reference clock, expected 2",
          cm.n_noedge[R] - n0
          ));
    env.pmu_vif.ref_stop = 1'b0;
    wait_dec(R, 3, "reference clock restarted, recovery");
    n0 = cm.n_noedge[R];
    r0 = cm.n_rule[R][4];
    wait_dec(R, 4, "reference clock restarted");
    check(cm.n_noedge[R] == n0 && cm.n_range[R] == f0, "a fault after the restart");
    check(cm.n_rule[R][4] >= r0 + 3, "fewer than three windows judged after the restart");
    // No PLL event from the reference clock's faults
    check(
        env.drv.pll[p].n_enable == 1 && chk.pll.n_loss[p] == 0 && cm.n_loss[p] == 0 &&
              cm.n_range[p] == 0 && cm.n_noedge[p] == 0,
        "a PLL event or a PLL monitor fault from the reference clock's faults");
    check(chk.pll.st[p] == arp_pll_ref::P_LOCKED, "PLL left LOCKED");
    cm_check(R, arp_cm_model::O_EVT, "end");
    check_irq("end");
    chk.check_regs("end");
    cm_disable(R);
    cm_disable(p);
  endtask
endclass
