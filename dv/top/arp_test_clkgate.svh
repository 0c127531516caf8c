// Clock-gate latency test: from the last QACCEPTn falling at the pin to the gate closing, at most
// four aon_clk cycles (the specification's target, met on sources of 200 MHz and faster at any
// ratio; these settings are ratio 1 on such sources, clkgate_lat covers the divided ones and a
// slower source). Observed at gclk_o: the gate enable falls after the last rising edge that passes
// and before the first one that is suppressed, so the check is on the last passing edge (a gate
// closing later than the target always shows a passing edge later than four cycles); the first
// suppressed edge (last passing edge plus one period) is reported as the upper bound. Measured with
// idle auto-gating on and off, and for the domain's own stop, on the reference clock (250 MHz) and
// PLL 0 and 1 (625, 500 MHz).
class arp_test_clkgate extends arp_test_base;
  real worst_lo;
  real worst_hi;

  function new(arp_env env);
    super.new(env, "clkgate");
    worst_lo = 0.0;
    worst_hi = 0.0;
  endfunction

  task set_src(int unsigned c, int unsigned src, bit autogate);
    logic        [31:0] v;
    int unsigned        n;
    env.wr(env.regs.clk_addr(c, CLK_CFG), 32'(src | (autogate << 8) | (2 << 16)));
    n = 0;
    do begin
      env.read(env.regs.clk_addr(c, CLK_STATUS), v, 1'b0);
      n++;
    end while (v[7:4] != src[3:0] && n < 200);
    check(v[7:4] == src[3:0], $sformatf(
          "clock %0d: source %0d not in use (CLK_STATUS 0x%08h)", c, src, v));
  endtask

  // Gate latency of clock c after its QACCEPTn fell at t0 (ns): lower and upper bound in aon_clk
  // cycles; checks the lower bound against the target.
  task measure(int unsigned c, int unsigned src, realtime t0, string what);
    realtime tr;
    real     per;
    real     lo;
    real     hi;
    env.wait_cycles(20);
    tr  = env.pmu_vif.gclk_rise_t[c];
    per = src_period_ps(src) / 1000.0;
    lo  = (tr - t0) / (AON_PERIOD_PS / 1000.0);
    hi  = (tr + per - t0) / (AON_PERIOD_PS / 1000.0);
    if (lo < 0.0) lo = 0.0;
    if (lo > worst_lo) worst_lo = lo;
    if (hi > worst_hi) worst_hi = hi;
    $display(
        "%s",
        $sformatf(
            {"GATE %s: clock %0d source %0d (%.0f MHz): gate closed %.2f to %.2f aon_clk cycles ",
             "after QACCEPTn fell"}, what, c, src, 1.0e6 / src_period_ps(src), lo, hi));
    check(t0 >= 0.0, $sformatf("%s: clock %0d QACCEPTn never fell", what, c));
    check(lo <= 4.0, $sformatf(
          "%s: clock %0d: an edge passed %.2f aon_clk cycles after QACCEPTn fell (target 4)",
          what,
          c,
          lo
          ));
    check($realtime - tr > 2.0 * per, $sformatf("%s: clock %0d still running", what, c));
  endtask

  task body();
    int unsigned cl  [$];
    int unsigned srcs[$];
    int          n;
    setup_default();
    env.drv.set_clk_behaviour(0, 1, 1, 1'b0);
    req(0, 3);
    settle("PD0 ON");
    cl   = env.mon.dom_clks[0];
    srcs = {0, 1, 2};
    // Idle auto-gating on, then off (activity returns)
    foreach (cl[i]) begin
      foreach (srcs[j]) begin
        int unsigned c;
        c = cl[i];
        set_src(c, srcs[j], 1'b0);
        env.drv.cdev[c].active_val       = 1'b0;
        env.drv.cdev[c].t_accept_fall_rt = -1.0;
        set_src(c, srcs[j], 1'b1);
        n = 0;
        while (env.drv.cdev[c].t_accept_fall_rt < 0.0 && n < 500) begin
          env.wait_cycles(1);
          n++;
        end
        measure(c, srcs[j], env.drv.cdev[c].t_accept_fall_rt, "idle auto-gating");
        env.drv.cdev[c].active_val = 1'b1;
        n                          = 0;
        while (!(env.pmu_vif.clk_qreqn[c] && env.pmu_vif.clk_qacceptn[c]) && n < 500) begin
          env.wait_cycles(1);
          n++;
        end
        check(env.pmu_vif.clk_qreqn[c] && env.pmu_vif.clk_qacceptn[c], $sformatf(
              "clock %0d: not back in RUN after activity returned", c));
        env.wait_cycles(10);
        check(env.mon.c_run[c], $sformatf("clock %0d not running after auto-gating ended", c));
        set_src(c, srcs[j], 1'b0);
      end
    end
    // The domain's own stop, every clock on PLL 0
    foreach (cl[i]) begin
      set_src(cl[i], 1, 1'b0);
      env.drv.cdev[cl[i]].t_accept_fall_rt = -1.0;
    end
    req(0, 0);
    settle("PD0 OFF");
    foreach (cl[i]) measure(cl[i], 1, env.drv.cdev[cl[i]].t_accept_fall_rt, "domain stop");
    req(0, 3);
    settle("PD0 ON again");
    $display("GATE: worst case %.2f (lower bound) to %.2f (upper bound) aon_clk cycles; target 4",
             worst_lo, worst_hi);
  endtask
endclass
