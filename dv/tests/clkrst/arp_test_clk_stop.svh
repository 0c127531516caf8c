// Source switch away from a PLL clock that stops (specification: clock controller forced
// release, clock generator source that stops mid-switch, clock mux hazards; CLK_CFG, CLK_STATUS,
// ACK_TIMEOUT). One clock of a domain that is ON is moved to PLL p at ratio 1 (normal switch),
// then written back to the reference clock at ratio 1, or with a ratio increase to 3 in the same
// write, while PLL p stops, held high or held low, either before the write or just after it
// (mid-switch, the old source still selected). PLL p restarts after each case; every case uses
// the next PLL. Checks per case:
// - the change completes (CLK_STATUS change in flight low, source in use the reference clock,
//   ratio in use as written) within the bound below and, when the PLL stopped before the write,
//   not before ACK_TIMEOUT aon_clk cycles (the old source's enable cannot fall on its own);
// - the output then runs at reference period x ratio with the divider's duty rule, also after
//   the PLL restarts;
// - with the clock monitor on, no phase is shorter than the shorter phase of the old and the new
//   setting (a phase held by the stopped PLL may be long);
// - every other clock that was running keeps running: no gap between rising edges longer than
//   its period, CLK_STATUS of the domain's other clocks unchanged.
// Bound, from the write: the forced release comes after ACK_TIMEOUT consecutive cycles of a
// switch in flight, once for a source change alone and twice with a ratio increase (the ratio is
// applied on the old source first: that wait is forced, then the mux's own wait), plus OVH_AON
// aon_clk cycles and OVH_REF reference cycles (see below).
class arp_test_clk_stop extends arp_clkrst_base;

  localparam int unsigned ACK_T = 200;  // ACK_TIMEOUT: far above a normal switch (14 to 49)
  // Overhead outside the forced waits: the write's crossing into aon and the offer to the
  // generator, the new source's enable synchronizer, the enables' synchronizer back to aon, the
  // ratio transfer sent again after a forced switch and its completion toggle, the status path
  // and one CLK_STATUS read over APB
  localparam int unsigned OVH_AON = 50;
  // The divider's ratio-16 hold phase on the new source and the first output period boundary of
  // the ratio applied after it
  localparam int unsigned OVH_REF = 32;

  int unsigned n_cases;
  int unsigned n_other_min;  // fewest other running clocks watched in a case
  bit          gap_on                                                        [NUM_CLK];
  realtime     gap_max                                                       [NUM_CLK];
  realtime     t_last_rise                                                   [NUM_CLK];

  function new(arp_env env, string name);
    super.new(env, name);
    n_cases     = 0;
    n_other_min = NUM_CLK;
    for (int c = 0; c < NUM_CLK; c++) begin
      gap_on[c]      = 1'b0;
      gap_max[c]     = 0.0;
      t_last_rise[c] = -1.0;
    end
  endfunction

  // Longest time between two rising edges of clock c while gap_on[c] is set
  task gap_watch(int unsigned c);
    forever begin
      @(posedge env.pmu_vif.gclk[c]);
      if (gap_on[c] && t_last_rise[c] >= 0.0 && $realtime - t_last_rise[c] > gap_max[c]) begin
        gap_max[c] = $realtime - t_last_rise[c];
      end
      t_last_rise[c] = $realtime;
    end
  endtask

  // Waits for an edge of clock c to level lvl, at most tmo_ns; seen tells whether it came.
  task wait_edge(int unsigned c, bit lvl, realtime tmo_ns, output bit seen);
    bit got;
    got = 1'b0;
    fork
      begin : isolate
        fork
          begin
            if (lvl) @(posedge env.pmu_vif.gclk[c]);
            else @(negedge env.pmu_vif.gclk[c]);
            got = 1'b1;
          end
          #(tmo_ns * 1ns);
        join_any
        disable fork;
      end
    join
    seen = got;
  endtask

  // Polls CLK_STATUS until the change to (src, div_m1) is complete or limit_ns has passed since
  // t0; t_done is the end of the read that showed it complete.
  task poll_done(int unsigned c, int unsigned src, int unsigned div_m1, realtime t0,
                 realtime limit_ns, output bit ok, output realtime t_done, output logic [31:0] v);
    ok = 1'b0;
    do begin
      env.read(env.regs.clk_addr(c, CLK_STATUS), v, 1'b0);
      ok = !v[2] && v[7:4] == 4'(src_eff(src)) && v[11:8] == 4'(div_m1);
    end while (!ok && $realtime - t0 <= limit_ns);
    t_done = $realtime;
  endtask

  // Normal switch of clock c from (src0, dm0) to PLL p at ratio 1, both sources running.
  task to_pll(int unsigned c, int unsigned src0, int unsigned dm0, int unsigned p, output bit ok);
    realtime lim;
    lim = min_phase_ns(src0, dm0);
    if (min_phase_ns(1 + p, 0) < lim) lim = min_phase_ns(1 + p, 0);
    env.pmu_vif.gclk_min_phase[c] = lim;
    env.mon.run_win[c] = (period_ps(src0, dm0) + 3.0 * src_period_ps(src_eff(src0)) +
                          5.0 * src_period_ps(1 + p) + 20.0 * AON_PERIOD_PS) / 1000.0;
    set_clk(c, 1 + p, 0, 1'b0, 0);
    wait_clk_cfg(c, 1 + p, 0, ok);
    env.mon.run_win[c] = (2.0 * period_ps(1 + p, 0) + AON_PERIOD_PS) / 1000.0;
    if (!ok) return;
    check_clk_shape(c, 1 + p, 0, 3, $sformatf("clock %0d on PLL %0d", c, p));
    env.pmu_vif.gclk_min_phase[c] = min_phase_ns(1 + p, 0);
  endtask

  // One case: clock c on PLL p at ratio 1 goes back to the reference clock at ratio nd + 1 while
  // PLL p stops at level lvl, before the write (before_wr) or just after it.
  task stop_case(int unsigned c, int unsigned p, int unsigned nd, bit lvl, bit before_wr,
                 ref bit others[NUM_CLK], output bit ok);
    string              what;
    realtime            bound_ns;
    realtime            lo_ns;
    realtime            t_wr;
    realtime            t_stop;
    realtime            t_done;
    realtime            pll_ns;
    realtime            lim;
    logic        [31:0] v;
    bit                 seen;
    int                 runt0;
    int unsigned        n_wait;
    int unsigned        n_other;
    what = $sformatf(
        "clock %0d: PLL %0d stopped %s %s the write, back to the reference clock at ratio %0d",
        c,
        p,
        lvl ? "high" : "low",
        before_wr ? "before" : "just after",
        nd + 1
    );
    if (trace) $display("%t CLKRST case %0d: %s", $realtime, n_cases, what);
    pll_ns = src_period_ps(1 + p) / 1000.0;
    // A ratio increase with the source change: the ratio waits on the old source first
    n_wait = (nd > 0) ? 2 : 1;
    bound_ns = (n_wait * ACK_T * AON_PERIOD_PS + OVH_AON * AON_PERIOD_PS +
                OVH_REF * REF_PERIOD_PS * (nd + 1)) / 1000.0;
    lo_ns = ACK_T * AON_PERIOD_PS / 1000.0;
    runt0 = env.pmu_vif.n_runt_total;
    // Other clocks that run now: their edge gaps are watched for the whole case
    for (int c2 = 0; c2 < NUM_CLK; c2++) begin
      logic [31:0] w;
      w           = env.regs.get_rw(env.regs.clk_addr(c2, CLK_CFG));
      others[c2]  = (c2 != c) && running(c2, period_ps(w[3:0], w[7:4]) / 1000.0);
      gap_max[c2] = 0.0;
      gap_on[c2]  = others[c2];
    end
    // The monitor's limit: the shorter phase of the old and the new setting. The clock may stop
    // from the PLL's stop to the end of the switch: the run window covers that
    lim = min_phase_ns(1 + p, 0);
    if (min_phase_ns(0, nd) < lim) lim = min_phase_ns(0, nd);
    env.pmu_vif.gclk_min_phase[c] = lim;
    env.mon.run_win[c]            = 2.0 * bound_ns + 100.0;
    if (before_wr) begin
      // At ratio 1 on PLL p the output follows the PLL: stop it just after its edge to lvl
      wait_edge(c, lvl, pll_ns + TOL_NS, seen);
      env.pmu_vif.pll_stop[p] = 1'b1;
      t_stop                  = $realtime;
      check(seen, $sformatf("%s: no edge of the output to stop the PLL at", what));
      #(2.0 * pll_ns * 1ns);
      set_clk(c, 0, nd, 1'b0, 0);
      t_wr = $realtime;
    end else begin
      set_clk(c, 0, nd, 1'b0, 0);
      t_wr = $realtime;
      // The write is posted: the switch has not yet reached the mux, which still passes PLL p
      wait_edge(c, lvl, pll_ns + TOL_NS, seen);
      env.pmu_vif.pll_stop[p] = 1'b1;
      t_stop                  = $realtime;
      check(seen, $sformatf("%s: no edge of the output to stop the PLL at", what));
      #(2.0 * pll_ns * 1ns);
    end
    // Premise: the stopped PLL holds the output at lvl (the old source is still selected)
    check(env.pmu_vif.gclk[c] === lvl && env.pmu_vif.gclk_rise_t[c] <= t_stop + TOL_NS, $sformatf(
          "%s: output not held %0d by the stopped PLL (premise of the case)", what, lvl));
    poll_done(c, 0, nd, t_wr, bound_ns, ok, t_done, v);
    $display("CLOCK STOP %s: change complete %.3f ns after the write (%.1f aon_clk cycles)%s",
             what, t_done - t_wr, (t_done - t_wr) * 1000.0 / AON_PERIOD_PS,
             $sformatf(", bound %.3f ns", bound_ns));
    check(ok, $sformatf(
          "%s: change not complete %.3f ns after the write (status 0x%08h)", what, t_done - t_wr, v
          ));
    check(!ok || t_done - t_wr <= bound_ns, $sformatf(
          "%s: change complete after %.3f ns, bound %.3f ns", what, t_done - t_wr, bound_ns));
    if (before_wr && ok) begin
      check(t_done - t_wr >= lo_ns, $sformatf(
            {
              "%s: change complete after %.3f ns, before ACK_TIMEOUT (%.3f ns) ",
              "with the old source stopped"
            },
            what,
            t_done - t_wr,
            lo_ns
            ));
    end
    if (ok) begin
      check_clk_shape(c, 0, nd, 3, what);
      env.pmu_vif.gclk_min_phase[c] = min_phase_ns(0, nd);
    end
    env.mon.run_win[c]      = (2.0 * period_ps(0, nd) + AON_PERIOD_PS) / 1000.0;
    // Restart the PLL: the output stays on the reference clock, unchanged
    env.pmu_vif.pll_stop[p] = 1'b0;
    if (ok) check_clk_shape(c, 0, nd, 4, {what, ", PLL restarted"});
    ticks(4);
    for (int c2 = 0; c2 < NUM_CLK; c2++) begin
      logic [31:0] w;
      if (!others[c2]) continue;
      gap_on[c2] = 1'b0;
      w          = env.regs.get_rw(env.regs.clk_addr(c2, CLK_CFG));
      check(gap_max[c2] <= period_ps(w[3:0], w[7:4]) / 1000.0 + TOL_NS, $sformatf(
            "%s: clock %0d gap of %.3f ns between rising edges, its period is %.3f ns",
            what,
            c2,
            gap_max[c2],
            period_ps(
                w[3:0], w[7:4]
            ) / 1000.0
            ));
      check(running(c2, period_ps(w[3:0], w[7:4]) / 1000.0), $sformatf(
            "%s: clock %0d stopped", what, c2));
    end
    n_other = 0;
    foreach (others[c2]) if (others[c2]) n_other++;
    check(n_other > 0, $sformatf("%s: no other clock running to watch", what));
    if (n_other < n_other_min) n_other_min = n_other;
    check(env.pmu_vif.n_runt_total == runt0, $sformatf(
          "%s: %0d runt pulses", what, env.pmu_vif.n_runt_total - runt0));
    n_cases++;
  endtask

  task body();
    int unsigned d;
    int unsigned q       [      $];
    int unsigned c;
    int unsigned k;
    bit          ok;
    bit          others  [NUM_CLK];
    int unsigned nd_prev;
    env.watchdog_cycles = 60000;
    setup_default();
    // A domain outside every DVFS domain (on Bring-up DVFS domain 0's register-driven clocks)
    d = (NUM_PD > 8) ? 9 : 2;
    power(d, 3);
    dom_clocks(d, q);
    c = q[0];
    for (int i = 0; i < NUM_CLK; i++) begin
      automatic int unsigned cc = i;
      fork
        gap_watch(cc);
      join_none
    end
    k = 0;
    // First move onto a PLL, with the default (very long) acknowledge timeout
    to_pll(c, 0, 0, 0, ok);
    env.wr(REG_ACK_TIMEOUT, 32'(ACK_T));
    env.rd(REG_ACK_TIMEOUT);
    for (int before_wr = 1; before_wr >= 0 && ok; before_wr--) begin
      for (int lvl = 1; lvl >= 0 && ok; lvl--) begin
        for (int inc = 0; inc <= 1 && ok; inc++) begin
          int unsigned p;
          int unsigned nd;
          p  = k % NUM_PLL;
          nd = inc ? 2 : 0;
          if (k > 0) to_pll(c, 0, nd_prev, p, ok);
          if (!ok) break;
          stop_case(c, p, nd, lvl[0], before_wr[0], others, ok);
          nd_prev = nd;
          // The domain's other clocks: their configuration untouched
          foreach (q[i]) begin
            bit ok2;
            if (q[i] == c) continue;
            wait_clk_cfg(q[i], 0, 0, ok2, 1);
          end
          k++;
        end
      end
    end
    check(n_cases == 8, $sformatf("%0d of 8 cases done", n_cases));
    power(d, 0);
    $display("CLOCK STOP %s: %0d cases on clock %0d, at least %0d other running clocks watched%s",
             name, n_cases, c, n_other_min, $sformatf(", runt pulses %0d",
                                                      env.pmu_vif.n_runt_total));
  endtask
endclass
