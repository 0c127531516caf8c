// Ratio changes and source switches of a running clock under every acknowledge timeout
// (specification: clock generator divider, "A new ratio takes effect at an output period
// boundary; no output pulse is shorter than the shorter phase of the old and the new setting";
// clock controller forced release; ACK_TIMEOUT, CLK_CFG, CLK_STATUS). Run with a slow reference
// clock (+REF_PS=52084, 19.2 MHz), so that a ratio change on it waits longer than a short timeout.
// One clock outside every DVFS domain, its domain ON, idle auto-gating off. For every timeout T
// of the sweep (+FREL_T=<a>,<b>,... or the default list, which includes 1, 15, 16, 21, 62 and 90),
// ACK_TIMEOUT = T, then from the reference clock at ratio 16:
// - eight ratio changes 8 <-> 16 on the reference clock, each written once CLK_STATUS shows the
//   previous one complete;
// - a switch to PLL 0 at ratio 1 and back to the reference clock at ratio 16, and from the
//   reference clock at ratio 8 to PLL 0 at ratio 16 and back, both sources running;
// - a switch from PLL 0 at ratio 1, stopped high or low, to the reference clock at ratio 16: the
//   forced release must complete it (the specification's switch away from a stopped source).
// Checks, on the output pin, every phase (both sources running):
// - during a change, every phase is a whole phase (high or low as it is) of the old or the new
//   ratio on the old or the new source, except, for a source change, one phase that spans the
//   mux's gap, which lies between the shorter phase of the two settings and the longer setting's
//   longest phase plus the mux's switch time; a ratio change alone allows no exception;
// - once CLK_STATUS shows the change complete, from the next rising edge on, every phase is the
//   new setting's (until the next write);
// - while the clock's Q-Channel is in RUN, no phase lasts longer than those bounds allow (checked
//   every aon_clk cycle, so a clock that stops fails without another edge);
// - the change completes (CLK_STATUS: change in flight low, source and ratio as written).
// Per timeout the test prints the phases checked, the shortest phase over the shortest one
// allowed then and the longest over the longest allowed (a steady phase against its exact value)
// and the failed phase checks (the first three of each timeout in full).
class arp_test_clk_frel extends arp_clkrst_base;
  localparam longint TolPs = 2;
  localparam int unsigned PrintPerT = 3;
  localparam int unsigned StopPll = 0;

  int unsigned c;  // the clock under test
  // Settings of the change in flight (source, ratio - 1), from the test's writes
  int unsigned s_old;
  int unsigned m_old;
  int unsigned s_new;
  int unsigned m_new;
  bit          in_chg;  // a change is written and not yet seen complete
  bit          steady_due;  // seen complete: steady from the next rising edge
  bit          steady;
  bit          stop_span;  // a source is stopped: the lower bound only
  int          n_span;
  // Figures (per timeout)
  longint      n_phase;
  longint      n_viol;
  longint      min_len;
  longint      max_len;
  real         min_rel;  // shortest phase over the shortest allowed (below 1: a runt)
  real         max_rel;  // longest phase over the longest allowed (above 1: a stretched phase)
  longint      n_phase_all;
  longint      n_viol_all;
  int unsigned n_chg;
  realtime     t_last_edge;
  bit          stall_rep;

  function new(arp_env env, string name);
    super.new(env, name);
    s_old       = 0;
    m_old       = 0;
    s_new       = 0;
    m_new       = 0;
    in_chg      = 1'b0;
    steady_due  = 1'b0;
    steady      = 1'b0;
    stop_span   = 1'b0;
    n_span      = 0;
    n_phase_all = 0;
    n_viol_all  = 0;
    n_chg       = 0;
    t_last_edge = -1.0;
    stall_rep   = 1'b0;
    clear_figures();
  endfunction

  function void clear_figures();
    n_phase = 0;
    n_viol  = 0;
    min_len = -1;
    max_len = 0;
    min_rel = -1.0;
    max_rel = 0.0;
  endfunction

  function void note_rel(longint len, longint lo, longint hi);
    if (lo > 0 && (min_rel < 0.0 || real'(len) / real'(lo) < min_rel))
      min_rel = real'(len) / real'(lo);
    if (hi > 0 && real'(len) / real'(hi) > max_rel) max_rel = real'(len) / real'(hi);
  endfunction

  static function longint now_ps();
    return longint'($realtime * 1000.0 + 0.5);
  endfunction

  function bit near(longint a, longint b);
    return a >= b - TolPs && a <= b + TolPs;
  endfunction

  function string set_str(int unsigned s, int unsigned m);
    return $sformatf(
        "source %0d ratio %0d (high %0d, low %0d ps)",
        src_eff(
            s
        ),
        m + 1,
        high_ps(
            s, m
        ),
        low_ps(
            s, m
        )
    );
  endfunction

  function longint ph(bit hi, int unsigned s, int unsigned m);
    return hi ? high_ps(s, m) : low_ps(s, m);
  endfunction

  // Shorter phase of the two settings
  function longint lower_bound();
    longint a;
    longint b;
    a = (high_ps(s_old, m_old) < low_ps(s_old, m_old)) ? high_ps(s_old, m_old) :
        low_ps(s_old, m_old);
    b = (high_ps(s_new, m_new) < low_ps(s_new, m_new)) ? high_ps(s_new, m_new) :
        low_ps(s_new, m_new);
    return (a < b) ? a : b;
  endfunction

  // Longest phase of either ratio on either source (the low phase is the longer one)
  function longint long_phase();
    longint l;
    l = low_ps(s_old, m_old);
    if (low_ps(s_new, m_new) > l) l = low_ps(s_new, m_new);
    if (low_ps(s_old, m_new) > l) l = low_ps(s_old, m_new);
    if (low_ps(s_new, m_old) > l) l = low_ps(s_new, m_old);
    return l;
  endfunction

  // A phase spanning a switch: the longest phase plus the mux's gap (specification of the clock
  // mux: the old enable falls after two to three rising edges of the old source and a falling
  // one, the new one rises after two to three rising edges of the new source and a falling one,
  // counted from there; one more cycle of each for the select's arrival).
  function longint span_bound();
    return long_phase() + 5 * (src_period_ps(src_eff(s_old)) + src_period_ps(src_eff(s_new)));
  endfunction

  // Longest phase allowed now, for the stall check
  function longint max_phase_now();
    if (steady) return low_ps(s_new, m_new);
    if (stop_span) return -1;
    if (src_eff(s_old) != src_eff(s_new)) return span_bound();
    return long_phase();
  endfunction

  function void phase_fail(string msg);
    n_viol++;
    n_viol_all++;
    if (n_viol <= PrintPerT) check(1'b0, msg);
    else n_local_errors++;
  endfunction

  function void check_phase(bit hi, longint len);
    string kind;
    kind = hi ? "high" : "low";
    n_phase++;
    n_phase_all++;
    if (min_len < 0 || len < min_len) min_len = len;
    if (len > max_len) max_len = len;
    if (steady) note_rel(len, ph(hi, s_new, m_new), ph(hi, s_new, m_new));
    else if (stop_span) note_rel(len, lower_bound(), 0);
    else if (src_eff(s_old) != src_eff(s_new)) note_rel(len, lower_bound(), span_bound());
    else note_rel(len, lower_bound(), long_phase());
    if (steady) begin
      if (!near(len, ph(hi, s_new, m_new)))
        phase_fail($sformatf(
                   "clock %0d: %s phase %0d ps with the change complete, expected %s",
                   c,
                   kind,
                   len,
                   set_str(
                       s_new, m_new
                   )
                   ));
      return;
    end
    if (len < lower_bound() - TolPs) begin
      phase_fail($sformatf(
                 "clock %0d: %s phase %0d ps during a change from %s to %s, shorter than %0d ps",
                 c,
                 kind,
                 len,
                 set_str(
                     s_old, m_old
                 ),
                 set_str(
                     s_new, m_new
                 ),
                 lower_bound()
                 ));
      return;
    end
    if (stop_span) return;
    if (near(
            len, ph(hi, s_old, m_old)
        ) || near(
            len, ph(hi, s_old, m_new)
        ) || near(
            len, ph(hi, s_new, m_old)
        ) || near(
            len, ph(hi, s_new, m_new)
        ))
      return;
    if (src_eff(s_old) != src_eff(s_new) && n_span == 0 && len <= span_bound() + TolPs) begin
      n_span++;
      return;
    end
    phase_fail($sformatf(
               {
                 "clock %0d: %s phase %0d ps during a change from %s to %s is no whole phase ",
                 "of either ratio on either source%s"
               },
               c,
               kind,
               len,
               set_str(
                   s_old, m_old
               ),
               set_str(
                   s_new, m_new
               ),
               (src_eff(
                   s_old
               ) == src_eff(
                   s_new
               )) ? "" : (n_span != 0) ? " (a second phase spanning the switch)" : $sformatf(
                   " (longer than a switch allows, %0d ps)", span_bound()
               )
               ));
  endfunction

  // Every edge of the clock under test
  task phase_mon();
    longint t_r;
    longint t_f;
    longint t;
    t_r = -1;
    t_f = -1;
    forever begin
      @(env.pmu_vif.gclk[c]);
      t = now_ps();
      if (env.pmu_vif.gclk[c] === 1'b1) begin
        if (t_f >= 0) check_phase(1'b0, t - t_f);
        if (steady_due) begin
          steady_due = 1'b0;
          steady     = 1'b1;
        end
        t_r = t;
      end else if (env.pmu_vif.gclk[c] === 1'b0) begin
        if (t_r >= 0) check_phase(1'b1, t - t_r);
        t_f = t;
      end else begin
        phase_fail($sformatf("clock %0d: output unknown", c));
      end
      t_last_edge = $realtime;
      stall_rep   = 1'b0;
    end
  endtask

  // With the Q-Channel in RUN the clock keeps running: no phase longer than allowed now, also
  // when no edge comes at all
  task stall_mon();
    forever begin
      longint mx;
      string  st;
      @(negedge env.pmu_vif.aon_clk);
      mx = max_phase_now();
      if (mx < 0 || t_last_edge < 0.0 || stall_rep) continue;
      if (env.pmu_vif.clk_qreqn[c] !== 1'b1 || env.pmu_vif.clk_qacceptn[c] !== 1'b1) continue;
      if (now_ps() - longint'(t_last_edge * 1000.0 + 0.5) > mx + TolPs) begin
        stall_rep = 1'b1;
        st        = steady ? "change complete" : "change in flight";
        phase_fail($sformatf(
                   {
                     "clock %0d: no edge for %0d ps with its Q-Channel in RUN (longest phase ",
                     "allowed %0d ps, %s)"
                   },
                   c,
                   now_ps() - longint'(t_last_edge * 1000.0 + 0.5),
                   mx,
                   st
                   ));
      end
    end
  endtask

  // One change, both sources running (or, with stopped set, the old source stopped): writes
  // CLK_CFG, polls CLK_STATUS until complete, then the phases are the new setting's from the
  // next rising edge on; waits three periods of it.
  task change(int unsigned s, int unsigned m, bit stopped, int unsigned max_reads, output bit ok);
    realtime lim;
    s_old                         = s_new;
    m_old                         = m_new;
    s_new                         = s;
    m_new                         = m;
    n_span                        = 0;
    steady                        = 1'b0;
    steady_due                    = 1'b0;
    stop_span                     = stopped;
    in_chg                        = 1'b1;
    lim                           = lower_bound() / 1000.0;
    env.pmu_vif.gclk_min_phase[c] = lim;
    set_clk(c, s, m, 1'b0, 0);
    wait_clk_cfg(c, s, m, ok, max_reads);
    in_chg     = 1'b0;
    steady_due = 1'b1;
    n_chg++;
    #((3.0 * period_ps(s, m) / 1000.0 + 2.0 * low_ps(s_old, m_old) / 1000.0) * 1ns);
    check(steady, $sformatf(
          "clock %0d: no rising edge since the change to %s was complete", c, set_str(s, m)));
    env.pmu_vif.gclk_min_phase[c] = min_phase_ns(s, m);
  endtask

  task body();
    int unsigned ts      [$];
    int unsigned d;
    int unsigned pll;
    string       arg;
    bit          ok;
    int unsigned n_bad_t;
    realtime     win;
    env.watchdog_cycles = 4000000;
    pll                 = 1 + StopPll;
    c                   = NUM_CLK;
    for (int unsigned k = 0; k < NUM_CLK && c == NUM_CLK; k++) if (clk_dvfs(k) < 0) c = k;
    check(c < NUM_CLK, "no clock outside every DVFS domain");
    if (c >= NUM_CLK) return;
    d = clk_pd(c);
    if ($value$plusargs("FREL_T=%s", arg)) begin
      int unsigned v;
      v = 0;
      for (int i = 0; i < arg.len(); i++) begin
        if (arg[i] == ",") begin
          ts.push_back(v);
          v = 0;
        end else v = v * 10 + (arg[i] - "0");
      end
      ts.push_back(v);
    end else begin
      ts = {1, 2, 4, 8, 12, 15, 16, 18, 21, 25, 30, 40, 50, 62, 75, 90};
    end
    $display("CLOCK FREL %s: clock %0d (PD%0d), reference clock %0d ps, PLL 0 %0d ps", name, c, d,
             REF_PERIOD_PS, src_period_ps(pll));
    setup_default();
    power(d, 3);
    // Run window of the environment's monitor: the slowest setting's period twice, plus a
    // switch (the stall check above is the tighter one)
    win = (2.0 * period_ps(0, 15) + 10.0 * (REF_PERIOD_PS + src_period_ps(pll)) + AON_PERIOD_PS) /
        1000.0;
    env.mon.run_win[c] = win;
    fork
      phase_mon();
      stall_mon();
    join_none
    // To the reference clock at ratio 16 with the reset timeout
    change(0, 15, 1'b0, 200, ok);
    n_bad_t = 0;
    foreach (ts[i]) begin
      int unsigned t;
      longint      e0;
      longint      v0;
      t = ts[i];
      clear_figures();
      e0 = n_local_errors;
      v0 = n_viol_all;
      env.wr(REG_ACK_TIMEOUT, 32'(t));
      for (int k = 0; k < 8; k++) change(0, (k % 2 == 0) ? 7 : 15, 1'b0, 200, ok);
      change(pll, 0, 1'b0, 200, ok);
      change(0, 15, 1'b0, 200, ok);
      change(0, 7, 1'b0, 200, ok);
      change(pll, 15, 1'b0, 200, ok);
      change(0, 7, 1'b0, 200, ok);
      change(0, 15, 1'b0, 200, ok);
      // A switch away from the PLL stopped: at ratio 1 the output follows the PLL
      change(pll, 0, 1'b0, 200, ok);
      begin
        bit lvl;
        lvl = $urandom_range(1, 0);
        if (lvl) @(posedge env.pmu_vif.gclk[c]);
        else @(negedge env.pmu_vif.gclk[c]);
        env.pmu_vif.pll_stop[StopPll] = 1'b1;
        #(2.0 * src_period_ps(pll) / 1000.0 * 1ns);
        $display("CLOCK FREL %s: timeout %0d: PLL %0d stopped %s, switch to the reference clock",
                 name, t, StopPll, lvl ? "high" : "low");
        change(0, 15, 1'b1, 400, ok);
        check(ok, $sformatf("timeout %0d: switch away from the stopped PLL not complete", t));
        env.pmu_vif.pll_stop[StopPll] = 1'b0;
        stop_span                     = 1'b0;
        ticks(20);
      end
      if (n_local_errors != e0) n_bad_t++;
      $display("%s", $sformatf(
                         {"CLOCK FREL %s: timeout %0d: %0d phases (%0d to %0d ps); shortest phase ",
                          "%.3f of the shortest allowed, longest %.3f of the longest allowed; %0d ",
                          "failed phase checks, %0d errors"}, name, t, n_phase, min_len, max_len,
                           min_rel, max_rel, n_viol, n_local_errors - e0));
    end
    env.wr(REG_ACK_TIMEOUT, 32'h1000);
    $display("CLOCK FREL %s: %0d of %0d timeouts with failures; %0d changes, %0d phases checked",
             name, n_bad_t, ts.size(), n_chg, n_phase_all);
    check(n_phase_all > 0, "no phase checked");
  endtask
endclass
