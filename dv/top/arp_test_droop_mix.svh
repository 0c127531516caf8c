// Base of the droop throttle tests with the DVFS controller and the PLL manager in flight
// (specification: droop throttle; clock generator, divider; DVFS controller; PLL manager). Every
// DVFS domain ready on its own PLL, the throttle enabled with HOLD = HoldCycles on each, a clock
// of no DVFS domain running. A recorder of every edge of the watched clocks, and the checks of
// one droop pulse (input high from t_up to t_dn) on a clock of the pulse's DVFS domain, at the
// pins, over stable-source regions (a PLL fallback's switches lie between them):
// - a phase inside a region is a whole phase of N1, T(N1), N2 or T(N2) on its source (N1 the
//   ratio before, N2 after; T(N) = min(2 N, 16)); one across a switch is no shorter than the
//   shortest phase of those settings on either source (no runt);
// - every period of a region is of one of those ratios; unthrottled before the rise; throttled
//   from 4 source cycles plus one output period (the longest in progress within 4 source cycles
//   of the rise) after the rise, or after the region's start, to HOLD + 1 aon_clk cycles
//   after the fall; unthrottled from HOLD + 6 aon_clk cycles plus 4 source cycles plus one
//   throttled period after the fall; no period of N1 or T(N1) after one of N2 or T(N2);
// - the last periods are of N2, and (pulses held past the transition) the last ones before the
//   fall of T(N2);
// - a clock outside the pulse's DVFS domain keeps its period.
// The worst first slowed period beyond one output period is printed as DROOP MIX LATENCY.
class arp_test_droop_mix extends arp_pdt_base;
  localparam int unsigned HoldCycles = 8;
  localparam logic [7:0] PCFG = 8'h10;  // the PLL setting of every point
  localparam int unsigned Filter = 3;  // lock-loss filter, aon_clk cycles
  localparam int unsigned LockT = 40;  // lock time of the PLL models, aon_clk cycles

  realtime     rises      [ NUM_CLK] [$];
  realtime     falls      [ NUM_CLK] [$];
  bit          rec_on;
  bit          watched    [ NUM_CLK];
  // Stable-source regions of the current recording (ns) and their source period (ps)
  realtime     reg_t0     [       $];
  realtime     reg_t1     [       $];
  int unsigned reg_ps     [       $];
  // A running clock of no DVFS domain (-1: none)
  int          free_clk;
  int unsigned n_pulses   [NUM_DVFS];
  // Source cycles beyond one output period, worst of every pulse
  real         worst_over;
  int unsigned n_lat;
  int unsigned n_analysed;
  real         aon_ns;

  function new(arp_env env, string name);
    super.new(env, name);
    rec_on     = 1'b0;
    free_clk   = -1;
    worst_over = -100.0;
    n_lat      = 0;
    n_analysed = 0;
    aon_ns     = AON_PERIOD_PS / 1000.0;
    foreach (watched[c]) watched[c] = 1'b0;
    foreach (n_pulses[k]) n_pulses[k] = 0;
  endfunction

  static function int unsigned thr(int unsigned n);
    return (2 * n > 16) ? 16 : 2 * n;
  endfunction

  // High and low phases of ratio n in source cycles
  static function real ph_hi(int unsigned n);
    return (n == 1) ? 0.5 : real'(n / 2);
  endfunction

  static function real ph_lo(int unsigned n);
    return (n == 1) ? 0.5 : real'(n - n / 2);
  endfunction

  // len (ns) is cyc source cycles of period ps
  static function bit is_len(realtime len, real cyc, int unsigned ps);
    realtime x;
    x = cyc * ps / 1000.0;
    return len - x < TOL_NS && x - len < TOL_NS;
  endfunction

  // Ratio of the point i of DVFS domain k in the test's table
  virtual function int unsigned ratio(int unsigned k, int unsigned i);
    return 1;
  endfunction

  // Voltage code of point i of DVFS domain k in the test's table
  virtual function logic [7:0] vcode(int unsigned k, int unsigned i);
    return 8'h60;
  endfunction

  task watch_rise(int unsigned c);
    forever begin
      @(posedge env.pmu_vif.gclk[c]);
      if (rec_on) rises[c].push_back($realtime);
    end
  endtask

  task watch_fall(int unsigned c);
    forever begin
      @(negedge env.pmu_vif.gclk[c]);
      if (rec_on) falls[c].push_back($realtime);
    end
  endtask

  // A recording with one stable-source region from now on, source period ps
  function void rec_start(int unsigned ps);
    foreach (watched[c]) begin
      rises[c].delete();
      falls[c].delete();
    end
    reg_t0.delete();
    reg_t1.delete();
    reg_ps.delete();
    reg_t0.push_back($realtime);
    reg_t1.push_back(1.0e12);
    reg_ps.push_back(ps);
    rec_on = 1'b1;
  endfunction

  // Index of the region that holds the interval [a, b]; -1: none (a switch in between)
  function int region_of(realtime a, realtime b);
    foreach (reg_t0[g]) if (a >= reg_t0[g] && b <= reg_t1[g]) return g;
    return -1;
  endfunction

  // Checks of one pulse on clock c (header); returns 0 on the first failure (reported)
  function bit analyse(int unsigned c, realtime t_up, realtime t_dn, int unsigned n1,
                       int unsigned n2, bit held, string what);
    realtime     e          [$];
    bit          er         [$];
    int unsigned r          [4];
    real         min_ph;
    int          ir;
    int          jf;
    bit          seen2;
    int          first_thr;
    int          first_back;
    int          g_up;
    realtime     l_up;
    realtime     t_hold_lo;
    int unsigned nmax;
    string       ctx;
    r   = '{n1, thr(n1), n2, thr(n2)};
    ctx = $sformatf("%s, clock %0d (ratios %0d -> %0d)", what, c, n1, n2);
    n_analysed++;
    // Merged edge list
    ir = 0;
    jf = 0;
    while (ir < rises[c].size() || jf < falls[c].size()) begin
      if (jf >= falls[c].size() || (ir < rises[c].size() && rises[c][ir] < falls[c][jf])) begin
        e.push_back(rises[c][ir]);
        er.push_back(1'b1);
        ir++;
      end else begin
        e.push_back(falls[c][jf]);
        er.push_back(1'b0);
        jf++;
      end
    end
    if (rises[c].size() < 8) begin
      check(1'b0, $sformatf("%s: %0d rising edges recorded", ctx, rises[c].size()));
      return 1'b0;
    end
    // Phases: whole phases inside a region, no runt across a switch
    min_ph = 1.0e9;
    foreach (reg_ps[g]) begin
      foreach (r[x]) begin
        real m;
        m = ((ph_hi(r[x]) < ph_lo(r[x])) ? ph_hi(r[x]) : ph_lo(r[x])) * reg_ps[g] / 1000.0;
        if (m < min_ph) min_ph = m;
      end
    end
    for (int i = 0; i + 1 < e.size(); i++) begin
      realtime ph;
      int      g;
      bit      ok;
      ph = e[i+1] - e[i];
      g  = region_of(e[i], e[i+1]);
      ok = 1'b0;
      if (g >= 0) begin
        foreach (r[x]) ok = ok || is_len(ph, er[i] ? ph_hi(r[x]) : ph_lo(r[x]), reg_ps[g]);
      end else begin
        ok = ph > min_ph - TOL_NS;
      end
      if (!ok) begin
        check(1'b0, $sformatf(
              "%s: %s phase of %.3f ns at %.3f ns, %s",
              ctx,
              er[i] ? "high" : "low",
              ph,
              e[i],
              (g >= 0) ? $sformatf(
                  "not a whole phase of those ratios or their throttled ones (source %0d ps)",
                  reg_ps[g]
              ) : $sformatf(
                  "across a source switch, shorter than %.3f ns", min_ph
              )
              ));
        return 1'b0;
      end
    end
    // One output period: the longest unthrottled period in progress within 4 source cycles of
    // the rise (the throttle reaches the divider 2 to 3 source cycles after it)
    g_up = region_of(t_up, t_up);
    l_up = 0.0;
    nmax = (n1 > n2) ? n1 : n2;
    if (g_up >= 0) begin
      for (int i = 0; i + 1 < rises[c].size(); i++) begin
        realtime len;
        if (rises[c][i+1] <= t_up || rises[c][i] >= t_up + 4.0 * reg_ps[g_up] / 1000.0) continue;
        len = rises[c][i+1] - rises[c][i];
        if ((is_len(len, n1, reg_ps[g_up]) || is_len(len, n2, reg_ps[g_up])) && len > l_up)
          l_up = len;
      end
    end
    // Periods
    t_hold_lo  = t_dn + (HoldCycles + 1) * aon_ns;
    seen2      = 1'b0;
    first_thr  = -1;
    first_back = -1;
    for (int i = 0; i + 1 < rises[c].size(); i++) begin
      realtime     a;
      realtime     b;
      realtime     len;
      realtime     lo;
      realtime     hi;
      int          g;
      int unsigned ps;
      bit          u1;
      bit          u2;
      bit          t1;
      bit          t2;
      a   = rises[c][i];
      b   = rises[c][i+1];
      len = b - a;
      g   = region_of(a, b);
      if (g < 0) continue;
      ps = reg_ps[g];
      u1 = is_len(len, n1, ps);
      u2 = is_len(len, n2, ps);
      t1 = is_len(len, thr(n1), ps);
      t2 = is_len(len, thr(n2), ps);
      if (!(u1 || u2 || t1 || t2)) begin
        check(
            1'b0, $sformatf(
            "%s: period of %.3f ns at %.3f ns (source %0d ps) not of those ratios", ctx, len, a, ps
            ));
        return 1'b0;
      end
      if (b <= t_up + TOL_NS && !(u1 || u2)) begin
        check(1'b0, $sformatf(
              "%s: throttled period (%.3f ns) at %.3f ns before the rise at %.3f", ctx, len, a, t_up
              ));
        return 1'b0;
      end
      // Throttled from 4 source cycles plus one output period after the rise (or the region's
      // start) to HOLD + 1 cycles after the fall
      if (g == g_up) lo = t_up + 4.0 * ps / 1000.0 + l_up;
      else if (t_up < reg_t0[g]) lo = reg_t0[g] + (4.0 + nmax) * ps / 1000.0;
      else lo = t_up + (4.0 + nmax) * ps / 1000.0;
      if (b > lo + TOL_NS && b <= t_hold_lo && !(t1 || t2)) begin
        check(1'b0, $sformatf(
              "%s: period of %.3f ns at %.3f ns with the throttle due (rise %.3f, fall %.3f ns)",
              ctx,
              len,
              a,
              t_up,
              t_dn
              ));
        return 1'b0;
      end
      // Unthrottled from HOLD + 6 cycles plus 4 source cycles plus a throttled period after
      // the fall
      hi = t_dn + (HoldCycles + 6) * aon_ns + (4.0 + thr(nmax)) * ps / 1000.0;
      if (reg_t0[g] + thr(nmax) * ps / 1000.0 > hi) hi = reg_t0[g] + thr(nmax) * ps / 1000.0;
      if (a >= hi - TOL_NS && !(u1 || u2)) begin
        check(1'b0, $sformatf(
              "%s: throttled period (%.3f ns) at %.3f ns, %.1f aon_clk cycles after the fall",
              ctx,
              len,
              a,
              (a - t_dn) / aon_ns
              ));
        return 1'b0;
      end
      // The new ratio, once applied, stays
      if (n1 != n2) begin
        if ((u2 || t2) && !(u1 || t1)) seen2 = 1'b1;
        if (seen2 && (u1 || t1) && !(u2 || t2)) begin
          check(1'b0, $sformatf(
                "%s: period of %.3f ns at %.3f ns, of ratio %0d after ratio %0d was in use",
                ctx,
                len,
                a,
                n1,
                n2
                ));
          return 1'b0;
        end
      end
      if ((t1 || t2) && !(u1 || u2) && first_thr < 0 && a >= t_up - TOL_NS) first_thr = i;
      if ((u1 || u2) && !(t1 || t2) && first_thr >= 0 && first_back < 0 && a >= t_dn)
        first_back = i;
    end
    if (first_thr < 0) begin
      check(1'b0, $sformatf("%s: no throttled period after the rise at %.3f ns", ctx, t_up));
      return 1'b0;
    end
    if (g_up >= 0) begin
      real over;
      over = (rises[c][first_thr] - t_up - l_up) * 1000.0 / reg_ps[g_up];
      n_lat++;
      if (over > worst_over) worst_over = over;
    end
    if (first_back < 0 || rises[c][first_back] - t_dn < (HoldCycles + 1) * aon_ns - TOL_NS) begin
      check(1'b0, $sformatf(
            "%s: %s",
            ctx,
            (first_back < 0) ? "no return to the ratio after the fall" : $sformatf(
                "ratio back %.1f aon_clk cycles after the fall (HOLD + 1 = %0d)",
                (rises[c][first_back] - t_dn) / aon_ns,
                HoldCycles + 1
            )
            ));
      return 1'b0;
    end
    // The end: ratio N2 on the last region's source; held: T(N2) before the fall
    begin
      int          z;
      int unsigned ps;
      z  = rises[c].size() - 1;
      ps = reg_ps[reg_ps.size()-1];
      if (region_of(
              rises[c][z-2], rises[c][z]
          ) < 0 || !is_len(
              rises[c][z] - rises[c][z-1], n2, ps
          ) || !is_len(
              rises[c][z-1] - rises[c][z-2], n2, ps
          )) begin
        check(1'b0, $sformatf("%s: the last periods are not of ratio %0d", ctx, n2));
        return 1'b0;
      end
      if (held) begin
        int g;
        z = 0;
        while (z < rises[c].size() && rises[c][z] <= t_dn) z++;
        z--;
        g = (z >= 2) ? region_of(rises[c][z-2], rises[c][z]) : -1;
        if (g < 0 || !is_len(
                rises[c][z] - rises[c][z-1], thr(n2), reg_ps[g]
            ) || !is_len(
                rises[c][z-1] - rises[c][z-2], thr(n2), reg_ps[g]
            )) begin
          check(1'b0, $sformatf(
                "%s: the last periods before the fall are not of ratio %0d", ctx, thr(n2)));
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // A clock outside the pulse's DVFS domain keeps its period
  function void keep_period(int unsigned c, string what);
    if (rises[c].size() < 3) begin
      check(1'b0, $sformatf("%s: clock %0d (another domain) does not run", what, c));
      return;
    end
    for (int i = 1; i + 1 < rises[c].size(); i++) begin
      realtime d0;
      realtime d;
      d0 = rises[c][1] - rises[c][0];
      d  = rises[c][i+1] - rises[c][i];
      if (d - d0 > TOL_NS || d0 - d > TOL_NS) begin
        check(1'b0, $sformatf(
              "%s: clock %0d of another domain: period %.3f ns at %.3f ns after %.3f ns",
              what,
              c,
              d,
              rises[c][i],
              d0
              ));
        return;
      end
    end
  endfunction

  // Every clock of DVFS domain k checked for the pulse, and one clock of another DVFS domain and
  // the clock of no DVFS domain for their periods
  function void analyse_all(int unsigned k, realtime t_up, realtime t_dn, int unsigned n1,
                            int unsigned n2, bit held, string what);
    int other;
    other = -1;
    for (int c = 0; c < NUM_CLK; c++) begin
      if (!watched[c]) continue;
      if (clk_dvfs(c) == int'(k)) void'(analyse(c, t_up, t_dn, n1, n2, held, what));
      else if (other < 0 && clk_dvfs(c) >= 0) other = c;
    end
    if (other >= 0) keep_period(other, what);
    if (free_clk >= 0) keep_period(free_clk, what);
  endfunction

  task dvfs_st(int unsigned k, output logic [31:0] v);
    chk.urd(chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_STATUS), v);
  endtask

  // DVFS_STATUS [24] (THROTTLE) as expected
  task check_thr_status(int unsigned k, bit exp, string what);
    logic [31:0] v;
    dvfs_st(k, v);
    check(v[DVFS_ST_THROTTLE] == exp, $sformatf(
          "%s: DVFS_STATUS[%0d] 0x%08h, THROTTLE %0b expected", what, k, v, exp));
  endtask

  // DVFS_DROOP_CNT counts every pulse; DVFS_EVT [2] set, cleared by a write of one
  task check_cnt(int unsigned k, string what);
    logic [31:0] v;
    chk.urd(chk.regs.dvfs_addr(k, DVFS_DROOP_CNT), v);
    check(v == n_pulses[k], $sformatf(
          "%s: DVFS_DROOP_CNT[%0d] %0d, %0d pulses", what, k, v, n_pulses[k]));
    chk.urd(chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_EVT), v);
    check(v[DVFS_EVT_THROTTLE], $sformatf("%s: DVFS_EVT[%0d] 0x%08h, THROTTLE clear", what, k, v));
    chk.uwr(chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_EVT), 32'h1 << DVFS_EVT_THROTTLE);
    chk.urd(chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_EVT), v);
    check(!v[DVFS_EVT_THROTTLE], $sformatf("%s: DVFS_EVT[%0d] 0x%08h after the clear", what, k, v));
  endtask

  // A rise that starts a throttle (the previous hold over): DVFS_EVT [2] and so IRQ_DVFS a few
  // cycles later (the power reference model places the event within its slack)
  task droop_up(int unsigned k, output realtime t);
    env.pmu_vif.droop[k] = 1'b1;
    t                    = $realtime;
    n_pulses[k]++;
    chk.dvfs.irq = 1'b1;
    chk.dvfs.n_irq++;
  endtask

  task droop_dn(int unsigned k, output realtime t);
    env.pmu_vif.droop[k] = 1'b0;
    t                    = $realtime;
  endtask

  task frac();
    #($urandom_range(AON_PERIOD_PS - 1, 1) * 1ps);
  endtask

  // Every DVFS domain on its PLL with the test's table (one PLL setting), at point 0; the clock
  // of no DVFS domain running; the throttle enabled on every DVFS domain; the recorders started
  task mix_setup(int unsigned settle_c, int unsigned ack_min, int unsigned ack_max);
    env.wr(REG_ACK_TIMEOUT, 32'd400);
    pll_timing(1024, 4, 2, Filter);
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      env.drv.pll[dvfs_pll(k)].lock_min = LockT;
      env.drv.pll[dvfs_pll(k)].lock_max = LockT;
      dvfs_setup(k, PCFG, settle_c, 400, ack_min, ack_max);
      for (int unsigned i = 0; i < NUM_OPP; i++) opp(k, i, vcode(k, i), PCFG, ratio(k, i) - 1);
      // A first step takes the ratio from CLK_CFG
      dvfs_go(k, 1, $sformatf("DVFS %0d at point 1", k));
      dvfs_go(k, 0, $sformatf("DVFS %0d at point 0", k));
    end
    for (int c = 0; c < NUM_CLK; c++) begin
      if (clk_dvfs(c) < 0 && free_clk < 0) free_clk = c;
    end
    if (free_clk >= 0) begin
      req(clk_pd(free_clk), MODE_ON);
      settle("the domain of a clock of no DVFS domain ON");
    end
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      env.rd(dvfs_reg(k, DVFS_DROOP));
      env.wr(dvfs_reg(k, DVFS_DROOP), (32'(HoldCycles) << DVFS_DROOP_HOLD_LSB) | 32'h1);
    end
    for (int c = 0; c < NUM_CLK; c++) begin
      automatic int unsigned cc = c;
      if (clk_dvfs(c) < 0 && c != free_clk) continue;
      watched[c] = 1'b1;
      fork
        watch_rise(cc);
        watch_fall(cc);
      join_none
    end
  endtask

  function void report();
    $display("DROOP MIX LATENCY %s: %0d rises in a stable source, first slowed period at most %s",
             name, n_lat,
             $sformatf(
                 "%.3f source cycles beyond one output period (limit 4); %0d clock pulses checked",
                 worst_over, n_analysed));
    $display("DROOP MIX %s: %0d intervals checked at a throttled ratio by the clock check", name,
             chk.clk.n_thr_checked);
  endfunction
endclass
