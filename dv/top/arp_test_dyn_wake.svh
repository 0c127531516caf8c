// Dynamic mode, wake masks (the specification's register section: PD_WAKE_MASK bit w lets wake
// input w wake the domain; the policy section: ON while the wake level is high). Every domain is
// in dynamic mode with no device activity; each wake input in turn is in the masks of a chosen
// set of domains: exactly those go ON while it is high, the others stay OFF, and they return OFF
// after the hysteresis once it falls. Then two inputs at once wake the union of their sets.
class arp_test_dyn_wake extends arp_test_dyn_base;
  function new(arp_env env);
    super.new(env, "dyn_wake");
  endfunction

  task body();
    logic [31:0] set_of[4];
    setup_default();
    all_inactive();
    // Wake input k wakes the domains d with (d + k) % 3 == 0, input 3 wakes domain NUM_PD - 1
    for (int k = 0; k < 4; k++) begin
      set_of[k] = '0;
      for (int d = 0; d < NUM_PD; d++) begin
        if (k < 3 && (d + k) % 3 == 0) set_of[k][d] = 1'b1;
        if (k == 3 && d == NUM_PD - 1) set_of[k][d] = 1'b1;
      end
    end
    for (int d = 0; d < NUM_PD; d++) begin
      logic [31:0] m;
      m = '0;
      for (int k = 0; k < 4; k++) if (set_of[k][d]) m[k*(NUM_WAKE/4)] = 1'b1;
      set_wake_mask(d, m);
      set_ctrl(d, 1'b1, ModeOff, 6 + d);
    end
    env.wait_cycles(50);
    for (int d = 0; d < NUM_PD; d++) check(env.mon.pin_on(d) == 0, "a domain ON before any wake");
    for (int k = 0; k < 4; k++) begin
      env.pmu_vif.wake[k*(NUM_WAKE/4)] = 1'b1;
      for (int d = 0; d < NUM_PD; d++) if (set_of[k][d]) wait_mode(d, ModeOn, "woken");
      env.wait_cycles(20);
      for (int d = 0; d < NUM_PD; d++) begin
        check((env.mon.settled[d] == ModeOn) == set_of[k][d] && env.mon.rec[d] == null, $sformatf(
              "wake input %0d: PD%0d is %s",
              k * (NUM_WAKE / 4),
              d,
              arp_dom_record::mode_name(
                  env.mon.settled[d]
              )
              ));
      end
      env.pmu_vif.wake[k*(NUM_WAKE/4)] = 1'b0;
      for (int d = 0; d < NUM_PD; d++) wait_mode(d, ModeOff, "wake fell");
    end
    // Two inputs at once
    env.pmu_vif.wake[0]          = 1'b1;
    env.pmu_vif.wake[NUM_WAKE/4] = 1'b1;
    for (int d = 0; d < NUM_PD; d++) begin
      if (set_of[0][d] || set_of[1][d]) wait_mode(d, ModeOn, "woken by two inputs");
    end
    env.wait_cycles(20);
    for (int d = 0; d < NUM_PD; d++) begin
      check((env.mon.settled[d] == ModeOn) == (set_of[0][d] || set_of[1][d]), $sformatf(
            "two wake inputs: PD%0d is %s", d, arp_dom_record::mode_name(env.mon.settled[d])));
    end
    env.pmu_vif.wake = '0;
    for (int d = 0; d < NUM_PD; d++) wait_mode(d, ModeOff, "both fell");
    settle("end");
    env.wr(RegPdWake, 32'hFFFF_FFFF);
    env.wr(RegIrqRaw, 32'h1 << IrqWake);
    env.check_status();
  endtask
endclass
