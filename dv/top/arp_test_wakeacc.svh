// The requirements' corner case "a wake in the same cycle that QACCEPTn falls", in dynamic mode,
// both distributor modes: a domain ON by activity goes idle; after the hysteresis its devices are
// asked to quiesce, and the wake input (in the domain's mask) rises at the pin in the same
// aon_clk cycle as a device's QACCEPTn falls: the first Q-Channel slot of the chain, then (a
// second run) the last one, whose accept completes the entry in expander mode.
// Outcome by the specification's policy section (a transition that has started runs to its end
// and has no abort path; the effective target is then ON while the wake level is high, and the
// target rises at once): the ON -> OFF transition completes, then OFF -> ON follows at once; the
// domain ends ON with its devices exited. The reference model predicts the own target (OFF at the
// start of the down transition, ON with the wake level high) and checks both records. Every
// cycle the test checks that each device of the domain has accepted quiescence whenever the
// domain's power is not fully on or any of its clocks is not toggling (no device loses its clock
// or power while it has work); the scoreboard checks the ordering invariants as in every test.
class arp_test_wakeacc extends arp_test_dyn_base;
  localparam int unsigned Hyst = 12;

  int unsigned d;
  int unsigned w;
  bit          watch;  // per-cycle device check of d on
  int unsigned n_checked;

  function new(arp_env env);
    super.new(env, "wakeacc");
  endfunction

  // Devices of d quiesced whenever its power is not fully on or a clock of the domain is not
  // toggling (the devices may exit while the clock Q-Channels are still exiting, with the gates
  // open); monitor state of this cycle, sampled after the monitor's falling-edge update.
  task dev_watch();
    forever begin
      @(negedge env.pmu_vif.aon_clk);
      #1ps;
      if (!watch) continue;
      if (env.mon.c_tup[d] != 4'b0101 || !env.mon.clk_all_running(d)) begin
        n_checked++;
        check(env.mon.dev_quiesced(d), $sformatf(
              "PD%0d: a device not quiesced while the power or a clock of the domain is off", d));
      end
    end
  endtask

  // One run: wake in the cycle QACCEPTn of slot s falls.
  task run_one(int unsigned dm, int unsigned s);
    realtime t_wake;
    int      mark;
    bit      hit;
    string   what;
    what = $sformatf("distributor mode %0d, slot %0d", dm, s);
    set_ctrl(d, 1'b1, ModeOff, Hyst, dm[0]);
    set_slot_act(d, 0, ModeOn);
    wait_mode(d, ModeOn, {what, ": active"});
    env.wait_cycles(20);
    mark = env.mon.closed_q.size();
    set_slot_act(d, 0, -1);
    // The wake rises at the pin in the time step in which the device model drives QACCEPTn low:
    // the process wakes on every change of the QACCEPTn pins and on every falling edge of
    // aon_clk, and reads the level each time
    check(env.pmu_vif.dev_qacceptn[d][s] === 1'b1, {what, ": QACCEPTn low while ON"});
    hit = 1'b0;
    for (int n = 0; n < int'(Hyst) + 400 && !hit;) begin
      @(env.pmu_vif.dev_qacceptn or negedge env.pmu_vif.aon_clk);
      if (env.pmu_vif.dev_qacceptn[d][s] === 1'b0) begin
        env.pmu_vif.wake[w] = 1'b1;
        t_wake              = $realtime;
        hit                 = 1'b1;
      end else if (env.pmu_vif.aon_clk === 1'b0) begin
        n++;
      end
    end
    check(hit, {what, ": QACCEPTn never fell"});
    if (!hit) return;
    // The models drive their pins at falling edges of aon_clk: both reach the synchronizers at
    // the same rising edge
    check((longint'(t_wake / 1ps) % AON_PERIOD_PS) == 0, $sformatf(
          "%s: QACCEPTn fell at %0t, not at a falling edge of aon_clk", what, t_wake));
    env.cov.hit_corner(0);
    // The down transition closes at OFF, then the own target is ON (wake high)
    wait_mode(d, ModeOff, {what, ": started transition completes"});
    wait_mode(d, ModeOn, {what, ": ON after the wake"});
    check(env.mon.closed_q.size() == mark + 2, $sformatf(
          "%s: %0d transitions after the wake, expected 2", what, env.mon.closed_q.size() - mark));
    if (env.mon.closed_q.size() >= mark + 2) begin
      arp_dom_record r0;
      arp_dom_record r1;
      r0 = env.mon.closed_q[mark];
      r1 = env.mon.closed_q[mark+1];
      check(r0.d == d && r0.from_mode == ModeOn && r0.to_mode == ModeOff && !r0.denied, {
            what, ": first transition not ON -> OFF"});
      check(r1.d == d && r1.from_mode == ModeOff && r1.to_mode == ModeOn && !r1.denied, {
            what, ": second transition not OFF -> ON"});
    end
    env.wait_cycles(100);
    check(env.mon.pin_on(d), {what, ": left ON with the wake high"});
    env.pmu_vif.wake[w] = 1'b0;
    wait_mode(d, ModeOff, {what, ": wake fell"});
  endtask

  task body();
    int unsigned s_last;
    setup_default();
    all_inactive();
    d = NUM_PD - 1;
    w = 0;
    set_wake_mask(d, 32'h1 << w);
    s_last = 0;
    for (int s = 0; s < NUM_SLOT; s++) if (slot_type(d, s) == SlotQ) s_last = s;
    watch     = 1'b1;
    n_checked = 0;
    fork
      dev_watch();
    join_none
    for (int unsigned dm = 0; dm < 2; dm++) begin
      run_one(dm, 0);
      if (s_last != 0) run_one(dm, s_last);
    end
    watch = 1'b0;
    check(n_checked > 0, "the device check never ran");
    settle("end");
    env.wr(RegPdWake, 32'hFFFF_FFFF);
    env.wr(RegIrqRaw, 32'h1 << IrqWake);
    env.check_status();
  endtask
endclass
