// Last man down in each idle mode (the cluster unit section of the specification: state machine,
// hold, status, counts and events, cycle counts). Cluster 0 with one member woken and put down
// by its wake input, the cluster domain asking for ON in software mode:
// - the residency hysteresis: the cycles from the member's record closing at the pins to the
//   cluster domain's device entry are measured at CL_HYST 1 and at larger values; the difference
//   must be exactly max(1, CL_HYST) - 1 (state table: the hold rises after all_down has been seen
//   in max(1, CL_HYST) consecutive cycles), and the figure at 1 within the cycle counts' 2 + 1 +
//   2 plus the member's completion lag;
// - each idle mode (OFF, MEM_RET, FULL_RET): the cluster domain settles in it, CL_STATUS reads
//   HOLD with members down and cluster down, CL_COUNT entries, CL_EVT DOWN and IRQ_RAW bit 18
//   follow, PD_STATUS shows the lowered effective target; the member's wake brings it back up
//   (the dependency raise) and the hold falls (CL_STATUS RUN);
// - the hold released: after the member went up and down again the cluster domain waits the
//   whole hysteresis again (a hold kept high would take it down at once);
// - a member waking during the hysteresis: COUNT to RUN, the cluster domain never leaves ON, and
//   the next count starts from the beginning;
// - a change of the idle mode while held: the held domain follows it;
// - the cluster domain's entry denied: the residency count starts again (HOLD to RUN), the next
//   attempt no sooner than the hysteresis;
// - the counts cleared by CL_CMD, the events by CL_EVT, and the cluster disabled: the domain
//   returns to its own target.
class arp_test_cluster_idle extends arp_test_cluster_base;
  localparam int unsigned HystLong = 60;

  int unsigned hyst_vals                                               [4] = '{2, 3, 17, 0};

  int unsigned k;
  int unsigned cd;
  int unsigned mb0;  // the member put up and down
  int          n_entries;  // cluster-down entries expected in CL_COUNT

  function new(arp_env env);
    super.new(env, "cluster_idle");
  endfunction

  // The member goes down with the cluster domain ON; returns the cycles from its record closing
  // to the cluster domain's entry, and waits for the cluster domain to settle at idle.
  task down_delay(int idle, string what, output longint dly);
    longint        t_m;
    arp_dom_record r;
    longint        t_c;
    member_down(mb0, ModeOff, what, t_m);
    wait_open(cd, 200000, what, r);
    dly = (r != null) ? r.t_open - t_m : -1;
    wait_close(r, 20000, what, t_c);
    check(r != null && r.to_mode == idle, $sformatf(
          "%s: cluster domain settled at %s, expected %s",
          what,
          (r != null) ? arp_dom_record::mode_name(
              r.to_mode
          ) : "?",
          arp_dom_record::mode_name(
              idle
          )
          ));
    n_entries++;
    $display("CLUSTER %s %s: member down at %0d, cluster domain entry %0d cycles later", CFG_NAME,
             what, t_m, dly);
  endtask

  task body();
    logic   [31:0] mb;
    logic   [31:0] v;
    longint        d1;
    longint        dh;
    int            ent;
    int            abt;
    int            cur;
    int            tgt;
    int            res;
    int            stg;
    setup_default();
    env.drv.set_dev_behaviour(0, 0, 2);
    all_inactive();
    k = 0;
    layout(k, cd, mb);
    mb0 = 0;
    while (!mb[mb0]) mb0++;
    mb        = 32'h1 << mb0;
    n_entries = 0;
    cl_setup(k, cd, mb, ModeOff, 1);
    // Enabled with the member down: the hold rises at once, the domain goes OFF
    wait_mode(cd, ModeOff, "enabled with the member down", 20000);
    n_entries++;
    env.wait_cycles(20);
    expect_status(k, StHold, "held", 1, 1, 0);
    // ---- Residency hysteresis ----
    member_up(mb0, "member wakes");
    expect_status(k, StRun, "member up", 0, 0, 0);
    down_delay(ModeOff, "CL_HYST 1", d1);
    check(d1 >= 5 && d1 <= 40, $sformatf(
          "member down to the cluster domain's entry: %0d cycles at CL_HYST 1", d1));
    foreach (hyst_vals[i]) begin
      cl_wr(k, ClHyst, 32'(hyst_vals[i]));
      member_up(mb0, "member wakes");
      down_delay(ModeOff, $sformatf("CL_HYST %0d", hyst_vals[i]), dh);
      check(dh - d1 == longint'((hyst_vals[i] == 0) ? 0 : hyst_vals[i] - 1), $sformatf(
            "CL_HYST %0d: the entry came %0d cycles after the member's, %0d at CL_HYST 1",
            hyst_vals[i],
            dh,
            d1
            ));
    end
    // ---- Each idle mode ----
    cl_wr(k, ClHyst, 32'(HystLong));
    for (int idle = ModeOff; idle <= ModeFullRet; idle++) begin
      string w;
      w = $sformatf("idle mode %s", arp_dom_record::mode_name(idle));
      cl_wr(k, ClCtrl, ctrl_word(1'b1, idle, cd));
      member_up(mb0, {w, ": member wakes"});
      expect_status(k, StRun, {w, ": member up"}, 0, 0, 0);
      down_delay(idle, w, dh);
      check(dh - d1 == longint'(HystLong - 1), $sformatf(
            "%s: the entry came %0d cycles after the member's (hold not released?)", w, dh));
      env.wait_cycles(50);
      expect_status(k, StHold, {w, ": held"}, 1, 1, 0);
      pd_status(cd, cur, tgt, res, stg);
      check(cur == idle && tgt == idle && res == ResDone, $sformatf(
            "%s: cluster domain PD_STATUS mode %0d target %0d result %0d", w, cur, tgt, res));
      read_count(k, ent, abt);
      check(ent == n_entries && abt == 0, $sformatf(
            "%s: CL_COUNT entries %0d aborts %0d, expected %0d and 0", w, ent, abt, n_entries));
      cl_rd(k, ClEvt, v);
      check(v[2:0] == 3'b001, $sformatf("%s: CL_EVT 0x%08h, expected DOWN only", w, v));
      env.read(RegIrqRaw, v);
      check(v[IrqCluster], $sformatf("%s: IRQ_RAW 0x%08h without CLUSTER", w, v));
      cl_wr(k, ClEvt, 32'h7);
      env.wr(RegIrqRaw, 32'h1 << IrqCluster);
      cl_rd(k, ClEvt, v);
      check(v[2:0] == 3'b000, $sformatf("%s: CL_EVT 0x%08h after the clear", w, v));
    end
    // ---- A change of the idle mode while held: the held domain follows it ----
    cl_wr(k, ClCtrl, ctrl_word(1'b1, ModeMemRet, cd));
    wait_mode(cd, ModeMemRet, "idle mode changed from FULL_RET to MEM_RET while held");
    env.wait_cycles(20);
    expect_status(k, StHold, "held at the new idle mode", 1, 1, 0);
    cl_wr(k, ClCtrl, ctrl_word(1'b1, ModeOff, cd));
    wait_mode(cd, ModeOff, "idle mode changed to OFF while held");
    // ---- A member waking during the hysteresis ----
    cl_wr(k, ClHyst, 32'(4 * HystLong));
    member_up(mb0, "member wakes");
    begin
      longint t_m;
      member_down(mb0, ModeOff, "member down, counting", t_m);
      env.wait_cycles(HystLong);
      expect_status(k, StCount, "counting", 1, 0, 0);
      member_up(mb0, "member wakes during the hysteresis");
      check(env.mon.rec[cd] == null && env.mon.settled[cd] == ModeOn,
            "the cluster domain left ON during the count");
      expect_status(k, StRun, "member up during the count", 0, 0, 0);
    end
    down_delay(ModeOff, "after a wake during the count", dh);
    check(dh - d1 == longint'(4 * HystLong - 1), $sformatf(
          {
            "after a wake during the count: entry %0d cycles after the member's ",
            "(count not restarted?)"
          },
          dh
          ));
    // ---- The cluster domain's entry denied: the count starts again ----
    cl_wr(k, ClHyst, 32'(HystLong));
    member_up(mb0, "member wakes before the deny");
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[cd][s].deny_pct = 100;
      env.drv.pdev[cd][s].deny_pct = 100;
    end
    begin
      longint        t_m;
      longint        t_c;
      arp_dom_record r;
      member_down(mb0, ModeOff, "member down, the cluster domain denies", t_m);
      for (int n = 0; n < 2; n++) begin
        longint t_prev;
        t_prev = (n == 0) ? t_m : t_c;
        wait_open(cd, 20000, "denied entry", r);
        check(r == null || r.t_open - t_prev >= ((n == 0) ? d1 + HystLong - 1 : HystLong),
              $sformatf(
              "entry attempt %0d came %0d cycles after %s (hysteresis %0d)",
              n,
              (r != null) ? r.t_open - t_prev : -1,
              (n == 0) ? "the member's down" : "the previous deny",
              HystLong
              ));
        wait_close(r, 20000, "denied entry", t_c);
        check(r != null && r.denied && r.to_mode == ModeOn,
              "the cluster domain's entry not denied");
      end
      // The cluster section: the unit drops the hold in the third cycle after the deny's
      // completion and counts from the next; the devices' handshakes close at the pins within
      // two cycles of the completion, so a read eight cycles on sees COUNT (HystLong is 60).
      env.wait_cycles(8);
      expect_status(k, StCount, "counting again after the deny", 1, 0, 0);
      pd_status(cd, cur, tgt, res, stg);
      check(res == ResDenied, $sformatf("cluster domain result %0d after the deny", res));
    end
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[cd][s].deny_pct = 0;
      env.drv.pdev[cd][s].deny_pct = 0;
    end
    wait_mode(cd, ModeOff, "the devices accept again", 20000);
    n_entries++;
    // ---- A change of the member set while held: the hold falls at once (the domain returns to
    // its own target ON), the count starts again ----
    begin
      logic          [31:0] mball;
      int unsigned          m1;
      bit                   e;
      arp_dom_record        r;
      longint               t_c;
      longint               t_up;
      layout(k, cd, mball);
      m1 = mb0 + 1;
      while (!mball[m1]) m1++;
      dep(m1, 32'h1 << cd, e);
      set_wake_mask(m1, 32'h1 << wake_of(m1));
      set_ctrl(m1, 1'b1, ModeOff, 8);
      settle("second member down");
      expect_status(k, StHold, "held before the member set changes", 1, 1, 0);
      read_count(k, ent, abt);
      check(ent == n_entries && abt == 0, $sformatf(
            "before the member set changes: CL_COUNT entries %0d aborts %0d, expected %0d and 0",
            ent,
            abt,
            n_entries
            ));
      cl_wr(k, ClMembers, (32'h1 << mb0) | (32'h1 << m1));
      wait_open(cd, 200, "member set changed: the hold falls", r);
      t_up = (r != null) ? r.t_open : -1;
      wait_close(r, 4000, "member set changed", t_c);
      check(r != null && r.to_mode == ModeOn, "member set changed: the domain did not return ON");
      // The count starts again when the unit sees the change, a few cycles before the domain's
      // transition up opens at the pins
      wait_open(cd, 20000, "held again after the hysteresis", r);
      check(r == null || r.t_open - t_up >= HystLong - 4, $sformatf(
            "member set changed: the domain went down again %0d cycles after it was raised",
            (r != null) ? r.t_open - t_up : -1
            ));
      wait_close(r, 4000, "held again", t_c);
      n_entries++;
    end
    // ---- Counts cleared, the cluster disabled ----
    env.wait_cycles(30);
    read_count(k, ent, abt);
    check(ent == n_entries && abt == 0, $sformatf(
          "CL_COUNT entries %0d aborts %0d, expected %0d and 0", ent, abt, n_entries));
    cl_wr(k, ClCmd, 32'h1);
    read_count(k, ent, abt);
    check(ent == 0 && abt == 0, $sformatf("CL_COUNT 0x%04h%04h after the clear", abt, ent));
    cl_wr(k, ClCtrl, ctrl_word(1'b0, ModeOff, cd));
    wait_mode(cd, ModeOn, "cluster disabled: the domain returns to its own target ON", 20000);
    env.wait_cycles(20);
    expect_status(k, StIdle, "disabled", 0, 0, 0);
    cl_wr(k, ClEvt, 32'h7);
    env.wr(RegIrqRaw, 32'h1 << IrqCluster);
    env.wr(RegPdWake, 32'hFFFF_FFFF);
    env.wr(RegIrqRaw, 32'h1 << IrqWake);
    settle("end");
    env.check_status();
  endtask
endclass
