// The system target falling during a transition (specification: system power-state controller
// section, "System target of a policy unit": when valid falls a software-mode domain keeps the
// mode reached, its software target the settled mode of the last cycle valid was high; when
// valid falls during a transition that is the mode before it, to which the domain returns once
// the transition completes; an entry that cannot be aborted completes first). Domain X (the last,
// software mode, no dependency) ON, with a long isolation step (IsoTicks ticks after isolation)
// so that its entry to OFF lasts a few hundred cycles. Row 0 names X alone at OFF, row 1 another
// domain Y alone at ON.
// (a) A move to row 0, then RELEASE while X's entry is in its isolation step: X reaches OFF and
//     comes back to ON by itself.
// (b) A move to row 0 replaced by a move to row 1 (which does not name X) while X's entry is in
//     its isolation step: X reaches OFF and comes back to ON.
// (c) A move to row 0 with HOLD, done (X OFF), then RELEASE: X stays OFF for StayCycles cycles.
// Each case checks the pins (X's records and its settled mode) besides the models, which check
// every transition and the system registers. Cycle budget: MoveMax per move, StepMax per wait.
class arp_test_sys_cut extends arp_test_sys_base;
  localparam int unsigned IsoTicks = 200;
  localparam int unsigned StayCycles = 600;

  int unsigned x;
  int unsigned y;

  function new(arp_env env);
    super.new(env, "sys_cut");
  endfunction

  // X's entry has started at the pins and is in its isolation step (isolation on, the logic
  // switches still on)
  function bit in_iso();
    return env.mon.rec[x] != null && env.pmu_vif.iso_en[x] === 1'b1 &&
        env.pmu_vif.lgc_seg_en[x] != '0;
  endfunction

  // X from ON to OFF and back to ON after the system target fell during the entry
  task expect_back(string w);
    string w_off;
    string w_on;
    w_off = {w, ": X's entry reaching OFF"};
    w_on  = {w, ": X back at ON, the mode before the transition the target fell in"};
    `ARP_WAIT_UNTIL(env.mon.rec[x] == null && env.mon.settled[x] == ModeOff, MoveMax, w_off)
    `ARP_WAIT_UNTIL(env.mon.rec[x] == null && env.mon.settled[x] == ModeOn, MoveMax, w_on)
  endtask

  task body();
    x = NUM_PD - 1;
    y = 0;
    setup_default();
    set_step_delay(x, StepIso, IsoTicks);
    masks[0]    = 32'h1 << x;
    masks[1]    = 32'h1 << y;
    wake_row[0] = 0;
    wake_row[1] = 1;
    modes[0][x] = ModeOff;
    modes[1][y] = ModeOn;
    write_row(0);
    write_row(1);
    sys_ctrl(1'b0, 1'b0, 0);
    for (int c = 0; c < 3; c++) begin
      string w;
      w = $sformatf("case (%s)", (c == 0) ? "a" : ((c == 1) ? "b" : "c"));
      req(x, ModeOn);
      settle({w, ": X ON before the move"});
      check(env.mon.settled[x] == ModeOn, {w, ": X not ON before the move"});
      clear_evt();
      if (c < 2) begin
        sys_cmd(0);
        `ARP_WAIT_UNTIL(in_iso(), StepMax, {w, ": X's entry in its isolation step"})
        if (c == 0) sys_cmd(0, 1'b0, 1'b1);
        else sys_cmd(1);
        // The command takes effect within a few cycles; the isolation step lasts IsoTicks
        env.wait_cycles(20);
        check(in_iso(), {w, ": X's entry left its isolation step before the command"});
        expect_back(w);
        wait_sys_idle({w, ": the controller idle"});
      end else begin
        sys_cmd(0, 1'b1);
        wait_sys_idle({w, ": the held move done"});
        check(env.mon.rec[x] == null && env.mon.settled[x] == ModeOff, {w, ": X not at OFF"});
        sys_cmd(0, 1'b0, 1'b1);
        wait_sys_idle({w, ": released"});
        for (int i = 0; i < StayCycles; i++) begin
          env.wait_cycles(1);
          if (env.mon.rec[x] != null || env.mon.settled[x] != ModeOff) begin
            check(1'b0, $sformatf("%s: X left OFF %0d cycles after the release", w, i));
            break;
          end
        end
      end
      check_sys({w, ": after"});
      settle({w, ": settled"});
      env.check_status();
    end
  endtask
endclass
