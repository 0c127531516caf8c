// PLL lock loss with fallback, relock and switch back (specification: PLL manager, LOCKED,
// FB_ENTER): a lock-low pulse shorter than the loss filter is no loss; a pulse of the filter
// length is a loss: every clock that selects the PLL moves to the reference clock before the
// enable falls, the PLL restarts with the same setting, relocks, and the clocks return; the
// loss count saturates in status and PLL_CMD clears it. Then a loss where the PLL clock stops
// while the lock is low (the clock controller's forced release). Every clock outside the DVFS
// domains is on the PLL, at ratios 1 to 3, and each is checked for source and frequency after
// each fallback and each switch back.
class arp_test_pll_loss extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  // Ratio of the i-th clock on the PLL: 1 and 3 for the first two, then 1 to 3 in turn
  function int unsigned ratio(int unsigned i);
    if (i < 2) return (i == 0) ? 1 : 3;
    return 1 + i % 3;
  endfunction

  // The first two clocks found at the expected period; then every clock on the PLL checked by the
  // unit checker's clock check at its expected period
  task check_clocks(int unsigned cs[$], int unsigned p, bit on_pll, string what);
    foreach (cs[i]) begin
      realtime e;
      e = (on_pll ? src_period_ps(1 + p) : REF_PERIOD_PS) * ratio(i) / 1000.0;
      if (i < 2) wait_period(cs[i], e, 2000, $sformatf("%s, clock %0d", what, cs[i]));
      wait_clk_checked(cs[i], e, 2, 2000, $sformatf("%s, clock %0d", what, cs[i]));
    end
  endtask

  task pdt_body();
    int unsigned fc     [$];
    int unsigned cs     [$];
    int unsigned p;
    int unsigned filter;
    free_clocks(fc);
    p      = NUM_PLL - 1;
    filter = 5;
    env.wr(REG_ACK_TIMEOUT, 32'd400);
    pll_timing(1024, 4, 2, filter);
    // Every clock outside the DVFS domains on the PLL, ratios 1 and 3 for the first two, then 1 to
    // 3; their power domains ON
    foreach (fc[i]) cs.push_back(fc[i]);
    foreach (cs[i]) begin
      clk_set(cs[i], 1 + p, ratio(i) - 1);
      if (env.model.last_target(clk_pd(cs[i])) != 3) req(clk_pd(cs[i]), 3);
    end
    settle("clock domains ON");
    // A lock time long enough for the clock check to see every clock on the reference clock
    // during each relock's lock wait
    env.drv.pll[p].lock_min = 150;
    env.drv.pll[p].lock_max = 200;
    pll_start(p, 8'h77, "start");
    check_clocks(cs, p, 1'b1, "locked");
    // A pulse one cycle shorter than the filter: no loss
    env.drv.pll[p].lose_lock(filter - 1);
    env.wait_cycles(300);
    check(env.drv.pll[p].n_enable == 1, "a lock pulse shorter than the filter restarted the PLL");
    check(chk.pll.n_loss[p] == 0, "model counted a loss (test error)");
    chk.check_regs("short pulse");
    // Pulses of the filter length: a loss each, relock with the same setting
    for (int i = 0; i < 3; i++) begin
      env.drv.pll[p].lose_lock(filter);
      env.wait_cycles(filter + 10);
      check_clocks(cs, p, 1'b0, $sformatf("loss %0d, fallback", i));
      wait_pll(p, arp_pll_ref::P_LOCKED, 3000, $sformatf("relock %0d", i));
      check_clocks(cs, p, 1'b1, $sformatf("loss %0d, relocked", i));
    end
    check(env.drv.pll[p].n_enable == 4, $sformatf(
          "%0d enables after three losses, expected 4", env.drv.pll[p].n_enable));
    chk.check_regs("three losses");
    pll_cmd_clear_loss(p);
    env.wait_cycles(20);
    chk.check_regs("loss count cleared");
    // The PLL clock stops while the lock is low: forced release onto the reference clock
    env.drv.pll[p].stop_unlocked = 1'b1;
    foreach (cs[i]) stop_win(cs[i], 400, 50);
    start_stop_driver(p);
    env.drv.pll[p].lose_lock(0);
    check_clocks(cs, p, 1'b0, "stopped PLL, fallback");
    wait_pll(p, arp_pll_ref::P_LOCKED, 3000, "relock after a stop");
    check_clocks(cs, p, 1'b1, "stopped PLL, relocked");
    end_stop_driver(p);
    chk.check_regs("after the stopped PLL");
  endtask
endclass
