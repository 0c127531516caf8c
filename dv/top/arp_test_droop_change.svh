// Droop throttle with a divider change in flight (specification: droop throttle, divider under the
// throttle: a ratio sent while throttled is applied at the next boundary in its throttled form
// T(N), its completion reported as for any ratio; no runt pulse, no glitch): every clock of DVFS
// domain K on the reference clock at ratio N1, the input raised at a random phase; once the
// clocks run at T(N1) the clock controller is sent ratio N2 (CLK_CFG of each clock); the input
// falls once they run at T(N2). Pairs (N1, N2): (3, 6), (6, 3), (1, 4), (8, 2), (16, 5), (2, 1),
// (5, 16). Checks: every high and low phase a whole phase of N1, T(N1), N2 or T(N2); the last
// periods with the input high at T(N2), the last ones after the hold at N2; CLK_STATUS of each
// clock shows ratio N2 with BUSY low after the hold. Cycle budget: about 150 aon_clk cycles per
// pair.
class arp_test_droop_change extends arp_test_droop_ratio;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  function bit last_periods(int unsigned c, realtime t_end, int unsigned r, string when);
    int z;
    z = 0;
    while (z < rises[c].size() && rises[c][z] <= t_end) z++;
    if (z < 3 || !near(
            rises[c][z-1] - rises[c][z-2], r
        ) || !near(
            rises[c][z-2] - rises[c][z-3], r
        )) begin
      check(1'b0, $sformatf("clock %0d: %s, the last periods are not of ratio %0d", c, when, r));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task change(int unsigned n1, int unsigned n2);
    realtime            t_dn;
    logic        [31:0] v;
    int unsigned        t1;
    int unsigned        t2;
    t1 = thr(n1);
    t2 = thr(n2);
    set_ratio(n1);
    foreach (clks[i]) begin
      rises[clks[i]].delete();
      falls[clks[i]].delete();
    end
    rec_on = 1'b1;
    env.wait_cycles(2 + (2 * n1 * REF_PERIOD_PS) / AON_PERIOD_PS);
    #($urandom_range(AON_PERIOD_PS - 1, 1) * 1ps);
    env.pmu_vif.droop[K] = 1'b1;
    env.wait_cycles(4 + ((8 + n1 + 3 * t1) * REF_PERIOD_PS) / AON_PERIOD_PS);
    foreach (clks[i]) begin
      env.wr(env.regs.clk_addr(clks[i], CLK_CFG), 32'(n2 - 1) << CLK_CFG_DIV_LSB);
      env.mon.set_clk_period(clks[i], 16 * REF_PERIOD_PS);
    end
    env.wait_cycles(20 + ((8 + 2 * t1 + 4 * t2) * REF_PERIOD_PS) / AON_PERIOD_PS);
    #($urandom_range(AON_PERIOD_PS - 1, 1) * 1ps);
    env.pmu_vif.droop[K] = 1'b0;
    t_dn                 = $realtime;
    env.wait_cycles(HoldCycles + 10 + ((8 + 4 * t2) * REF_PERIOD_PS) / AON_PERIOD_PS);
    rec_on = 1'b0;
    foreach (clks[i]) begin
      automatic int unsigned c = clks[i];
      if (!phases_ok(c, n1, n2)) continue;
      if (!last_periods(c, t_dn, t2, $sformatf("ratio %0d sent under the throttle", n2))) continue;
      void'(last_periods(c, $realtime, n2, $sformatf("ratio %0d after the hold", n2)));
      env.read(env.regs.clk_addr(c, CLK_STATUS), v, 1'b0);
      check(v[CLK_ST_DIV_LSB+:4] == 4'(n2 - 1) && !v[CLK_ST_BUSY], $sformatf(
            "clock %0d: CLK_STATUS 0x%08h after ratio %0d was sent under the throttle", c, v, n2));
    end
  endtask

  task body();
    int unsigned p[7][2];
    p    = '{'{3, 6}, '{6, 3}, '{1, 4}, '{8, 2}, '{16, 5}, '{2, 1}, '{5, 16}};
    tsrc = REF_PERIOD_PS * 1ps;
    taon = AON_PERIOD_PS * 1ps;
    tol  = 1ps;
    setup_default();
    start_domain();
    foreach (p[x]) change(p[x][0], p[x][1]);
    env.check_status();
  endtask
endclass
