// A critical thermal trip in the middle of a voltage raise, started by a sensor's critical
// average (a corner case of the requirements; specification: thermal manager, levels and
// emergency sequence; DVFS controller, steps): DVFS domain 0 raises its voltage with a slow
// regulator; while the request is high, sensor 0's temperature goes above its critical
// threshold and its next average (2^0 samples, period 32) is critical, which starts the
// emergency. The raise completes its four-phase handshake (never withdrawn), then the domain
// goes to point 0, frequency first then voltage; no clock ever runs faster than the rail on the
// pins allows (the checker); the masked power domains of the DVFS domain go OFF only after that,
// then the trip. TH_STATUS shows the sensor that reached critical and a start not by TH_TRIG;
// TH_EVT1 the critical event and every step event; IRQ_RAW THERM_CRIT. A queue write after the
// trip is dropped.
class arp_test_emerg_vraise_sensor extends arp_pdt_base;
  localparam int unsigned CRIT = 900;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned        n;
    int unsigned        hi;
    string              got;
    logic        [31:0] v;
    bit                 in_flight;
    hi = NUM_OPP - 1;
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10, 4, 4000, 200, 240);
    // Every sensor sampled every 32 cycles, no averaging, well below every threshold
    therm_setup(all_sensors(), 0, 32, 0, 300, 700, 800, CRIT);
    wait_avgs(0, 2, 400, "sensor 0 sampling");
    dvfs_go(0, 1, "point 1");
    void'(steps(0));
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_MASK), 32'h3);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_TIMING), {16'd40, 16'd0});
    dvfs_req(0, hi);
    n = 0;
    while (env.pmu_vif.vreg_req[0] !== 1'b1 && n < 1000) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.pmu_vif.vreg_req[0] === 1'b1, "the raise did not start (test error)");
    // Sensor 0 critical from its next sample
    env.drv.ts[0].set_temp(CRIT + 40);
    n = 0;
    while (chk.therm.step == 0 && n < 200) begin
      env.wait_cycles(1);
      n++;
    end
    in_flight = env.pmu_vif.vreg_req[0] === 1'b1 && env.pmu_vif.vreg_ack[0] !== 1'b1;
    check(chk.therm.step != 0, "no critical average within 200 cycles (test error)");
    check(in_flight, "the raise is not in flight when the critical average starts the emergency");
    if (in_flight && chk.dvfs.st[0] == arp_dvfs_ref::S_VREG &&
        chk.dvfs.kind[0] == arp_dvfs_ref::K_VUP) begin
      env.cov.hit_corner(3);
    end
    n = 0;
    while (env.pmu_vif.thermtrip !== 1'b1 && n < 20000) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.pmu_vif.thermtrip === 1'b1, "thermtrip_o did not rise");
    got = steps(0);
    check(got == $sformatf("V%0d F0 V0", hi), $sformatf(
          "DVFS 0 steps '%s' from the raise to the trip, expected 'V%0d F0 V0'", got, hi));
    chk.urd(chk.regs.th_addr(arp_pdt_regs::TH_STATUS), v);
    check(v[16] && !v[11] && !v[10] && v[9:8] == 2'd3, $sformatf(
          "TH_STATUS 0x%08h: expected sensor 0 critical, step 3, not by TH_TRIG or timeout", v));
    chk.urd(chk.regs.th_addr(arp_pdt_regs::TH_EVT1), v);
    check(v[0] && v[16] && v[17] && v[18] && v[19], $sformatf(
          "TH_EVT1 0x%08h: expected critical 0 and every step event", v));
    env.read(REG_IRQ_RAW, v, 1'b0);
    check(v[10], $sformatf("IRQ_RAW 0x%08h: THERM_CRIT not set", v));
    chk.check_regs("tripped", 1'b0);
    trip_queue_write(0, 3, "masked domain requested ON after the trip");
    settle("after the trip");
    $display("PDT FREEZE %s: %0d cycles checked after the trip, in progress at the trip:%s", name,
             chk.frz.n_checked, chk.frz.at_trip_text());
  endtask
endclass
