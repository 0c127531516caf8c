// Dynamic mode, activity (the specification's policy section: the own target is the highest of
// the software floor, the device activity and ON while the wake level is high; it rises at once
// and falls only after the activity has stayed below the current mode for idle_hyst consecutive
// aon_clk cycles; an idle_hyst of 0 acts as 1):
// - QACTIVE of a Q-Channel slot takes an OFF domain ON; with QACTIVE low the domain goes OFF, and
//   the cycles from QACTIVE falling at the pin to the first entry request (QREQn falling) grow by
//   exactly the change of the hysteresis (20 against 45), are the same for 0 and 1, and are more
//   than the hysteresis; activity back within the hysteresis keeps the domain ON and restarts the
//   count (consecutive cycles);
// - PACTIVE of a P-Channel slot picks the mode: ON, then MEM_RET only (down to MEM_RET), then
//   FULL_RET (up, through ON), then nothing (OFF);
// - QACTIVE of a bridge takes every dynamic domain the bridge joins ON;
// - the software floor: with no activity the domain settles at the floor (MEM_RET), activity
//   takes it ON and it falls back to the floor, not below.
// The reference model predicts the own target (hysteresis included) and checks every transition
// against it.
class arp_test_dyn_act extends arp_test_dyn_base;
  function new(arp_env env);
    super.new(env, "dyn_act");
  endfunction

  task posedge_sample();
    @(posedge env.pmu_vif.aon_clk);
    #1ps;
  endtask

  function int first_q(int unsigned d);
    for (int s = 0; s < NUM_SLOT; s++) if (slot_type(d, s) == SlotQ) return s;
    return -1;
  endfunction

  function bit any_q_low(int unsigned d);
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (slot_type(d, s) == SlotQ && env.pmu_vif.dev_qreqn[d][s] === 1'b0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // d ON by QACTIVE of slot s; QACTIVE falls; returns the aon_clk edges from the first edge that
  // sees QACTIVE low at the pin to the first edge with a Q-Channel QREQn of d low.
  task down_latency(int unsigned d, int unsigned s, int unsigned hyst, output int l);
    set_ctrl(d, 1'b1, ModeOff, hyst);
    set_slot_act(d, s, ModeOn);
    wait_mode(d, ModeOn, $sformatf("QACTIVE, hysteresis %0d", hyst));
    env.wait_cycles(hyst + 30);
    check(env.mon.pin_on(d), $sformatf("PD%0d left ON with QACTIVE high", d));
    set_slot_act(d, s, -1);
    do posedge_sample(); while (env.pmu_vif.dev_qactive[d][s] !== 1'b0);
    l = -1;
    for (int n = 0; n < int'(hyst) + 400; n++) begin
      if (any_q_low(d)) begin
        l = n;
        break;
      end
      posedge_sample();
    end
    $display("DYN %s: hysteresis %0d: %0d cycles from QACTIVE low to the first entry request",
             CFG_NAME, hyst, l);
    check(l > int'(hyst), $sformatf(
          "hysteresis %0d: entry request %0d cycles after QACTIVE fell", hyst, l));
    wait_mode(d, ModeOff, $sformatf("QACTIVE low, hysteresis %0d", hyst));
  endtask

  task body();
    int          l20;
    int          l45;
    int          l0;
    int          l1;
    int unsigned d;
    int          sq;
    int          sp;
    setup_default();
    all_inactive();
    d  = 0;
    sq = first_q(d);
    sp = -1;
    for (int s = 0; s < NUM_SLOT; s++) if (slot_type(d, s) == SlotP && sp < 0) sp = s;
    check(sq >= 0 && sp >= 0, "domain 0 needs a Q-Channel and a P-Channel slot");
    // Exact hysteresis
    down_latency(d, sq, 20, l20);
    down_latency(d, sq, 45, l45);
    check(l45 - l20 == 25, $sformatf(
          "hysteresis 20 -> 45 moved the entry request by %0d cycles, not 25", l45 - l20));
    down_latency(d, sq, 0, l0);
    down_latency(d, sq, 1, l1);
    check(l0 == l1, $sformatf("hysteresis 0 (%0d cycles) does not act as 1 (%0d cycles)", l0, l1));
    // Activity back within the hysteresis: the count restarts
    set_ctrl(d, 1'b1, ModeOff, 40);
    set_slot_act(d, sq, ModeOn);
    wait_mode(d, ModeOn, "QACTIVE again");
    for (int k = 0; k < 4; k++) begin
      set_slot_act(d, sq, -1);
      env.wait_cycles(30);
      set_slot_act(d, sq, ModeOn);
      env.wait_cycles(3);
    end
    check(env.mon.pin_on(d) && !any_q_low(d),
          "PD0 left ON with QACTIVE low for less than the hysteresis each time");
    set_slot_act(d, sq, -1);
    wait_mode(d, ModeOff, "QACTIVE low at last");
    // PACTIVE picks the mode
    set_ctrl(d, 1'b1, ModeOff, 16);
    set_slot_act(d, sp, ModeOn);
    wait_mode(d, ModeOn, "PACTIVE ON");
    set_slot_act(d, sp, ModeMemRet);
    wait_mode(d, ModeMemRet, "PACTIVE MEM_RET only");
    set_slot_act(d, sp, ModeFullRet);
    wait_mode(d, ModeFullRet, "PACTIVE FULL_RET");
    set_slot_act(d, sp, -1);
    wait_mode(d, ModeOff, "PACTIVE nothing");
    // A bridge's QACTIVE takes every dynamic domain it joins ON
    begin
      logic [31:0] m;
      m = bridge_pd(0);
      for (int k = 0; k < NUM_PD; k++) if (m[k]) set_ctrl(k, 1'b1, ModeOff, 12);
      set_brg_act(0, 1'b1);
      for (int k = 0; k < NUM_PD; k++) if (m[k]) wait_mode(k, ModeOn, "bridge QACTIVE");
      set_brg_act(0, 1'b0);
      for (int k = 0; k < NUM_PD; k++) if (m[k]) wait_mode(k, ModeOff, "bridge QACTIVE low");
      for (int k = 0; k < NUM_PD; k++) if (m[k]) set_ctrl(k, 1'b0);
      for (int k = 0; k < NUM_PD; k++) if (m[k]) dyn[k] = 1'b0;
    end
    // The software floor
    set_ctrl(d, 1'b1, ModeMemRet, 10);
    wait_mode(d, ModeMemRet, "floor MEM_RET, no activity");
    set_slot_act(d, sq, ModeOn);
    wait_mode(d, ModeOn, "floor MEM_RET, QACTIVE");
    set_slot_act(d, sq, -1);
    wait_mode(d, ModeMemRet, "floor MEM_RET, QACTIVE low");
    env.wait_cycles(200);
    check(env.mon.pin_on(d) == 0 && env.mon.settled[d] == ModeMemRet,
          "PD0 left the floor MEM_RET with no activity");
    set_ctrl(d, 1'b1, ModeOn, 10);
    wait_mode(d, ModeOn, "floor ON");
    set_ctrl(d, 1'b1, ModeOff, 10);
    wait_mode(d, ModeOff, "floor OFF");
    settle("end");
    env.check_status();
  endtask
endclass
