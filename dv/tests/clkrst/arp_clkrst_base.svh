// Base of the clock and reset tests: clock configuration words and the periods and phases the
// specification gives for them, waits for a clock change to complete (CLK_STATUS), edge-accurate
// measurement of an output clock, an event recorder of every reset domain output, and the check
// of the staged reset release rule. Expected values come from the specification's clock
// generator, reset controller and register sections, never from the design.
class arp_clkrst_base extends arp_test_base;

  localparam realtime TOL_NS = 0.002;  // edge time tolerance: every source period is whole ps
  localparam realtime AON_NS = AON_PERIOD_PS / 1000.0;

  // Reset domain output edges, recorded by rst_recorder (exact simulation times)
  realtime rst_rise_t[NUM_RST];  // last rising edge
  realtime rst_fall_t[NUM_RST];  // last falling edge
  int unsigned rst_n_rise[NUM_RST];  // rising edges since clear_rst_rec
  int unsigned rst_n_fall[NUM_RST];
  // Release stage of every reset domain, as this test programmed it (RST_CFG)
  int unsigned stage[NUM_RST];
  bit sw_asserted[NUM_RST];
  bit trace;  // +CLKRST_TRACE: print every reset domain output edge

  function new(arp_env env, string name);
    super.new(env, name);
    trace = $test$plusargs("CLKRST_TRACE");
    for (int r = 0; r < NUM_RST; r++) begin
      stage[r]       = 0;
      sw_asserted[r] = 1'b0;
    end
    clear_rst_rec();
  endfunction

  // ---- Topology (the specification's architecture section, through arp_tb_cfg_pkg) ---------
  function void dom_clocks(int unsigned d, ref int unsigned q[$]);
    q.delete();
    for (int unsigned c = 0; c < NUM_CLK; c++) if (clk_pd(c) == d) q.push_back(c);
  endfunction

  function void dom_resets(int unsigned d, ref int unsigned q[$]);
    q.delete();
    for (int unsigned r = 0; r < NUM_RST; r++) if (rst_pd(r) == d) q.push_back(r);
  endfunction

  // ---- Clock settings (specification: clock generator, CLK_CFG) -----------------------------
  // Source actually selected: a value above NUM_PLL selects the reference clock.
  static function int unsigned src_eff(int unsigned src);
    return (src > NUM_PLL) ? 0 : src;
  endfunction

  static function int unsigned period_ps(int unsigned src, int unsigned div_m1);
    return src_period_ps(src_eff(src)) * (div_m1 + 1);
  endfunction

  // Divider phases: ratio 1 and even ratios 50 %; odd N > 1: high (N-1)/2, low (N+1)/2 cycles.
  static function int unsigned high_ps(int unsigned src, int unsigned div_m1);
    int unsigned n;
    int unsigned p;
    n = div_m1 + 1;
    p = src_period_ps(src_eff(src));
    if (n == 1) return p / 2;
    if (n % 2 == 0) return p * n / 2;
    return p * (n - 1) / 2;
  endfunction

  static function int unsigned low_ps(int unsigned src, int unsigned div_m1);
    return period_ps(src, div_m1) - high_ps(src, div_m1);
  endfunction

  // Shorter phase of a setting, in ns (the clock monitor's limit)
  static function real min_phase_ns(int unsigned src, int unsigned div_m1);
    int unsigned h;
    int unsigned l;
    h = high_ps(src, div_m1);
    l = low_ps(src, div_m1);
    return ((h < l) ? h : l) / 1000.0;
  endfunction

  static function logic [31:0] clk_word(int unsigned src, int unsigned div_m1, bit autogate,
                                        int unsigned hyst);
    return {8'd0, 8'(hyst), 7'd0, autogate, 4'(div_m1), 4'(src)};
  endfunction

  task set_clk(int unsigned c, int unsigned src, int unsigned div_m1, bit autogate,
               int unsigned hyst);
    env.wr(env.regs.clk_addr(c, CLK_CFG), clk_word(src, div_m1, autogate, hyst));
  endtask

  // Polls CLK_STATUS until the change is complete: change in flight low, source and ratio in
  // use as written. Returns the status word; fails after max_reads reads. With chk every poll is
  // also compared with the reference model (its window of the change, sources running).
  task wait_clk_cfg(int unsigned c, int unsigned src, int unsigned div_m1, output bit ok,
                    input int unsigned max_reads = 200, input bit chk = 1'b0);
    logic        [31:0] v;
    int unsigned        n;
    ok = 1'b0;
    n  = 0;
    do begin
      env.read(env.regs.clk_addr(c, CLK_STATUS), v, chk);
      ok = !v[2] && v[7:4] == 4'(src_eff(src)) && v[11:8] == 4'(div_m1);
      n++;
    end while (!ok && n < max_reads);
    check(ok, $sformatf(
          {
            "clock %0d: change to source %0d ratio %0d not complete ",
            "after %0d CLK_STATUS reads (status 0x%08h)"
          },
          c,
          src,
          div_m1 + 1,
          n,
          v
          ));
  endtask

  // ---- Sampling ---------------------------------------------------------------------------
  // One aon_clk cycle, sampled 1 ns after the rising edge: aon outputs have changed at the edge,
  // the models change their outputs at the falling edge.
  task tick();
    @(posedge env.pmu_vif.aon_clk);
    #(1ns);
  endtask

  task ticks(int unsigned n);
    repeat (n) tick();
  endtask

  // Time of the aon_clk rising edge at which a value first seen at this sample changed.
  function realtime edge_t();
    return $realtime - 1.0;
  endfunction

  // The gated clock has risen within one period (plus the tolerance) of now.
  function bit running(int unsigned c, realtime period_ns);
    return ($realtime - env.pmu_vif.gclk_rise_t[c]) <= period_ns + TOL_NS;
  endfunction

  // Measures n periods of gated clock c from edges: every period, high and low phase must equal
  // the expected values. Fails (and returns) after timeout_ns without an edge.
  task check_clk_shape(int unsigned c, int unsigned src, int unsigned div_m1, int unsigned n,
                       string what);
    realtime t_r0;
    realtime t_f;
    realtime t_r1;
    realtime exp_p;
    realtime exp_h;
    bit      timed_out;
    exp_p     = period_ps(src, div_m1) / 1000.0;
    exp_h     = high_ps(src, div_m1) / 1000.0;
    timed_out = 1'b0;
    // The inner fork is wrapped so that disable fork ends only the measurement and its limit
    fork
      begin : isolate
        fork
          begin : measure
            @(posedge env.pmu_vif.gclk[c]);
            t_r0 = $realtime;
            for (int unsigned i = 0; i < n; i++) begin
              @(negedge env.pmu_vif.gclk[c]);
              t_f = $realtime;
              @(posedge env.pmu_vif.gclk[c]);
              t_r1 = $realtime;
              check(
                  (t_r1 - t_r0) > exp_p - TOL_NS && (t_r1 - t_r0) < exp_p + TOL_NS &&
                    (t_f - t_r0) > exp_h - TOL_NS && (t_f - t_r0) < exp_h + TOL_NS,
                  $sformatf(
                  {
                    "%s: clock %0d period %.3f ns high %.3f ns, expected ",
                    "%.3f / %.3f (source %0d ratio %0d)"
                  },
                  what,
                  c,
                  t_r1 - t_r0,
                  t_f - t_r0,
                  exp_p,
                  exp_h,
                  src,
                  div_m1 + 1
                  ));
              t_r0 = t_r1;
            end
          end
          begin : limit
            #((n + 2) * exp_p * 1ns + 50ns);
            timed_out = 1'b1;
          end
        join_any
        disable fork;
      end
    join
    check(!timed_out, $sformatf(
          "%s: clock %0d does not toggle (source %0d ratio %0d)", what, c, src, div_m1 + 1));
  endtask

  // ---- Reset domain outputs ---------------------------------------------------------------
  function void clear_rst_rec();
    for (int r = 0; r < NUM_RST; r++) begin
      rst_n_rise[r] = 0;
      rst_n_fall[r] = 0;
      rst_rise_t[r] = -1.0;
      rst_fall_t[r] = -1.0;
    end
  endfunction

  // Records every edge of every reset domain output, with its exact time.
  task rst_recorder();
    logic [NUM_RST-1:0] prev;
    logic [NUM_RST-1:0] now;
    prev = env.pmu_vif.rst_n;
    forever begin
      @(env.pmu_vif.rst_n);
      now = env.pmu_vif.rst_n;
      if (trace) begin
        $display("%t CLKRST rst_no %b iso %b lgcpwrn %b clk QREQn %b QACCEPTn %b", $realtime, now,
                 env.pmu_vif.iso_en, env.pmu_vif.lgcpwrn, env.pmu_vif.clk_qreqn,
                 env.pmu_vif.clk_qacceptn);
      end
      for (int r = 0; r < NUM_RST; r++) begin
        if (now[r] === 1'b1 && prev[r] !== 1'b1) begin
          rst_n_rise[r]++;
          rst_rise_t[r] = $realtime;
        end
        if (now[r] === 1'b0 && prev[r] !== 1'b0) begin
          rst_n_fall[r]++;
          rst_fall_t[r] = $realtime;
        end
      end
      prev = now;
    end
  endtask

  task start_rst_recorder();
    fork
      rst_recorder();
    join_none
  endtask

  task set_stage(int unsigned r, int unsigned s, bit sw = 1'b0);
    stage[r]       = s;
    sw_asserted[r] = sw;
    env.wr(env.regs.rst_addr(r), {23'd0, sw, 5'd0, 3'(s)});
  endtask

  // Staged release rule (specification: reset controller): a reset domain releases only when
  // every reset domain of a lower stage that is not held has released. Checked on the edges
  // recorded since clear_rst_rec for the reset domains in may_release (the ones not held); every
  // one of those must have released exactly once, no other may have released.
  function void check_stage_order(bit may_release[NUM_RST], string what);
    for (int r = 0; r < NUM_RST; r++) begin
      if (!may_release[r]) begin
        check(rst_n_rise[r] == 0, $sformatf("%s: reset domain %0d (held) released", what, r));
        continue;
      end
      check(rst_n_rise[r] == 1, $sformatf(
            "%s: reset domain %0d released %0d times, expected once", what, r, rst_n_rise[r]));
      if (rst_n_rise[r] == 0) continue;
      for (int q = 0; q < NUM_RST; q++) begin
        if (!may_release[q] || stage[q] >= stage[r]) continue;
        check(rst_n_rise[q] > 0 && rst_rise_t[q] < rst_rise_t[r], $sformatf(
              {
                "%s: reset domain %0d (stage %0d) released at %.3f ns ",
                "before reset domain %0d (stage %0d, %s)"
              },
              what,
              r,
              stage[r],
              rst_rise_t[r],
              q,
              stage[q],
              rst_n_rise[q] > 0 ? $sformatf(
                  "released at %.3f ns", rst_rise_t[q]
              ) : "not released"
              ));
      end
    end
  endfunction

  // Waits until every reset domain in want is released (or timeout aon_clk cycles).
  task wait_released(bit want[NUM_RST], int unsigned timeout, string what);
    bit          ok;
    int unsigned n;
    n = 0;
    do begin
      tick();
      ok = 1'b1;
      for (int r = 0; r < NUM_RST; r++) if (want[r] && env.pmu_vif.rst_n[r] !== 1'b1) ok = 1'b0;
      n++;
    end while (!ok && n < timeout);
    for (int r = 0; r < NUM_RST; r++) begin
      check(!want[r] || env.pmu_vif.rst_n[r] === 1'b1, $sformatf(
            "%s: reset domain %0d not released after %0d cycles", what, r, timeout));
    end
  endtask

  // Reset domains of the power domains that are ON (the model's settled view) and not held by
  // software
  function void released_set(output bit s[NUM_RST]);
    for (int r = 0; r < NUM_RST; r++) s[r] = (env.mon.settled[rst_pd(r)] == 3) && !sw_asserted[r];
  endfunction

  task power(int unsigned d, int m);
    req(d, m);
    settle($sformatf("PD%0d to mode %0d", d, m));
    check(env.mon.settled[d] == m, $sformatf("PD%0d did not reach mode %0d", d, m));
  endtask
endclass
