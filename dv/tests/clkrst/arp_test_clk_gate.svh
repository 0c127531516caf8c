// Clock gate test (specification: clock controller and clock generator; target: a clock gate
// closes within four aon_clk cycles of the last QACCEPTn falling, output clock at or above
// aon_clk). Two domains ON; on one clock at a time, for every source and ratio whose output
// period is at most one aon_clk period and two clock-device latencies each: idle auto-gating with
// QACTIVE low. Checks: QREQn falls no earlier than the hysteresis after QACTIVE fell; the clock
// runs until QACCEPTn falls; no rising edge of gclk_o later than four aon_clk periods after
// QACCEPTn fell at the pin (the edge at which the registered gate enable falls still passes, and
// it is inside that window); the clock then stays stopped; CLK_STATUS shows the gate closed and
// QREQn low; QACTIVE high opens the gate before QREQn rises. Also: auto-gating disabled keeps the
// clock running with QACTIVE low; a QACTIVE low pulse shorter than the hysteresis stops nothing;
// a QDENY aborts the stop with the clock running, and the next stop waits a full hysteresis;
// every clock of a domain idle-gated reads PD_STATUS clock-gated idle.
class arp_test_clk_gate extends arp_clkrst_base;
  localparam int unsigned HYST = 6;

  bit          must_run   [NUM_CLK];  // the clock must keep toggling (checked every cycle)
  realtime     guard_per  [NUM_CLK];
  bit          guard_rep  [NUM_CLK];
  realtime     max_lat_ns;
  int unsigned n_meas;

  function new(arp_env env, string name);
    super.new(env, name);
    max_lat_ns = -1.0;
    n_meas     = 0;
    for (int c = 0; c < NUM_CLK; c++) begin
      must_run[c]  = 1'b0;
      guard_per[c] = 0.0;
      guard_rep[c] = 1'b0;
    end
  endfunction

  // Every aon_clk cycle: a clock that must run has risen within its period.
  task run_guard();
    forever begin
      tick();
      for (int c = 0; c < NUM_CLK; c++) begin
        if (!must_run[c]) begin
          guard_rep[c] = 1'b0;
        end else if (!running(c, guard_per[c]) && !guard_rep[c]) begin
          guard_rep[c] = 1'b1;
          check(1'b0, $sformatf(
                "clock %0d stopped at %.3f ns while it must run (last edge %.3f ns)",
                c,
                $realtime,
                env.pmu_vif.gclk_rise_t[c]
                ));
        end
      end
    end
  endtask

  // Waits until a clock Q-Channel pin (0 QREQn, 1 QACCEPTn, 2 QDENY) of clock c has the level,
  // at most timeout aon_clk cycles; t is the time it was seen (exact: event control).
  task wait_q(int unsigned which, int unsigned c, logic level, int unsigned timeout,
              output realtime t, output bit ok, input string what);
    bit hit;
    hit = 1'b0;
    fork
      begin : isolate
        fork
          begin
            case (which)
              0:       wait (env.pmu_vif.clk_qreqn[c] === level);
              1:       wait (env.pmu_vif.clk_qacceptn[c] === level);
              default: wait (env.pmu_vif.clk_qdeny[c] === level);
            endcase
            hit = 1'b1;
          end
          #(timeout * AON_NS * 1ns);
        join_any
        disable fork;
      end
    join
    t  = $realtime;
    ok = hit;
    check(ok, $sformatf("clock %0d: %s not seen within %0d aon_clk cycles", c, what, timeout));
  endtask

  task configure(int unsigned c, int unsigned src, int unsigned div_m1, bit autogate,
                 int unsigned hyst);
    bit                 ok;
    logic        [31:0] old_cfg;
    int unsigned        os;
    int unsigned        od;
    realtime            win;
    realtime            sw_win;
    // A source switch pauses the output clock: no running check of the test's own during the
    // change, and the environment's run window of this clock covers the pause while the change
    // is in flight (the current output period ends, the mux waits for the old source's enable to
    // fall in the old source's domain, then raises the new one in the new source's domain), as in
    // the change test
    must_run[c]                = 1'b0;
    env.drv.cdev[c].active_val = 1'b1;
    old_cfg                    = env.regs.get_rw(env.regs.clk_addr(c, CLK_CFG));
    os                         = old_cfg[3:0];
    od                         = old_cfg[7:4];
    win                        = env.mon.run_win[c];
    if (src_eff(os) != src_eff(src)) begin
      sw_win = (period_ps(os, od) + 3.0 * src_period_ps(src_eff(os)) + 3.0 * src_period_ps(
                src_eff(src)) + 2.0 * period_ps(src, div_m1) + AON_PERIOD_PS) / 1000.0;
      if (sw_win > win) env.mon.run_win[c] = sw_win;
    end
    set_clk(c, src, div_m1, autogate, hyst);
    wait_clk_cfg(c, src, div_m1, ok);
    // Back to the environment's own window: the slowest setting seen so far
    if ((2.0 * period_ps(src, div_m1) + AON_PERIOD_PS) / 1000.0 > win) begin
      win = (2.0 * period_ps(src, div_m1) + AON_PERIOD_PS) / 1000.0;
    end
    env.mon.run_win[c]            = win;
    // From here on the monitor holds this clock to its own setting's shorter phase
    env.pmu_vif.gclk_min_phase[c] = min_phase_ns(src, div_m1);
    guard_per[c]                  = period_ps(src, div_m1) / 1000.0;
    must_run[c]                   = 1'b1;
    ticks(4);
  endtask

  // From QACCEPTn falling at t0: waits, then measures the last rising edge of gclk_o.
  task measure_gate(int unsigned c, int unsigned src, int unsigned div_m1, int unsigned lat,
                    realtime t0, string what);
    realtime        t_last;
    realtime        lat_ns;
    logic    [31:0] v;
    must_run[c] = 1'b0;
    #((4.0 + 12.0) * AON_NS * 1ns);
    t_last = env.pmu_vif.gclk_rise_t[c];
    lat_ns = t_last - t0;
    ticks(10);
    check(env.pmu_vif.gclk_rise_t[c] == t_last, $sformatf(
          "%s: clock %0d toggles again after the gate closed", what, c));
    check(lat_ns <= 4.0 * AON_NS + TOL_NS, $sformatf(
          {
            "%s: clock %0d: rising edge %.3f ns after QACCEPTn ",
            "fell, limit %.3f ns (4 aon_clk cycles)"
          },
          what,
          c,
          lat_ns,
          4.0 * AON_NS
          ));
    $display("%s", $sformatf(
                       {"GATE LATENCY %s: clock %0d source %0d ratio %0d period %.3f ns ",
                        "device latency %0d: last ",
                        "rising edge %.3f ns = %.2f aon_clk cycles after QACCEPTn fell (limit 4)"},
                         what, c, src, div_m1 + 1, period_ps(src, div_m1) / 1000.0, lat, lat_ns,
                         lat_ns / AON_NS));
    if (lat_ns > max_lat_ns) max_lat_ns = lat_ns;
    n_meas++;
    env.read(env.regs.clk_addr(c, CLK_STATUS), v, 1'b0);
    check(!v[0] && !v[1], $sformatf(
          "%s: clock %0d CLK_STATUS 0x%08h, expected gate closed, QREQn low", what, c, v));
  endtask

  // QACTIVE high while idle-gated: the gate opens (an edge of gclk_o) before QREQn rises.
  task wake(int unsigned c, string what);
    realtime t_w;
    realtime t_r;
    realtime t_a;
    bit      ok;
    tick();
    env.drv.cdev[c].active_val = 1'b1;
    t_w = $realtime + AON_NS / 2.0;  // the model drives the pin at the next falling edge
    wait_q(0, c, 1'b1, 60, t_r, ok, "QREQn rise after QACTIVE rose");
    check(env.pmu_vif.gclk_rise_t[c] > t_w, $sformatf(
          {
            "%s: clock %0d QREQn rose at %.3f ns with the gate still ",
            "closed (last edge %.3f ns, wake %.3f ns)"
          },
          what,
          c,
          t_r,
          env.pmu_vif.gclk_rise_t[c],
          t_w
          ));
    wait_q(1, c, 1'b1, 60, t_a, ok, "QACCEPTn rise after the exit");
    must_run[c] = 1'b1;
    ticks(8);
  endtask

  task gate_once(int unsigned c, int unsigned src, int unsigned div_m1, int unsigned lat);
    realtime t_act;
    realtime t_q;
    realtime t0;
    bit      ok;
    string   what;
    what = $sformatf("auto-gate src %0d ratio %0d lat %0d", src, div_m1 + 1, lat);
    configure(c, src, div_m1, 1'b1, HYST);
    check(env.pmu_vif.clk_qreqn[c] === 1'b1, $sformatf("%s: clock %0d QREQn not high", what, c));
    env.drv.cdev[c].lat_min = lat;
    env.drv.cdev[c].lat_max = lat;
    tick();
    env.drv.cdev[c].active_val = 1'b0;
    t_act                      = $realtime + AON_NS / 2.0;
    wait_q(0, c, 1'b0, HYST + 40, t_q, ok, "QREQn fall after QACTIVE fell");
    if (!ok) return;
    check(t_q - t_act >= HYST * AON_NS - TOL_NS, $sformatf(
          {
            "%s: clock %0d QREQn fell %.3f ns after QACTIVE fell, ",
            "before the hysteresis of %0d cycles"
          },
          what,
          c,
          t_q - t_act,
          HYST
          ));
    wait_q(1, c, 1'b0, lat + 20, t0, ok, "QACCEPTn fall");
    if (!ok) return;
    check(t0 - env.pmu_vif.gclk_rise_t[c] <= guard_per[c] + TOL_NS, $sformatf(
          "%s: clock %0d stopped before QACCEPTn fell", what, c));
    measure_gate(c, src, div_m1, lat, t0, what);
    wake(c, what);
  endtask

  task no_autogate(int unsigned c);
    configure(c, 0, 0, 1'b0, HYST);
    tick();
    env.drv.cdev[c].active_val = 1'b0;
    for (int i = 0; i < 4 * HYST + 60; i++) begin
      tick();
      check(env.pmu_vif.clk_qreqn[c] === 1'b1, $sformatf(
            "auto-gating disabled: clock %0d QREQn fell with QACTIVE low", c));
      if (env.pmu_vif.clk_qreqn[c] !== 1'b1) break;
    end
    env.drv.cdev[c].active_val = 1'b1;
    ticks(4);
  endtask

  task short_idle(int unsigned c);
    int unsigned h;
    h = 4 * HYST;
    configure(c, 0, 0, 1'b1, h);
    tick();
    env.drv.cdev[c].active_val = 1'b0;
    ticks(h - 8);
    env.drv.cdev[c].active_val = 1'b1;
    for (int i = 0; i < 2 * h; i++) begin
      tick();
      check(env.pmu_vif.clk_qreqn[c] === 1'b1, $sformatf(
            "QACTIVE low %0d cycles, hysteresis %0d: clock %0d QREQn fell", h - 8, h, c));
      if (env.pmu_vif.clk_qreqn[c] !== 1'b1) break;
    end
  endtask

  task deny_once(int unsigned c, int unsigned src, int unsigned div_m1);
    realtime t;
    realtime t_d;
    realtime t_q2;
    bit      ok;
    string   what;
    what = $sformatf("deny src %0d ratio %0d", src, div_m1 + 1);
    configure(c, src, div_m1, 1'b1, HYST);
    env.drv.cdev[c].lat_min    = 2;
    env.drv.cdev[c].lat_max    = 2;
    env.drv.cdev[c].force_next = 1;
    tick();
    env.drv.cdev[c].active_val = 1'b0;
    wait_q(0, c, 1'b0, HYST + 40, t, ok, "QREQn fall (denied entry)");
    if (!ok) return;
    wait_q(2, c, 1'b1, 40, t_d, ok, "QDENY rise");
    if (!ok) return;
    wait_q(0, c, 1'b1, 40, t, ok, "QREQn rise after QDENY");
    wait_q(2, c, 1'b0, 40, t, ok, "QDENY fall");
    check(env.pmu_vif.clk_qacceptn[c] === 1'b1, $sformatf(
          "%s: clock %0d QACCEPTn low after a deny", what, c));
    // QACTIVE is still low: the next stop comes one full hysteresis after the deny at the
    // earliest, and this one is accepted
    wait_q(0, c, 1'b0, HYST + 60, t_q2, ok, "QREQn fall (retry after the deny)");
    if (!ok) return;
    check(t_q2 - t_d >= HYST * AON_NS - TOL_NS, $sformatf(
          "%s: clock %0d retried %.3f ns after QDENY, before a new hysteresis of %0d cycles",
          what,
          c,
          t_q2 - t_d,
          HYST
          ));
    wait_q(1, c, 1'b0, 40, t, ok, "QACCEPTn fall (retry)");
    if (!ok) return;
    measure_gate(c, src, div_m1, 2, t, what);
    wake(c, what);
  endtask

  // Every clock of domain d idle-gated: PD_STATUS clock-gated idle; then awake again.
  task domain_idle(int unsigned d);
    int unsigned        cl [$];
    logic        [31:0] v;
    bit                 ok;
    realtime            t;
    dom_clocks(d, cl);
    foreach (cl[i]) configure(cl[i], 0, 0, 1'b1, HYST);
    tick();
    foreach (cl[i]) begin
      env.drv.cdev[cl[i]].active_val = 1'b0;
      must_run[cl[i]]                = 1'b0;
    end
    foreach (cl[i]) wait_q(1, cl[i], 1'b0, HYST + 60, t, ok, "QACCEPTn fall (domain idle)");
    ticks(20);
    env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
    check(v[12], $sformatf(
          "PD%0d: every clock idle-gated, PD_STATUS 0x%08h without clock-gated idle", d, v));
    check(v[1:0] == 2'd3, $sformatf("PD%0d: idle-gated domain reads mode %0d, not ON", d, v[1:0]));
    foreach (cl[i]) wake(cl[i], "domain idle");
    ticks(10);
    env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
    check(!v[12], $sformatf("PD%0d: clocks awake, PD_STATUS 0x%08h still clock-gated idle", d, v));
  endtask

  task body();
    int unsigned doms   [$];
    int unsigned cl     [2] [$];
    int unsigned cfg_src[$];
    int unsigned cfg_div[$];
    int unsigned k;
    env.watchdog_cycles = 80000;
    setup_default();
    fork
      run_guard();
    join_none
    // One domain outside every DVFS domain and one inside (the register drives every clock
    // until the DVFS controller is built; gating does not depend on it)
    if (NUM_PD > 8) doms = '{10, 3};
    else doms = '{2, 0};
    for (int i = 0; i < 2; i++) begin
      int unsigned q[$];
      dom_clocks(doms[i], q);
      cl[i] = q;
      power(doms[i], 3);
    end
    // Every source and ratio with an output period of at most one aon_clk period
    for (int unsigned s = 0; s <= NUM_PLL; s++) begin
      for (int unsigned m = 0; m < 16; m++) begin
        if (period_ps(s, m) <= AON_PERIOD_PS) begin
          cfg_src.push_back(s);
          cfg_div.push_back(m);
        end
      end
    end
    k = 0;
    foreach (cfg_src[i]) begin
      for (int rep = 0; rep < 2; rep++) begin
        int unsigned dd;
        int unsigned c;
        dd = k % 2;
        c  = cl[dd][(k/2)%cl[dd].size()];
        gate_once(c, cfg_src[i], cfg_div[i], (i + 2 * rep) % 4);
        k++;
      end
    end
    no_autogate(cl[0][0]);
    short_idle(cl[0][0]);
    deny_once(cl[0][0], cfg_src[0], cfg_div[0]);
    deny_once(cl[1][cl[1].size()-1], cfg_src[cfg_src.size()-1], cfg_div[cfg_div.size()-1]);
    domain_idle(doms[0]);
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < cl[i].size(); j++) must_run[cl[i][j]] = 1'b0;
      power(doms[i], 0);
    end
    check(n_meas == 2 * cfg_src.size() + 2, $sformatf(
          "%0d gate latency measurements, expected %0d", n_meas, 2 * cfg_src.size() + 2));
    $display(
        "GATE LATENCY SUMMARY %s: %0d measurements, worst %.3f ns = %.2f aon_clk cycles (limit 4)",
        name, n_meas, max_lat_ns, max_lat_ns / AON_NS);
  endtask
endclass
