// PLL lock timeout with retries (specification: PLL manager, LOCKWAIT and ERROR): a PLL whose
// lock never comes is restarted after each lock timeout, after the minimum off time, as many
// times as the retries allow, then enters ERROR (event, status, clocks on the reference clock);
// a software enable starts a new attempt with the retries counted afresh and locks on a retry; a
// lock timeout of zero waits for ever, and a software disable in the lock wait goes to OFF.
class arp_test_pll_timeout extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned fc[$];
    int unsigned c;
    free_clocks(fc);
    c = fc[0];
    pll_timing(300, 6, 3, 2);
    clk_set(c, 1, 0);
    req(clk_pd(c), 3);
    settle("clock domain ON");
    // PLL 0 never locks: four attempts, then ERROR
    env.drv.pll[0].never_lock = 1'b1;
    pll_ctrl(0, 1'b1, 8'h5A);
    wait_pll(0, arp_pll_ref::P_ERROR, 4 * 400 + 500, "never locks");
    check(env.drv.pll[0].n_enable == 4, $sformatf(
          "PLL 0: %0d attempts before ERROR, expected 4 (1 + 3 retries)", env.drv.pll[0].n_enable));
    check_period(c, REF_PERIOD_PS / 1000.0, 3, "PLL 0 in ERROR");
    chk.check_regs("ERROR");
    // A new attempt: the first two attempts fail, the third locks (retries counted afresh)
    env.drv.pll[0].never_lock    = 1'b0;
    env.drv.pll[0].fail_attempts = 2;
    env.drv.pll[0].lock_min      = 30;
    env.drv.pll[0].lock_max      = 90;
    pll_ctrl(0, 1'b1, 8'h3C);
    wait_pll(0, arp_pll_ref::P_LOCKED, 4 * 400 + 500, "locks on the second retry");
    check(env.drv.pll[0].n_enable == 7, $sformatf(
          "PLL 0: %0d attempts in all, expected 7", env.drv.pll[0].n_enable));
    wait_period(c, src_period_ps(1) / 1000.0, 400, "PLL 0 locked after retries");
    chk.check_regs("locked after retries");
    // No lock timeout: the lock wait lasts until software disables the PLL
    pll_timing(0, 6, 3, 2);
    env.drv.pll[1].never_lock = 1'b1;
    pll_ctrl(1, 1'b1, 8'h11);
    env.wait_cycles(3000);
    check(env.pmu_vif.pll_en[1] === 1'b1 && env.drv.pll[1].n_enable == 1,
          "PLL 1 with no lock timeout: enable not held high in the lock wait");
    check(chk.pll.st[1] == arp_pll_ref::P_LOCKWAIT, "PLL 1 model not in the lock wait");
    pll_ctrl(1, 1'b0, 8'h00);
    wait_pll(1, arp_pll_ref::P_OFF, 200, "disable in the lock wait");
    check(env.pmu_vif.pll_en[1] === 1'b0, "PLL 1 enable still high after the disable");
    chk.check_regs("disabled in the lock wait");
  endtask
endclass
