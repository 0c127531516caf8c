// Clock-gate latency over the divided settings (specification: clock generator gate, "a clock gate
// closes within 4 aon_clk cycles of the last QACCEPTn falling at the pin", met "on sources of 200
// MHz and faster" whatever the ratio; on a slower source "the limit is 4 source cycles"). One clock
// outside every DVFS domain, its domain ON, idle auto-gating on (hysteresis 2); the device model
// lowers QACTIVE, the channel lowers QREQn, the device lowers QACCEPTn 0 to 3 aon_clk cycles later;
// activity returns once the gate has closed. Settings: PLL 0 at ratios 1 to 16; the reference clock
// at ratios 1 to 16 when it runs at or above aon_clk, at ratios 1 and 2 when it is slower
// (+REF_PS=52084, the 19.2 MHz reference). Per sample, from QACCEPTn's fall at the pin: the last
// rising edge of gclk_o after it (lower bound of the gate closing, checked) and that edge plus one
// output period (the first suppressed edge, the upper bound, printed), in aon_clk cycles; the clock
// must have stopped. A setting passes when every sample's last edge is within its limit
// (gate_limit): the target of four aon_clk cycles on a source of 200 MHz or faster, four source
// cycles on a slower one (the specification's limit where it states the target missed). Prints per
// setting the worst sample, the limit applied and, for a slower source, that the target is missed
// there.
class arp_test_clkgate_lat extends arp_test_base;
  localparam int unsigned Samples = 6;
  localparam real Target = 4.0;  // aon_clk cycles

  int unsigned c;
  realtime     t_acc_fall;
  int unsigned n_set;
  int unsigned n_miss;
  real         worst_all;

  function new(arp_env env);
    super.new(env, "clkgate_lat");
    n_set     = 0;
    n_miss    = 0;
    worst_all = 0.0;
  endfunction

  // Limit on the last passing edge, in aon_clk cycles, for source period src_ps at any ratio:
  // the target on a source of 200 MHz or faster, else four source cycles
  function real gate_limit(int unsigned src_ps);
    if (src_ps <= AON_PERIOD_PS) return Target;
    return Target * src_ps / AON_PERIOD_PS;
  endfunction

  // QACCEPTn's falling edge at the pin of the clock under test
  task acc_watch();
    forever begin
      @(negedge env.pmu_vif.clk_qacceptn[c]);
      t_acc_fall = $realtime;
    end
  endtask

  task set_cfg(int unsigned src, int unsigned div_m1, bit autogate);
    logic        [31:0] v;
    int unsigned        n;
    env.wr(env.regs.clk_addr(c, CLK_CFG), {8'd0, 8'd2, 7'd0, autogate, 4'(div_m1), 4'(src)});
    n = 0;
    do begin
      env.read(env.regs.clk_addr(c, CLK_STATUS), v, 1'b0);
      n++;
    end while ((v[2] || v[7:4] != src[3:0] || v[11:8] != div_m1[3:0]) && n < 200);
    check(!v[2] && v[7:4] == src[3:0] && v[11:8] == div_m1[3:0], $sformatf(
          "clock %0d: source %0d ratio %0d not in use (CLK_STATUS 0x%08h)", c, src, div_m1 + 1, v));
  endtask

  // One setting: Samples idle stops, each measured
  task setting(int unsigned src, int unsigned div_m1);
    realtime     per;
    real         lim;
    int unsigned old_m1;  // ratio minus one of the setting before this one
    real         worst_lo;
    real         worst_hi;
    string       what;
    string       verdict;
    string       note;
    per = src_period_ps(src) * (div_m1 + 1) / 1000.0;
    lim = gate_limit(src_period_ps(src));
    what = $sformatf(
        "clock %0d source %0d (%.1f MHz) ratio %0d (output %.2f MHz)",
        c,
        src,
        1.0e6 / src_period_ps(
            src
        ),
        div_m1 + 1,
        1000.0 / per
    );
    // During the change (a switch pauses the clock for a few periods of the old and the new
    // source) the run window covers the old and the new setting and the switch; then the new
    // setting's window
    env.mon.run_win[c] = env.mon.run_win[c] + (2.0 * src_period_ps(src) * (div_m1 + 1) + 10.0 *
                                               (REF_PERIOD_PS + src_period_ps(src))) / 1000.0;
    env.pmu_vif.gclk_min_phase[c] = 0.0;
    old_m1 = (env.regs.get_rw(env.regs.clk_addr(c, CLK_CFG)) >> 4) & 32'hf;
    set_cfg(src, div_m1, 1'b0);
    // Between ratio 1 and a divided ratio the last phase of the old setting may still run when
    // CLK_STATUS shows the change complete (clock generator, ratio-change rule): to ratio 1 the
    // ratio is taken at the edge that starts the old period's last low cycle and the first ratio
    // 1 pulse starts at the next edge; from ratio 1 it is taken at an edge whose bypass period
    // then ends whole, its low half lasting to the next edge, the first divided boundary. Either
    // way a rising edge of the new source ends that phase one source cycle after the edge that
    // took the ratio, which came before the read: the run window and the shortest phase of the
    // change hold until a rising edge comes after the read, for one source cycle at most.
    if ((div_m1 == 0) != (old_m1 == 0)) begin
      realtime t_done;
      realtime t_end;
      t_done = $realtime;
      t_end  = t_done + src_period_ps(src) / 1000.0;
      while (env.pmu_vif.gclk_rise_t[c] <= t_done && $realtime < t_end) env.wait_cycles(1);
    end
    env.mon.set_clk_period(c, src_period_ps(src) * (div_m1 + 1));
    env.pmu_vif.gclk_min_phase[c] = ((div_m1 == 0) ? src_period_ps(src) / 2 :
                                     src_period_ps(src) * ((div_m1 + 1) / 2)) / 1000.0;
    worst_lo = 0.0;
    worst_hi = 0.0;
    for (int k = 0; k < Samples; k++) begin
      realtime tr;
      real     lo;
      real     hi;
      t_acc_fall                 = -1.0;
      env.drv.cdev[c].active_val = 1'b0;
      if (k == 0) set_cfg(src, div_m1, 1'b1);
      `ARP_WAIT_UNTIL(t_acc_fall >= 0.0, 2000, $sformatf("%s: QACCEPTn fall", what))
      // The gate closes within a few output periods at most: wait well past that
      env.wait_cycles(40 + 8 * int'(per * 1000.0 / AON_PERIOD_PS));
      tr = env.pmu_vif.gclk_rise_t[c];
      lo = (tr - t_acc_fall) / (AON_PERIOD_PS / 1000.0);
      hi = (tr + per - t_acc_fall) / (AON_PERIOD_PS / 1000.0);
      if (lo < 0.0) lo = 0.0;
      if (lo > worst_lo) worst_lo = lo;
      if (hi > worst_hi) worst_hi = hi;
      check($realtime - tr > 2.0 * per, $sformatf("%s: still running with the gate armed", what));
      env.drv.cdev[c].active_val = 1'b1;
      `ARP_WAIT_UNTIL(env.pmu_vif.clk_qreqn[c] && env.pmu_vif.clk_qacceptn[c], 2000, $sformatf(
                      "%s: back in RUN", what))
      env.wait_cycles(10 + 2 * int'(per * 1000.0 / AON_PERIOD_PS));
      check(env.mon.c_run[c], $sformatf("%s: not running after auto-gating ended", what));
      env.wait_cycles($urandom_range(7, 0));
    end
    set_cfg(src, div_m1, 1'b0);
    n_set++;
    if (worst_lo > worst_all) worst_all = worst_lo;
    verdict = (worst_lo > lim) ? "MISS" : "ok";
    note    = "";
    if (lim > Target) begin
      note = {
        " (a source below 200 MHz: the specification's limit of 4 source cycles, the target",
        " of 4 aon_clk cycles missed)"
      };
    end
    $display("%s",
             $sformatf(
                 {"GATE LAT %s: last edge after QACCEPTn fell at most %.2f aon_clk cycles (first ",
                  "suppressed edge at most %.2f; %0d samples); limit %.2f: %s%s"}, what, worst_lo,
                   worst_hi, Samples, lim, verdict, note));
    if (worst_lo > lim) n_miss++;
    check(worst_lo <= lim, $sformatf(
          "%s: a rising edge passed %.2f aon_clk cycles after QACCEPTn fell (limit %.2f)",
          what,
          worst_lo,
          lim
          ));
  endtask

  task body();
    int unsigned d;
    int unsigned ref_max;
    env.watchdog_cycles = 2000000;
    c                   = NUM_CLK;
    for (int unsigned k = 0; k < NUM_CLK && c == NUM_CLK; k++) if (clk_dvfs(k) < 0) c = k;
    check(c < NUM_CLK, "no clock outside every DVFS domain");
    if (c >= NUM_CLK) return;
    d = clk_pd(c);
    setup_default();
    env.drv.set_clk_behaviour(0, 0, 3, 1'b0);
    req(d, 3);
    settle($sformatf("PD%0d ON", d));
    fork
      acc_watch();
    join_none
    for (int unsigned m = 0; m < 16; m++) setting(1, m);
    ref_max = (REF_PERIOD_PS > AON_PERIOD_PS) ? 1 : 15;
    for (int unsigned m = 0; m <= ref_max; m++) setting(0, m);
    $display("GATE LAT: %0d settings, %0d beyond their limit; worst last edge %.2f aon_clk cycles",
             n_set, n_miss, worst_all);
    req(d, 0);
    settle($sformatf("PD%0d OFF", d));
  endtask
endclass
