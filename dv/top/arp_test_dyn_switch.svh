// Switching between software and dynamic mode while a transition is in flight (the
// specification's policy section: in dynamic mode the queue is flushed and pushes are accepted
// and discarded; the software target register follows the settled mode while dynamic mode is on;
// a transition in progress completes before the next decision):
// - software to dynamic during a requested OFF -> ON: the transition completes ON, then with no
//   activity the domain goes OFF after the hysteresis;
// - software to dynamic during ON -> OFF with activity present: completes OFF, then back ON;
// - dynamic to software during a dynamic OFF -> ON (wake): completes ON, then the own target is
//   the software target register, which held the settled mode OFF when dynamic mode went off:
//   the domain goes back OFF;
// - dynamic to software during a dynamic OFF -> ON, followed by a request for ON: stays ON;
// - a request written in dynamic mode is discarded: no transition, queue level 0.
class arp_test_dyn_switch extends arp_test_dyn_base;
  function new(arp_env env);
    super.new(env, "dyn_switch");
  endfunction

  task wait_open(int unsigned d, string what);
    int unsigned n;
    n = 0;
    while (env.mon.rec[d] == null && n < 2000) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.mon.rec[d] != null, {what, ": no transition started"});
  endtask

  task body();
    int unsigned        d;
    int unsigned        w;
    logic        [31:0] v;
    setup_default();
    all_inactive();
    d = NUM_PD - 1;
    w = 0;
    set_wake_mask(d, 32'h1 << w);
    // Software to dynamic during OFF -> ON
    req(d, ModeOn);
    wait_open(d, "request ON");
    set_ctrl(d, 1'b1, ModeOff, 20);
    wait_mode(d, ModeOn, "sw -> dyn: started transition completes");
    wait_mode(d, ModeOff, "sw -> dyn: no activity");
    // Software to dynamic during ON -> OFF, activity present
    set_ctrl(d, 1'b0);
    dyn[d] = 1'b0;
    req(d, ModeOn);
    wait_mode(d, ModeOn, "software ON");
    set_slot_act(d, 0, ModeOn);
    req(d, ModeOff);
    wait_open(d, "request OFF");
    set_ctrl(d, 1'b1, ModeOff, 20);
    wait_mode(d, ModeOff, "sw -> dyn: started down transition completes");
    wait_mode(d, ModeOn, "sw -> dyn: activity takes it back ON");
    set_slot_act(d, 0, -1);
    wait_mode(d, ModeOff, "activity gone");
    // Dynamic to software during a wake OFF -> ON: back to the settled mode at the switch (OFF)
    env.pmu_vif.wake[w] = 1'b1;
    wait_open(d, "wake");
    set_ctrl(d, 1'b0);
    dyn[d] = 1'b0;
    wait_mode(d, ModeOn, "dyn -> sw: started transition completes");
    wait_mode(d, ModeOff, "dyn -> sw: software target held OFF");
    env.pmu_vif.wake[w] = 1'b0;
    // Dynamic to software during a wake, then a request for ON
    set_ctrl(d, 1'b1, ModeOff, 20);
    env.pmu_vif.wake[w] = 1'b1;
    wait_open(d, "wake again");
    set_ctrl(d, 1'b0);
    dyn[d] = 1'b0;
    req(d, ModeOn);
    wait_mode(d, ModeOn, "dyn -> sw with a request for ON");
    env.pmu_vif.wake[w] = 1'b0;
    env.wait_cycles(300);
    check(env.mon.pin_on(d), "dyn -> sw with a request for ON: left ON");
    // A request in dynamic mode is discarded
    req(d, ModeOff);
    settle("software OFF");
    set_ctrl(d, 1'b1, ModeOff, 20);
    env.wait_cycles(20);
    env.wr(env.regs.pd_addr(d, PdReq), ModeOn);
    env.wait_cycles(300);
    check(env.mon.settled[d] == ModeOff && env.mon.rec[d] == null,
          "a request written in dynamic mode moved the domain");
    env.read(env.regs.pd_addr(d, PdStatus), v, 1'b0);
    check(v[11:8] == 4'd0, $sformatf("queue level %0d in dynamic mode", v[11:8]));
    settle("end");
    env.wr(RegPdWake, 32'hFFFF_FFFF);
    env.wr(RegIrqRaw, 32'h1 << IrqWake);
    env.check_status();
  endtask
endclass
