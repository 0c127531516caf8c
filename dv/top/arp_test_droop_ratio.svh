// Droop throttle at every ratio and input phase (specification: droop throttle, divider under the
// throttle, hold, latency, registers): every clock of DVFS domain K on the reference clock at
// ratio N, N = 1 to 16, its power domains ON, DVFS_DROOP.EN set with HOLD = HoldCycles. Per ratio,
// max(N, 2) droop pulses whose rise falls j source cycles (j = 0 .. N - 1) plus a random fraction
// after an output rising edge, each held for several throttled periods. From every edge of every
// clock of the domain (recorded by the test) the test checks:
// - each high and each low phase is a whole phase of ratio N or of T(N) = min(2 N, 16) (phases
//   floor(N / 2) high and ceil(N / 2) low, half a source cycle for ratio 1; min(N, 8) each for
//   T(N)): no runt, no glitch;
// - the first output period of ratio T(N) starts within 4 source cycles plus one output period
//   (N source cycles) of the input's rise, and the periods then stay at T(N) while the input is
//   high (the specification's figure; the worst case is printed as DROOP LATENCY);
// - after the input falls the clocks return to ratio N no sooner than HOLD + 1 aon_clk cycles and
//   no later than HOLD + 6 aon_clk cycles plus 4 source cycles plus one throttled period (aon
//   synchronizer 2 to 3 cycles, hold HOLD + 1, two generator flops, a boundary), then stay;
// - at ratio 16 (T(16) = 16) the clocks never change; DVFS_STATUS [24] high while the input is
//   high (first pulse of each ratio) and low after the hold; DVFS_EVT [2] set and cleared by a
//   write of one; DVFS_DROOP_CNT counts every pulse.
// Each pulse, of several throttled periods and after the previous hold ended, is seen by both
// synchronizers and starts one throttle. Budget: about 60 aon_clk cycles a pulse, 136 pulses.
class arp_test_droop_ratio extends arp_test_base;
  localparam int unsigned K = 0;
  localparam int unsigned HoldCycles = 8;

  realtime tsrc;
  realtime taon;
  realtime tol;
  realtime rises[NUM_CLK][$];
  realtime falls[NUM_CLK][$];
  bit rec_on;
  int unsigned clks[$];
  int unsigned n_pulses;
  real worst_lat;  // source cycles from the input's rise to the first slowed period
  real worst_lat_over;  // the same minus one output period (N source cycles)
  int unsigned worst_n;
  real lat_n[17];  // worst of each ratio, source cycles (-1: none measured)

  function new(arp_env env, string name);
    super.new(env, name);
    skip_pll_bringup = 1'b1;
    rec_on           = 1'b0;
    n_pulses         = 0;
    worst_lat        = 0.0;
    worst_lat_over   = -100.0;
    worst_n          = 0;
    foreach (lat_n[i]) lat_n[i] = -1.0;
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

  function bit near(realtime a, real cycles);
    return (a - cycles * tsrc) < tol && (cycles * tsrc - a) < tol;
  endfunction

  // Every high and low phase of clock c recorded is a whole phase of ratio n, T(n), m or T(m);
  // returns 0 (reported) on the first that is not
  function bit phases_ok(int unsigned c, int unsigned n, int unsigned m);
    realtime     e     [$];
    bit          e_rise[$];
    int          ir;
    int          jf;
    int unsigned r     [4];
    r  = '{n, thr(n), m, thr(m)};
    // Merged edge list
    ir = 0;
    jf = 0;
    while (ir < rises[c].size() || jf < falls[c].size()) begin
      if (jf >= falls[c].size() || (ir < rises[c].size() && rises[c][ir] < falls[c][jf])) begin
        e.push_back(rises[c][ir]);
        e_rise.push_back(1'b1);
        ir++;
      end else begin
        e.push_back(falls[c][jf]);
        e_rise.push_back(1'b0);
        jf++;
      end
    end
    for (int i = 0; i + 1 < e.size(); i++) begin
      realtime ph;
      bit      ok;
      ph = e[i+1] - e[i];
      ok = 1'b0;
      foreach (r[x]) ok = ok || near(ph, e_rise[i] ? ph_hi(r[x]) : ph_lo(r[x]));
      if (!ok) begin
        check(1'b0, $sformatf(
              "clock %0d: %s phase of %.3f source cycles at %t (ratios %0d, %0d, %0d, %0d only)",
              c,
              e_rise[i] ? "high" : "low",
              ph / tsrc,
              e[i],
              r[0],
              r[1],
              r[2],
              r[3]
              ));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Checks the edges of clock c recorded around one pulse (input high from t_up to t_dn)
  function void analyse(int unsigned c, int unsigned n, realtime t_up, realtime t_dn);
    int unsigned t;
    int          j_slow;
    int          j_back;
    t = thr(n);
    if (!phases_ok(c, n, n)) return;
    if (t == n) begin
      for (int i = 0; i + 1 < rises[c].size(); i++) begin
        if (!near(rises[c][i+1] - rises[c][i], n)) begin
          check(1'b0, $sformatf(
                "clock %0d ratio 16: period of %.3f source cycles at %t",
                c,
                (rises[c][i+1] - rises[c][i]) / tsrc,
                rises[c][i]
                ));
          return;
        end
      end
      return;
    end
    // First slowed period after the rise, and the periods to the fall
    j_slow = -1;
    for (int i = 0; i + 1 < rises[c].size(); i++) begin
      if (rises[c][i] >= t_up && near(rises[c][i+1] - rises[c][i], t)) begin
        j_slow = i;
        break;
      end
    end
    if (j_slow < 0) begin
      check(1'b0, $sformatf(
            "clock %0d ratio %0d: no period of ratio %0d after the input rose", c, n, t));
      return;
    end
    begin
      real lat;
      lat = (rises[c][j_slow] - t_up) / tsrc;
      if (lat > worst_lat) worst_lat = lat;
      if (lat > lat_n[n]) lat_n[n] = lat;
      if (lat - n > worst_lat_over) begin
        worst_lat_over = lat - n;
        worst_n        = n;
      end
      check(lat <= 4.0 + n + tol / tsrc, $sformatf(
            "clock %0d ratio %0d: first slowed period %.3f source cycles after the rise (max %0d)",
            c,
            n,
            lat,
            4 + n
            ));
    end
    for (int i = j_slow; i + 1 < rises[c].size() && rises[c][i+1] <= t_dn; i++) begin
      if (!near(rises[c][i+1] - rises[c][i], t)) begin
        check(1'b0, $sformatf(
              "clock %0d ratio %0d: period of %.3f source cycles at %t with the input high",
              c,
              n,
              (rises[c][i+1] - rises[c][i]) / tsrc,
              rises[c][i]
              ));
        return;
      end
    end
    // Return to ratio N: the first rise after the fall from which every period is N
    j_back = -1;
    for (int i = int'(rises[c].size()) - 2; i >= 0; i--) begin
      if (!near(rises[c][i+1] - rises[c][i], n)) break;
      if (rises[c][i] >= t_dn) j_back = i;
    end
    if (j_back < 1 || !near(rises[c][j_back] - rises[c][j_back-1], t)) begin
      check(1'b0, $sformatf(
            "clock %0d ratio %0d: no return to ratio %0d after the input fell", c, n, n));
      return;
    end
    begin
      realtime back;
      realtime lo_b;
      realtime hi_b;
      back = rises[c][j_back] - t_dn;
      lo_b = (HoldCycles + 1) * taon;
      hi_b = (HoldCycles + 6) * taon + (4 + t) * tsrc;
      check(back >= lo_b && back <= hi_b + tol, $sformatf(
            "clock %0d ratio %0d: ratio %0d again %.1f aon_clk cycles after the fall (%0d to %.1f)",
            c,
            n,
            n,
            back / taon,
            HoldCycles + 1,
            hi_b / taon
            ));
    end
  endfunction

  task dvfs_rd(logic [7:0] off, output logic [31:0] v);
    env.read(dvfs_reg(K, off), v, 1'b0);
  endtask

  task set_ratio(int unsigned n);
    foreach (clks[i]) begin
      env.wr(env.regs.clk_addr(clks[i], CLK_CFG), 32'(n - 1) << CLK_CFG_DIV_LSB);
      // The run window of the pin monitor covers the throttled period
      env.mon.set_clk_period(clks[i], 16 * REF_PERIOD_PS);
    end
    env.wait_cycles(40);
  endtask

  // One pulse of the input, rising j source cycles and a random fraction after an output rise
  task pulse(int unsigned n, int unsigned j, bit rd_status);
    realtime            t_up;
    realtime            t_dn;
    logic        [31:0] v;
    int unsigned        t;
    t = thr(n);
    foreach (clks[i]) begin
      rises[clks[i]].delete();
      falls[clks[i]].delete();
    end
    rec_on = 1'b1;
    env.wait_cycles(2 + (2 * n * REF_PERIOD_PS) / AON_PERIOD_PS);
    @(posedge env.pmu_vif.gclk[clks[0]]);
    #(j * REF_PERIOD_PS * 1ps + $urandom_range(REF_PERIOD_PS - 1, 1) * 1ps);
    env.pmu_vif.droop[K] = 1'b1;
    t_up                 = $realtime;
    n_pulses++;
    env.wait_cycles(4 + ((8 + n + 4 * t) * REF_PERIOD_PS) / AON_PERIOD_PS);
    if (rd_status) begin
      dvfs_rd(DVFS_STATUS, v);
      check(v[DVFS_ST_THROTTLE], $sformatf(
            "ratio %0d: DVFS_STATUS 0x%08h, THROTTLE low with the input high", n, v));
    end
    #($urandom_range(AON_PERIOD_PS - 1, 1) * 1ps);
    env.pmu_vif.droop[K] = 1'b0;
    t_dn                 = $realtime;
    env.wait_cycles(HoldCycles + 10 + ((8 + 3 * t) * REF_PERIOD_PS) / AON_PERIOD_PS);
    rec_on = 1'b0;
    foreach (clks[i]) analyse(clks[i], n, t_up, t_dn);
  endtask

  // The clocks of DVFS domain K recorded by the watchers, their power domains ON, the throttle
  // enabled with HOLD = HoldCycles (DVFS_DROOP read at its reset value first)
  task start_domain();
    for (int c = 0; c < NUM_CLK; c++) if (clk_dvfs(c) == int'(K)) clks.push_back(c);
    foreach (clks[i]) begin
      automatic int unsigned c = clks[i];
      fork
        watch_rise(c);
        watch_fall(c);
      join_none
    end
    for (int d = 0; d < NUM_PD; d++) begin
      bit mine;
      mine = 1'b0;
      foreach (clks[i]) if (clk_pd(clks[i]) == d) mine = 1'b1;
      if (mine) req(d, MODE_ON);
    end
    settle("the power domains of the DVFS domain ON");
    env.rd(dvfs_reg(K, DVFS_DROOP));
    env.wr(dvfs_reg(K, DVFS_DROOP), (32'(HoldCycles) << DVFS_DROOP_HOLD_LSB) | 32'h1);
    env.rd(dvfs_reg(K, DVFS_DROOP));
  endtask

  task body();
    logic [31:0] v;
    tsrc = REF_PERIOD_PS * 1ps;
    taon = AON_PERIOD_PS * 1ps;
    tol  = 1ps;
    setup_default();
    start_domain();
    for (int unsigned n = 1; n <= 16; n++) begin
      set_ratio(n);
      for (int unsigned j = 0; j < ((n < 2) ? 2 : n); j++) pulse(n, j % n, j == 0);
      dvfs_rd(DVFS_STATUS, v);
      check(!v[DVFS_ST_THROTTLE], $sformatf(
            "ratio %0d: DVFS_STATUS 0x%08h, THROTTLE high after the hold", n, v));
      dvfs_rd(DVFS_DROOP_CNT, v);
      check(v == n_pulses, $sformatf("ratio %0d: DVFS_DROOP_CNT %0d, %0d pulses", n, v, n_pulses));
      dvfs_rd(DVFS_EVT, v);
      check(v[DVFS_EVT_THROTTLE], $sformatf("ratio %0d: DVFS_EVT 0x%08h, THROTTLE clear", n, v));
      env.wr(dvfs_reg(K, DVFS_EVT), 32'h1 << DVFS_EVT_THROTTLE);
      dvfs_rd(DVFS_EVT, v);
      check(!v[DVFS_EVT_THROTTLE], $sformatf("ratio %0d: DVFS_EVT 0x%08h after the clear", n, v));
    end
    $display("%s%s",
             $sformatf(
                 "DROOP LATENCY %s: first slowed period at most %.3f source cycles after the rise;",
                 name, worst_lat),
             $sformatf(" at most %.3f source cycles beyond one output period (ratio %0d); figure 4",
                       worst_lat_over, worst_n));
    for (int n = 1; n < 16; n++) begin
      $display("DROOP LATENCY %s ratio %0d: %.3f source cycles (at most %0d)", name, n, lat_n[n],
               4 + n);
    end
    $display("DROOP %s: %0d pulses on %0d clocks", name, n_pulses, clks.size());
    env.check_status();
  endtask
endclass
