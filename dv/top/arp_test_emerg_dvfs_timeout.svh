// The trip timeout expiring in emergency step 1 (specification: thermal manager, emergency
// sequence, timeout; thermal manager microarchitecture, emergency sequencer): DVFS domain 0
// raises its voltage with a regulator that answers only after the trip timeout, and no regulator
// timeout, so it does not reach point 0 in time (a raise in flight completes its handshake
// first). The emergency
// (TH_TRIG) waits in step 1; 16 x the trip timeout after the start thermtrip_o rises, TH_STATUS
// shows step 3, tripped by timeout and started by TH_TRIG, TH_EVT1 the start and the trip but no
// step 1 or step 2 completion. No OFF request was raised (an OFF request only follows a
// completed step 1): the masked domains stay ON, with their effective target ON, and nothing
// starts at the pins after the trip (the freeze check). Then the regulator answers: the raise
// completes, and the domain still goes to point 0, frequency first (the emergency stays).
class arp_test_emerg_dvfs_timeout extends arp_pdt_base;
  localparam int unsigned TRIP_TO = 40;  // units of 16 cycles

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned        n;
    int unsigned        dm;
    logic        [31:0] v;
    logic        [31:0] mask;
    string              got;
    longint             t_trip;
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10);
    dvfs_go(0, 1, "point 1");
    void'(steps(0));
    // Masked: the power domains of DVFS domain 0 and one more domain, all ON
    dm = NUM_PD - 1;
    req(dm, 3);
    settle("masked domain ON");
    mask = 32'h3 | (32'h1 << dm);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_MASK), mask);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_TIMING), {16'd16, 16'(TRIP_TO)});
    // A raise acknowledged only after the trip timeout, no regulator timeout
    dvfs_timing(0, 4, 0);
    env.drv.vreg[0].ack_min = 16 * TRIP_TO + 400;
    env.drv.vreg[0].ack_max = 16 * TRIP_TO + 400;
    dvfs_req(0, 2);
    n = 0;
    while (env.pmu_vif.vreg_req[0] !== 1'b1 && n < 1000) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.pmu_vif.vreg_req[0] === 1'b1, "the raise did not start (test error)");
    env.wait_cycles(20);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_TRIG), arp_pdt_regs::TH_TRIG_KEY);
    chk.therm.start_emergency(1'b1);
    n = 0;
    while (env.pmu_vif.thermtrip !== 1'b1 && n < 16 * TRIP_TO + 500) begin
      env.wait_cycles(1);
      n++;
    end
    t_trip = chk.t;
    check(env.pmu_vif.thermtrip === 1'b1, "thermtrip_o did not rise at the trip timeout");
    check(
        t_trip - chk.therm.t_start >= 16 * TRIP_TO - 20 &&
              t_trip - chk.therm.t_start <= 16 * TRIP_TO + 20,
        $sformatf(
        "trip %0d cycles after the start, expected 16 x %0d = %0d",
        t_trip - chk.therm.t_start,
        TRIP_TO,
        16 * TRIP_TO
        ));
    check(env.pmu_vif.vreg_req[0] === 1'b1 && env.pmu_vif.vreg_ack[0] !== 1'b1,
          "the raise is no longer in flight at the trip (test error)");
    chk.urd(chk.regs.th_addr(arp_pdt_regs::TH_STATUS), v);
    check(v[9:8] == 2'd3 && v[10] && v[11], $sformatf(
          "TH_STATUS 0x%08h: expected step 3, tripped by timeout, started by TH_TRIG", v));
    chk.urd(chk.regs.th_addr(arp_pdt_regs::TH_EVT1), v);
    check(v[16] && v[19] && !v[17] && !v[18], $sformatf(
          "TH_EVT1 0x%08h: expected started and trip, no DVFS-lowest or domains-OFF event", v));
    // No OFF request: every masked domain ON, its effective target ON
    env.wait_cycles(300);
    for (int d = 0; d < NUM_PD; d++) begin
      if (!mask[d]) continue;
      env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
      check(v[PD_ST_CUR_LSB+:2] == 2'd3 && v[PD_ST_TGT_LSB+:2] == 2'd3 && !v[PD_ST_BUSY], $sformatf(
            "PD%0d PD_STATUS 0x%08h after a trip from step 1: expected ON, target ON, idle", d, v));
      check(env.mon.settled[d] == 3 && env.mon.rec[d] == null, $sformatf(
            "PD%0d: not settled ON at the pins after the trip", d));
    end
    chk.check_regs("tripped from step 1", 1'b0);
    // The regulator answers: the raise completes, then point 0, frequency first
    env.drv.vreg[0].ack_min = 2;
    env.drv.vreg[0].ack_max = 12;
    wait_dvfs(0, 8000, "after the regulator answered");
    got = steps(0);
    check(got == "V2 F0 V0", $sformatf(
          "DVFS 0 steps '%s' from the raise on, expected 'V2 F0 V0'", got));
    trip_queue_write(dm, 0, "masked domain requested OFF after the trip");
    settle("after the trip");
    chk.check_regs("end", 1'b0);
    $display("PDT FREEZE %s: %0d cycles checked after the trip, in progress at the trip:%s", name,
             chk.frz.n_checked, chk.frz.at_trip_text());
  endtask
endclass
