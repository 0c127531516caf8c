// Droop during a voltage step of a DVFS transition (specification: droop throttle; DVFS
// controller, steps: voltage before frequency going up, frequency before voltage going down,
// regulator handshake and settle): every DVFS domain on its PLL, points 0 to 3 with voltage codes
// 0x40, 0x50, 0x60, 0x70 and ratios 8, 5, 3, 1 (one PLL setting), the regulator answering after
// 8 to 16 cycles and 30 settle cycles. Moves 0 -> 1 -> 3 -> 2 -> 0 -> 2 -> 3 -> 1 -> 0, each with a
// droop pulse rising 0, 4, 10, 20 or 35 aon_clk cycles plus a random fraction after the
// regulator request of the move's voltage step rises at the pin (up: before the divider step;
// down: after it):
// - held: until the domain settled and several periods of T(N2) ran (up: the divider step comes
//   under the throttle);
// - short (every other up move, rising 0 or 4 cycles after the request): falling 12 cycles
//   after the rise, inside the voltage step.
// Checks: those of the base on every clock of the domain (T(N1) in the voltage step going up,
// T(N2) going down); DVFS_STATUS with busy and THROTTLE high while the voltage step runs, the
// target point with busy low and THROTTLE high at the end of a held pulse, THROTTLE low after
// the hold; DVFS_DROOP_CNT, DVFS_EVT [2]; every status and event against the models (the voltage
// code at the pins, the step order). Budget: about 200 aon_clk cycles per move.
class arp_test_droop_vstep extends arp_test_droop_mix;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  virtual function int unsigned ratio(int unsigned k, int unsigned i);
    int unsigned r[4];
    r = '{8, 5, 3, 1};
    return (i < 4) ? r[i] : 1;
  endfunction

  virtual function logic [7:0] vcode(int unsigned k, int unsigned i);
    return (i < 4) ? 8'(8'h40 + 8'h10 * i) : 8'h70;
  endfunction

  task move(int unsigned k, int unsigned a, int unsigned b, int unsigned off, bit short_p);
    realtime            t_up;
    realtime            t_dn;
    int unsigned        ps;
    int unsigned        n2;
    logic        [31:0] v;
    string              what;
    ps = src_period_ps(1 + dvfs_pll(k));
    n2 = ratio(k, b);
    what =
        $sformatf("DVFS %0d move %0d -> %0d, droop %0d cycles into the voltage step", k, a, b, off);
    if (short_p) what = {what, " (short)"};
    rec_start(ps);
    env.wait_cycles(4 + (3 * ratio(k, a) * ps) / AON_PERIOD_PS);
    dvfs_req(k, b);
    `ARP_WAIT_UNTIL(env.pmu_vif.vreg_req[k] === 1'b1, 400, {what, ": the regulator request"})
    if (off > 0) env.wait_cycles(off);
    frac();
    droop_up(k, t_up);
    env.wait_cycles(3);
    if (short_p) begin
      env.wait_cycles(9);
      frac();
      droop_dn(k, t_dn);
      check(!chk.dvfs.settled(k) && arp_pdt_probe_pkg::div_req[k] !== 1'b1, {
            what, ": the pulse did not end in the voltage step (test error)"});
      wait_dvfs(k, 2000, what);
    end else begin
      // In the voltage step: busy and THROTTLE
      if (!chk.dvfs.settled(k) && env.pmu_vif.vreg_req[k] === 1'b1) begin
        dvfs_st(k, v);
        check(v[16] && v[DVFS_ST_THROTTLE], $sformatf(
              "%s: DVFS_STATUS 0x%08h in the voltage step (busy and THROTTLE expected)", what, v));
      end
      wait_dvfs(k, 2000, what);
      env.wait_cycles(6 + ((8 + 4 * thr(n2)) * ps) / AON_PERIOD_PS);
      dvfs_st(k, v);
      check(v[3:0] == 4'(b) && v[7:4] == 4'(b) && !v[16] && v[DVFS_ST_THROTTLE], $sformatf(
            "%s: DVFS_STATUS 0x%08h with the input high (point %0d, busy low, THROTTLE)", what, v, b
            ));
      frac();
      droop_dn(k, t_dn);
    end
    env.wait_cycles(HoldCycles + 10 + ((8 + 4 * thr(n2)) * ps) / AON_PERIOD_PS);
    rec_on = 1'b0;
    analyse_all(k, t_up, t_dn, ratio(k, a), n2, !short_p, what);
    check_thr_status(k, 1'b0, {what, ", after the hold"});
    check_cnt(k, what);
    chk.check_regs(what);
  endtask

  task pdt_body();
    int unsigned seq [9];
    int unsigned offs[5];
    int unsigned n;
    seq                 = '{0, 1, 3, 2, 0, 2, 3, 1, 0};
    offs                = '{0, 4, 10, 20, 35};
    n                   = 0;
    env.watchdog_cycles = 2000000;
    mix_setup(30, 8, 16);
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      for (int s = 0; s + 1 < 9; s++) begin
        bit up;
        up = seq[s+1] > seq[s];
        if (up && s % 4 == 0) move(k, seq[s], seq[s+1], offs[s/4], 1'b1);
        else move(k, seq[s], seq[s+1], offs[n%5], 1'b0);
        n++;
      end
    end
    report();
  endtask
endclass
