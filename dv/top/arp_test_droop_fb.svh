// Droop during a PLL fallback (specification: droop throttle; PLL manager, LOCKED, FB_ENTER,
// FB_EXIT; clock controller, PLL hooks; clock generator, mux): every DVFS domain on its PLL, a
// table of one voltage code and one PLL setting with ratios 3, 8, 1 and 5; at each of those
// ratios the PLL model drops its lock (filter 3 cycles, the clock running), so the PLL manager
// moves the domain's clocks to the reference clock, relocks and moves them back; a droop pulse:
// - A: rising before the loss, falling once the clocks are back on the PLL;
// - R: rising 0, 3, 7 or 12 aon_clk cycles after the fallback request (the switch to the
//   reference clock in flight);
// - L: rising 10 cycles after the fallback acknowledge (on the reference clock, relocking);
// - X: rising 0, 4 or 9 cycles after the fallback request falls (the switch back in flight);
// - E: rising before the loss, falling 3 cycles after the fallback request (during the switch);
// each plus a random fraction, held (but E) until several periods of T(N) ran on the PLL.
// The stable-source regions are: to a cycle before the fallback request (PLL), from its
// acknowledge to a cycle before the request's fall (reference clock), from the acknowledge's
// fall (PLL). Checks: those of the
// base on every clock of the domain (N1 = N2 = N); DVFS_STATUS THROTTLE high before the fall
// and low after the hold; the fallback completes (PLL locked at its setting, one loss counted,
// the DVFS domain settled at its point); DVFS_DROOP_CNT, DVFS_EVT [2]; every status and event
// against the models. DVFS domain 0 takes every case at every ratio, the other domains one case
// per ratio. Budget: about 300 aon_clk cycles per pulse.
class arp_test_droop_fb extends arp_test_droop_mix;
  // Hook edges of the current fallback (aon_clk edges, ns; -1.0: not yet)
  realtime     t_fr;
  realtime     t_ar;
  realtime     t_ff;
  realtime     t_af;
  bit          hook_on;
  int unsigned n_in_switch;

  function new(arp_env env, string name);
    super.new(env, name);
    hook_on     = 1'b0;
    n_in_switch = 0;
  endfunction

  virtual function int unsigned ratio(int unsigned k, int unsigned i);
    int unsigned r[4];
    r = '{3, 8, 1, 5};
    return (i < 4) ? r[i] : 12;
  endfunction

  // The fallback hook of PLL p at every aon_clk edge while hook_on
  task hook_watch(int unsigned p);
    logic rq;
    logic ak;
    rq = arp_pdt_probe_pkg::fb_req[p];
    ak = arp_pdt_probe_pkg::fb_ack[p];
    while (hook_on) begin
      @(posedge env.pmu_vif.aon_clk);
      if (arp_pdt_probe_pkg::fb_req[p] === 1'b1 && rq !== 1'b1 && t_fr < 0.0) t_fr = $realtime;
      if (arp_pdt_probe_pkg::fb_ack[p] === 1'b1 && ak !== 1'b1 && t_fr >= 0.0) t_ar = $realtime;
      if (arp_pdt_probe_pkg::fb_req[p] !== 1'b1 && rq === 1'b1 && t_ar >= 0.0) t_ff = $realtime;
      if (arp_pdt_probe_pkg::fb_ack[p] !== 1'b1 && ak === 1'b1 && t_ff >= 0.0) t_af = $realtime;
      rq = arp_pdt_probe_pkg::fb_req[p];
      ak = arp_pdt_probe_pkg::fb_ack[p];
    end
  endtask

  task pulse(int unsigned k, int unsigned i, byte kind, int unsigned off);
    realtime     t_up;
    realtime     t_dn;
    int unsigned p;
    int unsigned ps;
    int unsigned n;
    int unsigned l0;
    string       what;
    p    = dvfs_pll(k);
    ps   = src_period_ps(1 + p);
    n    = ratio(k, i);
    what = $sformatf("DVFS %0d ratio %0d, PLL %0d loss, droop %s %0d", k, n, p, {kind}, off);
    l0   = chk.pll.n_loss[p];
    t_fr = -1.0;
    t_ar = -1.0;
    t_ff = -1.0;
    t_af = -1.0;
    t_dn = -1.0;
    rec_start(ps);
    hook_on = 1'b1;
    fork
      hook_watch(p);
    join_none
    env.wait_cycles(4 + (3 * n * ps) / AON_PERIOD_PS);
    if (kind == "A" || kind == "E") begin
      frac();
      droop_up(k, t_up);
      env.wait_cycles(6 + ((8 + 4 * thr(n)) * ps) / AON_PERIOD_PS);
    end
    env.drv.pll[p].lose_lock(Filter + 3);
    `ARP_WAIT_UNTIL(t_fr >= 0.0, 400, {what, ": the fallback request"})
    if (kind == "R") begin
      if (off > 0) env.wait_cycles(off);
      frac();
      droop_up(k, t_up);
    end else if (kind == "E") begin
      env.wait_cycles(off);
      frac();
      droop_dn(k, t_dn);
    end
    `ARP_WAIT_UNTIL(t_ar >= 0.0, 2000, {what, ": the fallback acknowledge"})
    if (kind == "L") begin
      env.wait_cycles(off);
      frac();
      droop_up(k, t_up);
    end
    `ARP_WAIT_UNTIL(t_ff >= 0.0, 4000, {what, ": the fallback request's fall"})
    if (kind == "X") begin
      if (off > 0) env.wait_cycles(off);
      frac();
      droop_up(k, t_up);
    end
    `ARP_WAIT_UNTIL(t_af >= 0.0, 2000, {what, ": the fallback acknowledge's fall"})
    wait_pll(p, arp_pll_ref::P_LOCKED, 4000, what);
    if (kind != "E") begin
      env.wait_cycles(6 + ((8 + 4 * thr(n)) * ps) / AON_PERIOD_PS);
      check_thr_status(k, 1'b1, {what, ", the input high"});
      frac();
      droop_dn(k, t_dn);
    end
    env.wait_cycles(HoldCycles + 10 + ((8 + 4 * thr(n)) * ps) / AON_PERIOD_PS);
    rec_on    = 1'b0;
    hook_on   = 1'b0;
    // Stable-source regions: the PLL, the reference clock, the PLL
    reg_t1[0] = t_fr - aon_ns;
    reg_t0.push_back(t_ar);
    reg_t1.push_back(t_ff - aon_ns);
    reg_ps.push_back(REF_PERIOD_PS);
    reg_t0.push_back(t_af);
    reg_t1.push_back(1.0e12);
    reg_ps.push_back(ps);
    if ((t_up >= t_fr && t_up <= t_ar) || (t_up >= t_ff && t_up <= t_af)) n_in_switch++;
    analyse_all(k, t_up, t_dn, n, n, kind != "E", what);
    check(chk.pll.n_loss[p] - l0 == 1, $sformatf(
          "%s: the model counts %0d losses (test error)", what, chk.pll.n_loss[p] - l0));
    check(env.pmu_vif.pll_cfg[p] == PCFG, $sformatf(
          "%s: PLL setting 0x%02h on the pins", what, env.pmu_vif.pll_cfg[p]));
    wait_dvfs(k, 400, what);
    check(chk.dvfs.at_target(k) && chk.dvfs.freq[k] == int'(i), $sformatf(
          "%s: DVFS domain not at point %0d (model)", what, i));
    check_thr_status(k, 1'b0, {what, ", after the hold"});
    check_cnt(k, what);
    chk.check_regs(what);
  endtask

  task pdt_body();
    byte         kinds[10];
    int unsigned offs [10];
    int unsigned n;
    kinds               = '{"A", "R", "R", "R", "R", "L", "X", "X", "X", "E"};
    offs                = '{0, 0, 3, 7, 12, 10, 0, 4, 9, 3};
    n                   = 0;
    env.watchdog_cycles = 2000000;
    mix_setup(2, 2, 6);
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      for (int unsigned i = 0; i < 4; i++) begin
        if (i > 0) dvfs_go(k, i, $sformatf("DVFS %0d to point %0d", k, i));
        if (k == 0) begin
          // Every case, spread over the ratios (each ratio two or three of them)
          for (int j = int'(i); j < 10; j += 4) pulse(k, i, kinds[j], offs[j]);
        end else begin
          pulse(k, i, kinds[n%10], offs[n%10]);
          n += 3;
        end
      end
      dvfs_go(k, 0, $sformatf("DVFS %0d back to point 0", k));
    end
    $display("DROOP FB %s: %0d rises while a fallback switch was in flight", name, n_in_switch);
    report();
  endtask
endclass
