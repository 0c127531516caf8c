// Divider and source changes while running (specification: clock controller source and divider,
// clock generator divider and mux; CLK_CFG, CLK_STATUS). The clocks of one domain outside every
// DVFS domain (and on Bring-up also those of DVFS domain 0, which the register drives until the
// DVFS controller is built) get random changes of ratio (1 to 16), of source (reference clock,
// every PLL, and a value above NUM_PLL that selects the reference clock) or of both, one clock
// after another in parallel threads, while the domain is ON and its devices run.
// During a change the clock monitor allows no phase shorter than the shorter phase of the old and
// the new setting; once CLK_STATUS shows the change complete (change in flight low, source and
// ratio in use as written; every poll is compared with the reference model's window of the
// change), three periods are measured edge by edge: period = ratio x source period, high phase as
// the divider's duty rule gives, and from then on the monitor holds the clock to the new
// setting's shorter phase.
class arp_test_clk_change extends arp_clkrst_base;
  int unsigned n_changes;
  // Longest time between two rising edges of a clock while one of its changes is in flight
  bit          gap_on    [NUM_CLK];
  realtime     gap_max   [NUM_CLK];
  realtime     gap_worst;

  function new(arp_env env, string name);
    super.new(env, name);
    n_changes = 0;
    gap_worst = 0.0;
    for (int c = 0; c < NUM_CLK; c++) begin
      gap_on[c]  = 1'b0;
      gap_max[c] = 0.0;
    end
  endfunction

  task gap_watch(int unsigned c);
    realtime t_prev;
    t_prev = -1.0;
    forever begin
      @(posedge env.pmu_vif.gclk[c]);
      if (gap_on[c] && t_prev >= 0.0 && $realtime - t_prev > gap_max[c]) begin
        gap_max[c] = $realtime - t_prev;
        if (trace) $display("%t CLKRST clock %0d: edge gap %.3f ns", $realtime, c, gap_max[c]);
      end
      t_prev = $realtime;
    end
  endtask

  task change_thread(int unsigned c, int unsigned n);
    logic        [31:0] v;
    int unsigned        src;
    int unsigned        dm;
    v   = env.regs.get_rw(env.regs.clk_addr(c, CLK_CFG));
    src = v[3:0];
    dm  = v[7:4];
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned kind;
      int unsigned ns;
      int unsigned nd;
      real         lim;
      realtime     win;
      bit          ok;
      string       what;
      kind = $urandom_range(2, 0);  // 0 ratio only, 1 source only, 2 both
      ns   = src;
      nd   = dm;
      if (kind != 1) nd = $urandom_range(15, 0);
      if (kind != 0) begin
        ns = $urandom_range(NUM_PLL, 0);
        if ($urandom_range(7, 0) == 0) ns = 15;  // above NUM_PLL: the reference clock
      end
      if (trace)
        $display(
            "%t CLKRST clock %0d: change %0d: %0d/%0d -> %0d/%0d",
            $realtime,
            c,
            i,
            src,
            dm + 1,
            ns,
            nd + 1
        );
      what = $sformatf(
          "clock %0d change %0d: source %0d ratio %0d -> source %0d ratio %0d",
          c,
          i,
          src,
          dm + 1,
          ns,
          nd + 1
      );
      lim = min_phase_ns(src, dm);
      if (min_phase_ns(ns, nd) < lim) lim = min_phase_ns(ns, nd);
      env.pmu_vif.gclk_min_phase[c] = lim;
      gap_max[c]                    = 0.0;
      gap_on[c]                     = 1'b1;
      // A source switch pauses the output (the current output period ends, the mux waits for the
      // old source's enable to fall in the old source's domain, then raises the new one in the
      // new source's domain): the environment's run window of this clock covers that pause
      // while the change is in flight
      win                           = env.mon.run_win[c];
      if (src_eff(ns) != src_eff(src)) begin
        realtime sw_win;
        sw_win = (period_ps(src, dm) + 3.0 * src_period_ps(src_eff(src)) + 3.0 *
                  src_period_ps(src_eff(ns)) + 2.0 * period_ps(ns, nd) + AON_PERIOD_PS) / 1000.0;
        if (sw_win > win) env.mon.run_win[c] = sw_win;
      end
      set_clk(c, ns, nd, 1'b0, 0);
      wait_clk_cfg(c, ns, nd, ok, 200, 1'b1);
      // Back to the environment's own window: the slowest setting seen so far
      if ((2.0 * period_ps(ns, nd) + AON_PERIOD_PS) / 1000.0 > win) begin
        win = (2.0 * period_ps(ns, nd) + AON_PERIOD_PS) / 1000.0;
      end
      env.mon.run_win[c] = win;
      gap_on[c]          = 1'b0;
      if (gap_max[c] > gap_worst) gap_worst = gap_max[c];
      if (trace) $display("%t CLKRST %s: longest edge gap %.3f ns", $realtime, what, gap_max[c]);
      if (ok) begin
        env.rd(env.regs.clk_addr(c, CLK_STATUS));
        check_clk_shape(c, ns, nd, 3, what);
        env.pmu_vif.gclk_min_phase[c] = min_phase_ns(ns, nd);
      end
      src = ns;
      dm  = nd;
      n_changes++;
    end
  endtask

  task body();
    int unsigned doms  [$];
    int unsigned cl    [$];
    int unsigned n_per;
    env.watchdog_cycles = 150000;
    setup_default();
    if (NUM_PD > 8) begin
      doms  = '{9};
      n_per = 10;
    end else begin
      doms  = '{2, 0};
      n_per = 12;
    end
    foreach (doms[i]) begin
      int unsigned q[$];
      power(doms[i], 3);
      dom_clocks(doms[i], q);
      foreach (q[j]) cl.push_back(q[j]);
    end
    foreach (cl[i]) begin
      automatic int unsigned cc = cl[i];
      fork
        gap_watch(cc);
      join_none
    end
    // One thread per clock; the outer fork keeps wait fork to these threads only
    fork
      begin : threads
        foreach (cl[i]) begin
          automatic int unsigned cc = cl[i];
          fork
            change_thread(cc, n_per);
          join_none
        end
        wait fork;
      end
    join
    check(n_changes == n_per * cl.size(), $sformatf(
          "%0d changes done, %0d planned", n_changes, n_per * cl.size()));
    foreach (doms[i]) power(doms[i], 0);
    $display("CLOCK CHANGES %s: longest gap between rising edges during a change %.3f ns", name,
             gap_worst);
    $display("CLOCK CHANGES %s: %0d changes on %0d clocks, runt pulses %0d", name, n_changes,
             cl.size(), env.pmu_vif.n_runt_total);
  endtask
endclass
