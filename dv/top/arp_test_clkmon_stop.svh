// Clock monitor on a stopped PLL clock (specification: clock frequency monitors, rule 2 and the
// recovery when a stopped clock restarts): PLL NUM_PLL - 1 locked, its monitor with window 256.
// - FB_EN set, up to four clocks on the PLL: the PLL's clock stops with its lock shown, at a
//   random point of a window: a no-edge fault within two windows of the stop (at the first
//   judged window with no edge), taken as a lock loss: the clocks move to the reference clock
//   (the clock controller's forced release), the PLL restarts, its clock runs again at the new
//   enable, it relocks, the clocks return and the monitor judges again with no fault.
// - FB_EN clear, the clocks moved to the reference clock: a stop gives a no-edge fault every
//   window, the PLL stays locked; the clock restarts: after the windows of rule 3 the monitor
//   judges normally with no fault; no wait of the test is unbounded (no hang).
// - The clock stopped at the enable: the first no-edge fault at the decision of window 2.
class arp_test_clkmon_stop extends arp_test_clkmon_base;
  localparam int unsigned W = 256;
  localparam int unsigned NCLK = 4;
  localparam int unsigned ACK_TO = 300;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task cm_body();
    int unsigned fc     [$];
    int unsigned cs     [$];
    int unsigned p;
    int unsigned n0;
    int unsigned f0;
    int unsigned r0;
    longint      t_stop;
    p = NUM_PLL - 1;
    free_clocks(fc);
    foreach (fc[i]) if (cs.size() < NCLK) cs.push_back(fc[i]);
    env.wr(REG_ACK_TIMEOUT, 32'(ACK_TO));
    pll_timing(1024, 4, 2, 2);
    env.drv.pll[p].lock_min       = 60;
    env.drv.pll[p].lock_max       = 100;
    env.drv.pll[p].may_halt       = 1'b1;
    env.drv.pll[p].cure_at_enable = 1'b1;
    foreach (cs[i]) begin
      clk_set(cs[i], 1 + p, 1);
      halt_win(cs[i], W, ACK_TO, 100);
      if (env.model.last_target(clk_pd(cs[i])) != 3) req(clk_pd(cs[i]), 3);
    end
    settle("clock domains ON");
    pll_start(p, 8'h44, "start");
    clocks_at(cs, 2 * nom_ps(p) / 1000.0, "locked");
    // Fallback enabled: a stop is a no-edge fault and a lock loss
    cm_nominal(p, W, 1, 1'b1);
    wait_dec(p, 4, "nominal");
    env.wait_cycles($urandom_range(W - 1, 0));
    env.drv.pll[p].halt();
    t_stop = cm.now;
    wait_fault(p, 1'b1, 3, "stopped clock, fallback enabled");
    check(cm.last_fault_t[p] - t_stop <= 2 * W + 4, $sformatf(
          "no-edge fault %0d cycles after the stop, more than two windows",
          cm.last_fault_t[p] - t_stop
          ));
    check(cm.n_loss[p] == 1, $sformatf("%0d faults taken as a lock loss, expected 1", cm.n_loss[p]
          ));
    clocks_at(cs, 2 * REF_PERIOD_PS / 1000.0, "stopped PLL, fallback", 4 * ACK_TO + 2000);
    wait_pll(p, arp_pll_ref::P_LOCKED, 6000, "relock after the stop");
    clocks_at(cs, 2 * nom_ps(p) / 1000.0, "after the relock");
    n0 = cm.n_noedge[p];
    f0 = cm.n_range[p];
    r0 = cm.n_rule[p][4];
    wait_dec(p, 5, "judging after the relock");
    check(cm.n_noedge[p] == n0 && cm.n_range[p] == f0,
          "a fault after the relock onto a running clock");
    check(cm.n_rule[p][4] > r0, "no window judged after the relock");
    chk.check_regs("after the relock");
    // Fallback disabled, no clock on the PLL: a fault every window, the PLL stays locked
    foreach (cs[i]) clk_set(cs[i], 0, 1);
    env.wait_cycles(200);
    cm_wr(p, arp_cm_model::O_CTRL, cm_ctrl(1'b1, 1'b0, 1));
    wait_dec(p, 2, "fallback disabled");
    r0 = env.drv.pll[p].n_enable;
    env.drv.pll[p].halt();
    wait_fault(p, 1'b1, 3, "stopped clock, fallback disabled");
    n0 = cm.n_noedge[p];
    wait_dec(p, 3, "stopped clock, three more windows");
    check(cm.n_noedge[p] - n0 == 3, $sformatf(
          "%0d no-edge faults in three windows of a stopped clock, expected 3", cm.n_noedge[p] - n0
          ));
    cm_check(p, arp_cm_model::O_STATUS, "stopped clock");
    env.drv.pll[p].resume();
    wait_dec(p, 3, "restarted clock, recovery");
    n0 = cm.n_noedge[p];
    r0 = cm.n_rule[p][4];
    wait_dec(p, 4, "restarted clock");
    check(cm.n_noedge[p] == n0 && cm.n_range[p] == f0, "a fault after the restart");
    check(cm.n_rule[p][4] >= r0 + 3, "fewer than three windows judged after the restart");
    check(env.drv.pll[p].n_enable == 2 && chk.pll.st[p] == arp_pll_ref::P_LOCKED,
          "the PLL restarted with FB_EN clear");
    // Stopped at the enable: the first fault at window 2
    cm_disable(p);
    env.drv.pll[p].halt();
    env.wait_cycles(20);
    cm_wr(p, arp_cm_model::O_CTRL, cm_ctrl(1'b1, 1'b0, 1));
    wait_fault(p, 1'b1, 4, "clock stopped at the enable");
    check(cm.fault_ks[p].size() > 0 && cm.fault_ks[p][0] == 2, $sformatf(
          "clock stopped at the enable: first no-edge fault at window %0d, expected 2",
          cm.last_fault_k[p]
          ));
    env.drv.pll[p].resume();
    wait_dec(p, 5, "restarted after the enable");
    cm_check(p, arp_cm_model::O_EVT, "end");
    check_irq("end");
    cm_disable(p);
    chk.check_regs("end");
  endtask
endclass
