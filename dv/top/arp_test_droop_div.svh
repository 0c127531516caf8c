// Droop during the DVFS controller's own divider change (specification: droop throttle, divider
// under the throttle; DVFS controller, frequency step; DVFS frequency-change measurement): every
// DVFS domain on its PLL, a table of one voltage code and one PLL setting (every step a divider
// step) with ratios 3, 8, 1 and 5 (no ratio twice another, so every period names its ratio; T(8)
// = 16 the cap), the other points ratio 12. The 12 ordered pairs of points 0 to 3 are walked as
// one circuit:
// - with the throttle enabled and idle, each change's frequency-change figure (the divider
//   command's edge to the later of the status at the target and every clock's first full period
//   at the new ratio) at most 16 aon_clk cycles on DVFS domain 0 (its PLL at 625 MHz, the
//   specification's setting; printed for the others), and the command's delay after the request;
// - then with a droop pulse per change rising at an offset of -4 to 16 aon_clk cycles plus a
//   random fraction from the divider command (before it, in the ratio's crossing, at the
//   boundary, at the acknowledge, after it), held until the domain settled and several periods
//   of T(N2) ran: the checks of the base on every clock of the domain; DVFS_STATUS with the
//   target point, busy low and THROTTLE high before the fall, THROTTLE low after the hold;
//   DVFS_DROOP_CNT and DVFS_EVT [2]; every status and event against the models;
// - the idle circuit again (the figure after throttles).
// DVFS domain 0 walks the droop circuit twice on Phone and three times on Bring-up, the other
// domains once. Budget: about 90 aon_clk cycles per droop change.
class arp_test_droop_div extends arp_test_droop_mix;
  int unsigned dly[NUM_DVFS];  // aon_clk cycles from the request's start to the divider command
  int probe[NUM_DVFS];  // the DVFS controller probe of each domain
  real worst_fig;
  real worst_off;
  real least_off;
  int unsigned n_before;
  int unsigned n_during;
  int unsigned n_after;

  function new(arp_env env, string name);
    super.new(env, name);
    worst_fig = 0.0;
    worst_off = -100.0;
    least_off = 100.0;
    n_before  = 0;
    n_during  = 0;
    n_after   = 0;
  endfunction

  virtual function int unsigned ratio(int unsigned k, int unsigned i);
    int unsigned r[4];
    r = '{3, 8, 1, 5};
    return (i < 4) ? r[i] : 12;
  endfunction

  // The probe whose divider command rose at the edge the clock controller saw domain k's
  function int probe_id(int unsigned k);
    for (int i = 0; i < arp_pdt_probe_pkg::n_dvfs_probe && i < arp_pdt_probe_pkg::MAXK; i++) begin
      realtime d;
      d = arp_pdt_probe_pkg::dv_div_rise_t[i] - arp_pdt_probe_pkg::div_req_rise_t[k];
      if (arp_pdt_probe_pkg::dv_div_rise_t[i] >= 0.0 && d > -1.0 && d < 1.0) return i;
    end
    return -1;
  endfunction

  // One change to point b with the throttle idle: the figure, and the command's delay
  task idle_change(int unsigned k, int unsigned a, int unsigned b);
    realtime     t0;
    realtime     t_cmd;
    realtime     t_end;
    real         cyc;
    int unsigned ps;
    string       what;
    ps   = src_period_ps(1 + dvfs_pll(k));
    what = $sformatf("DVFS %0d idle change %0d -> %0d", k, a, b);
    rec_start(ps);
    t0 = $realtime;
    dvfs_req(k, b);
    wait_dvfs(k, 2000, what);
    env.wait_cycles(20 + (3 * 16 * ps) / AON_PERIOD_PS);
    rec_on = 1'b0;
    t_cmd  = arp_pdt_probe_pkg::dv_div_rise_t[probe[k]];
    t_end  = arp_pdt_probe_pkg::dv_at_tgt_t[probe[k]];
    if (t_cmd < t0 || t_end < t_cmd) begin
      check(1'b0, $sformatf("%s: no divider command or end event seen", what));
      return;
    end
    if (dly[k] == 0 || int'((t_cmd - t0) / aon_ns) < dly[k]) dly[k] = int'((t_cmd - t0) / aon_ns);
    for (int c = 0; c < NUM_CLK; c++) begin
      bit found;
      if (!watched[c] || clk_dvfs(c) != int'(k)) continue;
      found = 1'b0;
      for (int j = 0; j + 1 < rises[c].size(); j++) begin
        if (rises[c][j] < t_cmd) continue;
        if (is_len(rises[c][j+1] - rises[c][j], ratio(k, b), ps)) begin
          found = 1'b1;
          if (rises[c][j+1] > t_end) t_end = rises[c][j+1];
          break;
        end
        if (!is_len(rises[c][j+1] - rises[c][j], ratio(k, a), ps)) begin
          check(1'b0, $sformatf(
                "%s: clock %0d period %.3f ns at %.3f ns with the throttle idle",
                what,
                c,
                rises[c][j+1] - rises[c][j],
                rises[c][j]
                ));
          break;
        end
      end
      check(found, $sformatf("%s: clock %0d never ran a period of ratio %0d", what, c, ratio(k, b)
            ));
    end
    cyc = (t_end - t_cmd) / aon_ns;
    if (k == 0) begin
      if (cyc > worst_fig) worst_fig = cyc;
      check(
          cyc <= 16.0, $sformatf(
          "%s: frequency change %.2f aon_clk cycles after the divider switch (limit 16)", what, cyc
          ));
    end else begin
      $display("DROOP DIV %s: %s %.2f aon_clk cycles (%0d ps source)", name, what, cyc, ps);
    end
  endtask

  // One change to point b with a droop pulse rising off cycles from the divider command
  task droop_change(int unsigned k, int unsigned a, int unsigned b, int off);
    realtime            t_up;
    realtime            t_dn;
    realtime            t_cmd;
    realtime            t_ack;
    int unsigned        ps;
    int unsigned        n2;
    int                 w;
    logic        [31:0] v;
    string              what;
    ps = src_period_ps(1 + dvfs_pll(k));
    n2 = ratio(k, b);
    what = $sformatf("DVFS %0d change %0d -> %0d, droop %0d cycles from the command", k, a, b, off);
    rec_start(ps);
    env.wait_cycles(4 + (3 * ratio(k, a) * ps) / AON_PERIOD_PS);
    t_up = -1.0;
    w    = int'(dly[k]) + off;
    fork
      begin
        if (w > 0) env.wait_cycles(w);
        frac();
        droop_up(k, t_up);
      end
    join_none
    dvfs_req(k, b);
    `ARP_WAIT_UNTIL(env.pmu_vif.droop[k] === 1'b1, 100, {what, ": the input raised"})
    wait_dvfs(k, 2000, what);
    env.wait_cycles(6 + ((8 + 4 * thr(n2)) * ps) / AON_PERIOD_PS);
    dvfs_st(k, v);
    check(v[3:0] == 4'(b) && !v[16] && v[DVFS_ST_THROTTLE], $sformatf(
          "%s: DVFS_STATUS 0x%08h with the input high (point %0d, busy low, THROTTLE expected)",
          what,
          v,
          b
          ));
    frac();
    droop_dn(k, t_dn);
    env.wait_cycles(HoldCycles + 10 + ((8 + 4 * thr(n2)) * ps) / AON_PERIOD_PS);
    rec_on = 1'b0;
    // Where the rise fell against the change (the hook's command and acknowledge)
    t_cmd  = arp_pdt_probe_pkg::div_req_rise_t[k];
    t_ack  = arp_pdt_probe_pkg::div_ack_rise_t[k];
    begin
      real o;
      o = (t_up - t_cmd) / aon_ns;
      if (o > worst_off) worst_off = o;
      if (o < least_off) least_off = o;
      if (t_up < t_cmd) n_before++;
      else if (t_up <= t_ack) n_during++;
      else n_after++;
    end
    analyse_all(k, t_up, t_dn, ratio(k, a), n2, 1'b1, what);
    check_thr_status(k, 1'b0, {what, ", after the hold"});
    check_cnt(k, what);
    chk.check_regs(what);
  endtask

  task pdt_body();
    int unsigned circ  [13];
    int          offs  [15];
    int unsigned n_off;
    circ                = '{0, 1, 0, 2, 0, 3, 1, 2, 1, 3, 2, 3, 0};
    offs                = '{-4, -2, -1, 0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 16};
    n_off               = 0;
    env.watchdog_cycles = 2000000;
    mix_setup(2, 2, 6);
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      dly[k]   = 0;
      probe[k] = -1;
      // A change that finds the probe
      dvfs_go(k, 1, $sformatf("DVFS %0d to point 1", k));
      probe[k] = probe_id(k);
      check(probe[k] >= 0, $sformatf("no DVFS controller probe matches domain %0d", k));
      if (probe[k] < 0) return;
      dvfs_go(k, 0, $sformatf("DVFS %0d to point 0", k));
    end
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      int unsigned laps;
      for (int s = 0; s + 1 < 13; s++) idle_change(k, circ[s], circ[s+1]);
      laps = (k > 0) ? 1 : (NUM_DVFS > 1) ? 2 : 3;
      for (int unsigned l = 0; l < laps; l++) begin
        for (int s = 0; s + 1 < 13; s++) begin
          droop_change(k, circ[s], circ[s+1], offs[n_off%15]);
          n_off++;
        end
      end
      for (int s = 0; s + 1 < 13; s++) idle_change(k, circ[s], circ[s+1]);
    end
    $display("DROOP DIV %s: frequency change with the throttle idle at most %.2f %s", name,
             worst_fig, "aon_clk cycles on DVFS domain 0 (limit 16)");
    $display("DROOP DIV %s: rises %.2f to %.2f cycles from the command: %0d before it, %s", name,
             least_off, worst_off, n_before, $sformatf("%0d up to its acknowledge, %0d after",
                                                       n_during, n_after));
    report();
  endtask
endclass
