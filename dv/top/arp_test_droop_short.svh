// Droop pulses shorter than the synchronizers' sampling (specification: droop throttle, hold: a
// pulse shorter than a synchronizer's sampling may be seen by neither synchronizer, by the aon one
// only, or by a generator's only; in every case the ratio changes only at an output period
// boundary): every clock of DVFS domain K on the reference clock at ratios 2, 5, 8 and 13, with
// 24 pulses each of 0.1 to 3.9 ns (under one source cycle and under one aon_clk cycle) at random
// phases, each followed by the hold and a few throttled periods. Checks: every high and low phase
// a whole phase of ratio N or T(N); after each pulse the clocks back at ratio N (their last
// periods); DVFS_DROOP_CNT never falls and grows by at most one per pulse; DVFS_STATUS [24] low
// after the hold. Then with DVFS_DROOP.EN clear, the input high for 40 aon_clk cycles at ratio 5:
// no period changes, the status, event and count stay. Cycle budget: about 40 aon_clk cycles per
// pulse, 96 pulses.
class arp_test_droop_short extends arp_test_droop_ratio;
  int unsigned n_seen;  // pulses that started a throttle (the count's increments)

  function new(arp_env env, string name);
    super.new(env, name);
    n_seen = 0;
  endfunction

  task short_pulse(int unsigned n);
    logic        [31:0] v;
    int unsigned        t;
    int unsigned        w;
    t = thr(n);
    foreach (clks[i]) begin
      rises[clks[i]].delete();
      falls[clks[i]].delete();
    end
    rec_on = 1'b1;
    env.wait_cycles(2 + (2 * n * REF_PERIOD_PS) / AON_PERIOD_PS);
    #($urandom_range(AON_PERIOD_PS - 1, 1) * 1ps);
    w                    = $urandom_range(REF_PERIOD_PS - 100, 100);
    env.pmu_vif.droop[K] = 1'b1;
    #(w * 1ps);
    env.pmu_vif.droop[K] = 1'b0;
    env.wait_cycles(HoldCycles + 10 + ((8 + 4 * t) * REF_PERIOD_PS) / AON_PERIOD_PS);
    rec_on = 1'b0;
    foreach (clks[i]) begin
      automatic int unsigned c = clks[i];
      automatic int          z = rises[c].size();
      if (!phases_ok(c, n, n)) continue;
      check(z >= 3 && near(rises[c][z-1] - rises[c][z-2], n) && near(
            rises[c][z-2] - rises[c][z-3], n), $sformatf(
            "clock %0d ratio %0d: not back at ratio %0d after a pulse of %0d ps", c, n, n, w));
    end
    dvfs_rd(DVFS_DROOP_CNT, v);
    check(v == n_seen || v == n_seen + 1, $sformatf(
          "DVFS_DROOP_CNT %0d after a pulse of %0d ps, %0d before", v, w, n_seen));
    if (v > n_seen) n_seen = v;
    dvfs_rd(DVFS_STATUS, v);
    check(!v[DVFS_ST_THROTTLE], $sformatf("DVFS_STATUS 0x%08h: THROTTLE high after the hold", v));
  endtask

  // With DVFS_DROOP.EN clear: the input high for 40 aon_clk cycles changes no period of ratio n,
  // leaves DVFS_STATUS [24] low, DVFS_EVT [2] clear and the count unchanged
  task disabled_pulse(int unsigned n);
    logic [31:0] v;
    set_ratio(n);
    env.wr(dvfs_reg(K, DVFS_EVT), 32'h1 << DVFS_EVT_THROTTLE);
    foreach (clks[i]) begin
      rises[clks[i]].delete();
      falls[clks[i]].delete();
    end
    rec_on               = 1'b1;
    env.pmu_vif.droop[K] = 1'b1;
    env.wait_cycles(20);
    dvfs_rd(DVFS_STATUS, v);
    check(!v[DVFS_ST_THROTTLE], $sformatf("EN clear: DVFS_STATUS 0x%08h, THROTTLE high", v));
    env.wait_cycles(20);
    env.pmu_vif.droop[K] = 1'b0;
    env.wait_cycles(HoldCycles + 10);
    rec_on = 1'b0;
    foreach (clks[i]) begin
      automatic int unsigned c = clks[i];
      for (int j = 0; j + 1 < rises[c].size(); j++) begin
        if (!near(rises[c][j+1] - rises[c][j], n)) begin
          check(1'b0, $sformatf(
                "EN clear: clock %0d period of %.3f source cycles at %t",
                c,
                (rises[c][j+1] - rises[c][j]) / tsrc,
                rises[c][j]
                ));
          break;
        end
      end
    end
    dvfs_rd(DVFS_DROOP_CNT, v);
    check(v == n_seen, $sformatf("EN clear: DVFS_DROOP_CNT %0d, %0d before", v, n_seen));
    dvfs_rd(DVFS_EVT, v);
    check(!v[DVFS_EVT_THROTTLE], $sformatf("EN clear: DVFS_EVT 0x%08h, THROTTLE set", v));
  endtask

  task body();
    int unsigned ns[4];
    ns   = '{2, 5, 8, 13};
    tsrc = REF_PERIOD_PS * 1ps;
    taon = AON_PERIOD_PS * 1ps;
    tol  = 1ps;
    setup_default();
    start_domain();
    foreach (ns[x]) begin
      set_ratio(ns[x]);
      for (int i = 0; i < 24; i++) short_pulse(ns[x]);
    end
    $display("DROOP %s: %0d of 96 short pulses started a throttle", name, n_seen);
    // Disabled: the input is ignored (no throttle, no count, status low)
    env.wr(dvfs_reg(K, DVFS_DROOP), 32'(HoldCycles) << DVFS_DROOP_HOLD_LSB);
    disabled_pulse(5);
    env.check_status();
  endtask
endclass
