// Full emergency sequence (specification: thermal manager, emergency sequence; reset
// controller): DVFS domains at their top points, several power domains ON, a parent and its
// child among the masked domains, devices that deny the first OFF attempt. A critical average
// starts the sequence: every DVFS domain goes to point 0, frequency first; only then are the
// masked domains requested OFF, the child before its parent, a denied attempt reported as usual
// (PD_DENY) and retried after the retry interval; an unmasked domain stays ON; then thermtrip_o
// rises, every reset domain is held in reset, and the reset reason records the thermal cause.
// After the trip nothing starts: queue writes to an unmasked domain (ON, requested OFF) and to a
// masked one (OFF, requested ON) are accepted and dropped; the checker fails on any request of a
// new transition at the pins.
class arp_test_emerg extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    logic        [31:0] mask;
    logic        [31:0] v;
    bit                 err;
    int unsigned        unmasked;
    longint             t_off    [NUM_PD];
    longint             t_leave0;
    int unsigned        n;
    int unsigned        deny0;
    unmasked = NUM_PD - 1;
    // Domain 1 is a child of domain 0
    dep(1, 32'h1, err);
    check(!err, "dependency write refused");
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10);
    req(unmasked, 3);
    settle("unmasked domain ON");
    for (int k = 0; k < NUM_DVFS; k++) dvfs_go(k, NUM_OPP - 1, "top point");
    therm_setup(8'h00, 0, 40, 400, 300, 500, 600, 900);
    mask = '0;
    for (int d = 0; d < NUM_PD; d++) if (d != unmasked && d < 2 * NUM_DVFS) mask[d] = 1'b1;
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_MASK), mask);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_TIMING), {16'd40, 16'd0});
    // The first OFF attempt of every masked domain is denied by its slot 0 device
    for (int d = 0; d < NUM_PD; d++) begin
      if (mask[d]) begin
        env.drv.qdev[d][0].force_next = 1;
        env.drv.pdev[d][0].force_next = 1;
      end
    end
    deny0 = 0;
    for (int d = 0; d < NUM_PD; d++) deny0 += env.drv.qdev[d][0].n_deny + env.drv.pdev[d][0].n_deny;
    th_ctrl(8'h01, 0);
    env.drv.ts[0].set_temp(950);
    foreach (t_off[d]) t_off[d] = -1;
    t_leave0 = -1;
    n        = 0;
    while (env.pmu_vif.thermtrip !== 1'b1 && n < 40000) begin
      env.wait_cycles(1);
      n++;
      for (int d = 0; d < NUM_PD; d++) begin
        if (t_off[d] < 0 && env.mon.settled[d] == 0 && env.mon.rec[d] == null) t_off[d] = n;
      end
      if (t_leave0 < 0 && env.mon.rec[0] != null) t_leave0 = n;
    end
    check(env.pmu_vif.thermtrip === 1'b1, "thermtrip_o did not rise");
    check(chk.therm.step == 3 && !chk.therm.by_timeout, "model: trip not by step 3 (test error)");
    // Child OFF before its parent left ON
    check(t_off[1] >= 0 && t_off[0] >= 0 && t_leave0 >= 0, "domains 0 and 1 not OFF");
    check(t_leave0 >= t_off[1], $sformatf(
          "parent domain 0 left ON at cycle %0d, before its child domain 1 was OFF (cycle %0d)",
          t_leave0,
          t_off[1]
          ));
    n = 0;
    for (int d = 0; d < NUM_PD; d++) n += env.drv.qdev[d][0].n_deny + env.drv.pdev[d][0].n_deny;
    check(n > deny0, "no device denied an emergency OFF attempt");
    check(env.mon.settled[unmasked] == 3, "the unmasked domain left ON");
    for (int k = 0; k < NUM_DVFS; k++) begin
      check(chk.dvfs.volt[k] == 0 && chk.dvfs.freq[k] == 0, $sformatf(
            "DVFS %0d not at point 0 at the trip", k));
    end
    env.wait_cycles(50);
    check(env.pmu_vif.rst_n === '0, $sformatf(
          "reset domains not all in reset after the trip: %b", env.pmu_vif.rst_n));
    // Each masked domain's first attempt was denied: reported as usual (PD_DENY)
    env.read(16'h0024, v, 1'b0);
    check((v & mask) == mask, $sformatf(
          "PD_DENY 0x%08h: denied emergency attempts of 0x%08h %s", v, mask, "not all reported"));
    env.read(16'h0058, v, 1'b0);
    check(v[4] == 1'b1, $sformatf("RST_REASON 0x%08h: thermal cause not recorded", v));
    chk.check_regs("tripped", 1'b0);
    trip_queue_write(unmasked, 0, "unmasked domain requested OFF after the trip");
    trip_queue_write(0, 3, "masked domain requested ON after the trip");
    settle("after the trip");
    env.wait_cycles(500);
    check(env.pmu_vif.thermtrip === 1'b1, "thermtrip_o fell before power-on reset");
    $display("PDT FREEZE %s: %0d cycles checked after the trip, in progress at the trip:%s", name,
             chk.frz.n_checked, chk.frz.at_trip_text());
  endtask
endclass
