// A PLL whose lock stays high after its enable falls (specification: PLL manager, OFF_WAIT; PLL
// manager microarchitecture, readings): the enable rises only once the synchronized lock of the
// previous enable has fallen, and a lock still high lock_timeout cycles after the off time
// started fails the attempt as in the lock wait, a retry (the off time again) while retries
// remain, else ERROR. Cases, on a PLL no DVFS domain uses, with a clock of a power domain that
// is ON selecting it:
// - a new setting while LOCKED, the lock stuck: the enable never rises again; ERROR after
//   (1 + retries) lock timeouts (status, event, interrupt); the clock on the reference clock;
// - the lock released, a software enable: locked at the new setting, the clock on the PLL;
// - a disable with the lock stuck, then an enable: the first attempt fails, the lock is released
//   during the retry, which raises the enable and locks (no ERROR);
// - lock timeout 0: OFF_WAIT is held while the lock stays high, then the enable rises once it is
//   released.
// Expected values from the specification and the PLL reference model (status, events).
class arp_test_pll_stuck extends arp_pdt_base;
  localparam int unsigned LT = 200;
  localparam int unsigned MIN_OFF = 6;
  localparam int unsigned RETRIES = 2;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  // The PLL model keeps (or stops keeping) its lock high after the enable falls; the interface
  // flag exempts it from the model-side lock assertion, cleared a few cycles after the release
  task lock_hold(int unsigned p, bit on);
    if (on) begin
      env.pmu_vif.pll_lock_hold[p] = 1'b1;
      env.drv.pll[p].hold_lock     = 1'b1;
    end else begin
      env.drv.pll[p].hold_lock = 1'b0;
      env.wait_cycles(4);
      env.pmu_vif.pll_lock_hold[p] = 1'b0;
    end
  endtask

  // PLL_STATUS state field of PLL p (read from the design)
  task pll_state(int unsigned p, output int unsigned s);
    logic [31:0] v;
    chk.urd(chk.regs.pll_addr(p, arp_pdt_regs::PLL_STATUS), v);
    s = v[2:0];
  endtask

  // Waits up to timeout cycles for the enable of PLL p to reach level lv; returns the cycle
  task wait_en(int unsigned p, logic lv, int unsigned timeout, string what, output longint t);
    int unsigned n;
    n = 0;
    while (env.pmu_vif.pll_en[p] !== lv && n < timeout) begin
      env.wait_cycles(1);
      n++;
    end
    t = chk.t;
    check(env.pmu_vif.pll_en[p] === lv, $sformatf(
          "%s: PLL %0d enable not %0b after %0d cycles", what, p, lv, timeout));
  endtask

  task pdt_body();
    int unsigned        fc     [$];
    int unsigned        c;
    int unsigned        p;
    int unsigned        s;
    int unsigned        n;
    int unsigned        n_en;
    longint             t_fall;
    longint             t_err;
    longint             t_rel;
    longint             t_rise;
    logic        [31:0] v;
    free_clocks(fc);
    p = NUM_PLL - 1;
    c = fc[fc.size()-1];
    for (int k = 0; k < NUM_DVFS; k++) begin
      check(dvfs_pll(k) != p, $sformatf("PLL %0d is used by DVFS domain %0d (test error)", p, k));
    end
    env.wr(REG_ACK_TIMEOUT, 32'd400);
    pll_timing(LT, MIN_OFF, RETRIES, 2);
    clk_set(c, 1 + p, 0);
    req(clk_pd(c), 3);
    settle("clock domain ON");
    env.drv.pll[p].lock_min = 20;
    env.drv.pll[p].lock_max = 40;
    pll_start(p, 8'h31, "start");
    wait_period(c, src_period_ps(1 + p) / 1000.0, 400, "locked");
    chk.check_regs("locked");

    // New setting while LOCKED, the lock stuck high: fallback, enable low, then no enable rise;
    // each attempt fails after the lock timeout, ERROR after 1 + retries of them
    lock_hold(p, 1'b1);
    n_en = env.drv.pll[p].n_enable;
    pll_ctrl(p, 1'b1, 8'h42);
    wait_en(p, 1'b0, 2000, "new setting, lock stuck", t_fall);
    check(env.pmu_vif.pll_lock[p] === 1'b1, "the lock did not stay high (test error)");
    s = 0;
    n = 0;
    while (s != arp_pll_ref::P_ERROR && n < 200) begin
      env.wait_cycles(8);
      pll_state(p, s);
      n++;
    end
    t_err = chk.t;
    check(s == arp_pll_ref::P_ERROR, $sformatf(
          "PLL_STATUS state %0d %0d cycles after the enable fell with the lock stuck, %s",
          s,
          t_err - t_fall,
          "expected ERROR"
          ));
    check(
        t_err - t_fall >= (RETRIES + 1) * LT - 20 &&
              t_err - t_fall <= (RETRIES + 1) * (LT + MIN_OFF + 2) + 60,
        $sformatf(
        "ERROR %0d cycles after the enable fell, expected (1 + %0d retries) x %0d",
        t_err - t_fall,
        RETRIES,
        LT
        ));
    check(env.drv.pll[p].n_enable == n_en, $sformatf(
          "%0d enable rises while the lock was stuck high", env.drv.pll[p].n_enable - n_en));
    wait_pll(p, arp_pll_ref::P_ERROR, 400, "lock stuck, ERROR");
    wait_period(c, REF_PERIOD_PS / 1000.0, 400, "ERROR: reference clock");
    wait_clk_checked(c, REF_PERIOD_PS / 1000.0, 2, 400, "ERROR: reference clock");
    // The PLL interrupt source, before the register check (which clears it)
    env.read(REG_IRQ_RAW, v, 1'b0);
    check(v[6] === 1'b1, "IRQ_RAW PLL bit not set after the lock error");
    chk.check_regs("ERROR with the lock stuck high");

    // The lock released: a software enable locks at its setting
    lock_hold(p, 1'b0);
    pll_evt_clear(32'h00FF_FFFF);
    pll_ctrl(p, 1'b1, 8'h42);
    wait_pll(p, arp_pll_ref::P_LOCKED, 3000, "after the release");
    wait_period(c, src_period_ps(1 + p) / 1000.0, 400, "relocked");
    chk.check_regs("locked after the release");

    // A disable with the lock stuck, then an enable: the first attempt fails at the lock
    // timeout; the lock released during the retry's off time lets the enable rise
    lock_hold(p, 1'b1);
    pll_ctrl(p, 1'b0, 8'h00);
    wait_pll(p, arp_pll_ref::P_OFF, 3000, "disable, lock stuck");
    check(env.pmu_vif.pll_lock[p] === 1'b1, "the lock did not stay high in OFF (test error)");
    pll_evt_clear(32'h00FF_FFFF);
    n_en = env.drv.pll[p].n_enable;
    pll_ctrl(p, 1'b1, 8'h53);
    env.wait_cycles(LT + LT / 2);
    check(env.drv.pll[p].n_enable == n_en && env.pmu_vif.pll_en[p] === 1'b0,
          "the enable rose with the lock stuck high");
    pll_state(p, s);
    check(s == arp_pll_ref::P_OFF_WAIT, $sformatf(
          "PLL_STATUS state %0d during the retry, expected OFF_WAIT", s));
    t_rel = chk.t;
    lock_hold(p, 1'b0);
    wait_en(p, 1'b1, 100, "lock released during the retry", t_rise);
    check(t_rise > t_rel + 2 && t_rise <= t_rel + MIN_OFF + 12, $sformatf(
          "enable rose %0d cycles after the lock was released", t_rise - t_rel));
    wait_pll(p, arp_pll_ref::P_LOCKED, 3000, "locked on the retry");
    check(chk.pll.n_err[p] == 1, "model counts a second lock error (test error)");
    wait_period(c, src_period_ps(1 + p) / 1000.0, 400, "locked on the retry");
    chk.check_regs("locked on the retry");

    // Lock timeout 0: OFF_WAIT is held while the lock stays high
    pll_timing(0, MIN_OFF, RETRIES, 2);
    lock_hold(p, 1'b1);
    n_en = env.drv.pll[p].n_enable;
    pll_ctrl(p, 1'b1, 8'h64);
    wait_en(p, 1'b0, 2000, "lock timeout 0, new setting", t_fall);
    env.wait_cycles(5 * LT);
    pll_state(p, s);
    check(
        s == arp_pll_ref::P_OFF_WAIT && env.pmu_vif.pll_en[p] === 1'b0 &&
              env.drv.pll[p].n_enable == n_en,
        $sformatf(
        "lock timeout 0, lock stuck: PLL_STATUS state %0d, enable %b, %0d rises, %s",
        s,
        env.pmu_vif.pll_en[p],
        env.drv.pll[p].n_enable - n_en,
        "expected OFF_WAIT held"
        ));
    t_rel = chk.t;
    lock_hold(p, 1'b0);
    wait_en(p, 1'b1, 100, "lock timeout 0, lock released", t_rise);
    check(t_rise > t_rel + 2, $sformatf(
          "enable rose %0d cycles after the lock was released", t_rise - t_rel));
    wait_pll(p, arp_pll_ref::P_LOCKED, 3000, "lock timeout 0, locked");
    wait_period(c, src_period_ps(1 + p) / 1000.0, 400, "lock timeout 0, locked");
    pll_evt_clear(32'h00FF_FFFF);
    chk.check_regs("end");
  endtask
endclass
