// Restarts and stops of an enabled cluster (the cluster unit section of the specification: the
// state table's rows for a change of the cluster domain or member set and for the enable and the
// configuration error; "a write that changes the cluster domain or the member set of an enabled
// cluster restarts it: the hold falls in the cycle the unit first sees the new value, the state
// goes to RUN and the residency count starts again"). Cluster 0, idle mode OFF, residency
// hysteresis Hyst, members in dynamic mode woken by their own wake input:
// - HOLD to RUN by a member set change: held with member a, member b (down, a dependency child)
//   added: the domain returns ON within MaxUp cycles of the write, CL_STATUS COUNT, and is held
//   again only after the whole hysteresis counted from the write;
// - COUNT to RUN by a cluster domain change: counting over member b, the cluster domain moved to
//   domain a (software mode ON, a parent of b as well) in the middle of the count: the new domain
//   goes down only after the whole hysteresis from the write (not the rest of the old count), the
//   old one never leaves ON;
// - to IDLE by the enable, from COUNT: CL_STATUS IDLE, the domain never goes down;
// - to IDLE by an error, from HOLD: idle mode 3 written, CL_STATUS IDLE with cause [9], the hold
//   falls (the domain returns ON); the idle mode written back, the error clears and the domain is
//   held again after the hysteresis.
class arp_test_cluster_restart extends arp_test_cluster_base;
  localparam int unsigned Hyst = 300;
  localparam int MaxUp = 40;  // write to the cluster domain's transition up at the pins
  localparam int Slack = 60;  // entry after the count: the policy's leaving-ON rule, the pipes

  int unsigned k;
  int unsigned cd;  // the first cluster domain
  int unsigned ma;  // member a, later the cluster domain
  int unsigned mbb;  // member b

  function new(arp_env env);
    super.new(env, "cluster_restart");
  endfunction

  // Waits for d's next transition down from ON, which must open between lo and hi cycles after
  // t0, and for it to close at ModeOff.
  task entry_after(int unsigned d, longint t0, int lo, int hi, string what);
    arp_dom_record r;
    longint        t_c;
    wait_open(d, hi + 2000, what, r);
    if (r == null) return;
    check(r.from_mode == ModeOn && r.t_open - t0 >= lo && r.t_open - t0 <= hi, $sformatf(
          "%s: PD%0d left %s %0d cycles after the write (expected %0d to %0d)",
          what,
          d,
          arp_dom_record::mode_name(
              r.from_mode
          ),
          r.t_open - t0,
          lo,
          hi
          ));
    wait_close(r, 4000, what, t_c);
    check(r.to_mode == ModeOff, $sformatf(
          "%s: PD%0d settled at %s", what, d, arp_dom_record::mode_name(r.to_mode)));
  endtask

  // Waits for d's transition up, which must open within MaxUp cycles of t0, and for it to close ON.
  task up_after(int unsigned d, longint t0, string what);
    arp_dom_record r;
    longint        t_c;
    wait_open(d, MaxUp + 200, what, r);
    if (r == null) return;
    check(r.t_open - t0 <= MaxUp, $sformatf(
          "%s: PD%0d's transition up opened %0d cycles after the write (at most %0d)",
          what,
          d,
          r.t_open - t0,
          MaxUp
          ));
    wait_close(r, 4000, what, t_c);
    check(r.to_mode == ModeOn, $sformatf("%s: PD%0d did not return ON", what, d));
  endtask

  // Checks that d stays settled ON with no transition for n cycles.
  task stays_on(int unsigned d, int unsigned n, string what);
    bit ok;
    ok = 1'b1;
    for (int unsigned i = 0; i < n; i++) begin
      if (env.mon.rec[d] != null || env.mon.settled[d] != ModeOn) ok = 1'b0;
      env.wait_cycles(1);
    end
    check(ok, $sformatf("%s: PD%0d left ON", what, d));
  endtask

  task body();
    logic   [31:0] mb;
    longint        t_w;
    bit            e;
    setup_default();
    env.drv.set_dev_behaviour(0, 0, 0);
    env.drv.set_brg_behaviour(0, 0, 0);
    env.drv.set_clk_behaviour(0, 0, 0, 1'b0);
    env.drv.set_seg_behaviour(0, 0, 0, 0);
    all_inactive();
    k = 0;
    layout(k, cd, mb);
    ma = 0;
    while (!mb[ma]) ma++;
    mbb = ma + 1;
    while (!mb[mbb]) mbb++;
    // Member b a dependency child of cd and of a (a becomes a cluster domain below), down
    dep(mbb, (32'h1 << cd) | (32'h1 << ma), e);
    check(!e, "dependency row of member b refused");
    set_wake_mask(mbb, 32'h1 << wake_of(mbb));
    set_ctrl(mbb, 1'b1, ModeOff, 8);
    // ---- HOLD to RUN by a member set change ----
    cl_setup(k, cd, 32'h1 << ma, ModeOff, 1);
    wait_mode(cd, ModeOff, "held with member a", 20000);
    cl_wr(k, ClHyst, 32'(Hyst));
    env.wait_cycles(20);
    expect_status(k, StHold, "held with member a", 1, 1, 0);
    cl_wr(k, ClMembers, (32'h1 << ma) | (32'h1 << mbb));
    t_w        = env.cycle();
    members[k] = (32'h1 << ma) | (32'h1 << mbb);
    up_after(cd, t_w, "member set changed while held: the hold falls");
    expect_status(k, StCount, "member set changed while held: counting again", 1, 0, 0);
    entry_after(cd, t_w, Hyst, Hyst + Slack, "member set changed while held: held again");
    env.wait_cycles(20);
    expect_status(k, StHold, "held after the new count", 1, 1, 0);
    // ---- COUNT to RUN by a cluster domain change ----
    member_up(ma, "member a wakes");
    expect_status(k, StRun, "member a up", 0, 0, 0);
    cl_wr(k, ClMembers, 32'h1 << mbb);
    members[k] = 32'h1 << mbb;
    // Domain a leaves the member set for software mode ON
    set_ctrl(ma, 1'b0, ModeOff, 8);
    req(ma, ModeOn);
    wake(ma, 1'b0);
    settle("domain a in software mode ON");
    member_up(mbb, "member b wakes");
    begin
      longint t_m;
      member_down(mbb, ModeOff, "member b down: counting", t_m);
    end
    env.wait_cycles(Hyst / 3);
    expect_status(k, StCount, "counting over member b", 1, 0, 0);
    cl_wr(k, ClCtrl, ctrl_word(1'b1, ModeOff, ma));
    t_w     = env.cycle();
    cdom[k] = ma;
    entry_after(ma, t_w, Hyst, Hyst + Slack, "cluster domain changed while counting");
    check(env.mon.settled[cd] == ModeOn && env.mon.rec[cd] == null,
          "the old cluster domain left ON after the change");
    env.wait_cycles(20);
    expect_status(k, StHold, "held on the new cluster domain", 1, 1, 0);
    // ---- to IDLE by the enable, from COUNT ----
    member_up(mbb, "member b wakes (new domain)");
    begin
      longint t_m;
      member_down(mbb, ModeOff, "member b down: counting on the new domain", t_m);
    end
    env.wait_cycles(Hyst / 3);
    expect_status(k, StCount, "counting before the disable", 1, 0, 0);
    cl_wr(k, ClCtrl, ctrl_word(1'b0, ModeOff, ma));
    env.wait_cycles(20);
    expect_status(k, StIdle, "disabled while counting", 0, 0, 0);
    stays_on(ma, Hyst + Slack, "disabled while counting");
    // ---- to IDLE by an error, from HOLD ----
    cl_wr(k, ClCtrl, ctrl_word(1'b1, ModeOff, ma));
    t_w = env.cycle();
    entry_after(ma, t_w, Hyst, Hyst + Slack, "enabled again");
    env.wait_cycles(20);
    expect_status(k, StHold, "held before the error", 1, 1, 0);
    cl_wr(k, ClCtrl, ctrl_word(1'b1, 3, ma));
    t_w = env.cycle();
    up_after(ma, t_w, "idle mode 3 while held: the hold falls");
    env.wait_cycles(20);
    expect_status(k, StIdle, "idle mode 3", -1, -1, 5'b00010);
    cl_wr(k, ClCtrl, ctrl_word(1'b1, ModeOff, ma));
    t_w = env.cycle();
    entry_after(ma, t_w, Hyst, Hyst + Slack, "the error cleared: held again");
    env.wait_cycles(20);
    expect_status(k, StHold, "held after the error", 1, 1, 0);
    // ---- End: disabled, every domain back to its own target ----
    cl_wr(k, ClCtrl, ctrl_word(1'b0, ModeOff, ma));
    wait_mode(ma, ModeOn, "disabled: the domain returns to its own target ON", 20000);
    cl_wr(k, ClEvt, 32'h7);
    env.wr(RegIrqRaw, IRQ_ALL);
    env.wr(RegPdWake, 32'hFFFF_FFFF);
    env.wr(RegPdDone, 32'hFFFF_FFFF);
    settle("end");
    env.check_status();
  endtask
endclass
