// A critical thermal trip in the middle of a voltage raise (a corner case of the requirements;
// specification: DVFS controller, steps; thermal manager, emergency sequence): DVFS domain 0
// raises its voltage with a slow regulator; the emergency starts while the request is high. The
// raise completes its four-phase handshake (never withdrawn), then the domain goes to point 0,
// frequency first then voltage; no clock ever runs faster than the rail on the pins allows (the
// checker); the masked power domains of the DVFS domain go OFF only after that, then the trip.
class arp_test_emerg_vraise extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned n;
    int unsigned hi;
    string       got;
    hi = NUM_OPP - 1;
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10, 4, 4000, 200, 240);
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
    env.wait_cycles(60);
    check(env.pmu_vif.vreg_req[0] === 1'b1 && env.pmu_vif.vreg_ack[0] !== 1'b1,
          "the raise is not in flight at the trip (test error)");
    if (chk.dvfs.st[0] == arp_dvfs_ref::S_VREG && chk.dvfs.kind[0] == arp_dvfs_ref::K_VUP) begin
      env.cov.hit_corner(3);
    end
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_TRIG), arp_pdt_regs::TH_TRIG_KEY);
    chk.therm.start_emergency(1'b1);
    n = 0;
    while (env.pmu_vif.thermtrip !== 1'b1 && n < 20000) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.pmu_vif.thermtrip === 1'b1, "thermtrip_o did not rise");
    got = steps(0);
    check(got == $sformatf("V%0d F0 V0", hi), $sformatf(
          "DVFS 0 steps '%s' from the raise to the trip, expected 'V%0d F0 V0'", got, hi));
    chk.check_regs("tripped", 1'b0);
    trip_queue_write(0, 3, "masked domain requested ON after the trip");
    settle("after the trip");
  endtask
endclass
