// Abort in the device channel entry (the cluster unit section of the specification, "Abort and
// point of no return"; the policy unit's "Abort"): the cluster domain's devices answer its entry
// only after DevLat cycles; the member's wake during the entry cancels the transition: the entry
// is answered, every slot exits (in reverse chain order in sequencer mode), no clock stop is
// requested, the domain stays ON with last result ABORTED and abort stage DEVCH, no PD_DONE or
// PD_DENY bit, and the cluster counts an abort (CL_COUNT, CL_EVT ABORT, IRQ_RAW bit 18). Both
// distributor modes, each idle mode. A device that denies while the abort is pending: DENIED.
// Two members waking in the same cycle during the entry count one abort.
class arp_test_cluster_devch extends arp_test_cluster_abort_base;
  localparam int unsigned DevLat = 40;

  function new(arp_env env);
    super.new(env, "cluster_devch");
  endfunction

  task body();
    int                   outc;
    int                   stg;
    arp_dom_record        r;
    logic          [31:0] v;
    abort_setup(ModeOff);
    for (int run = 0; run < 6; run++) begin
      int    idle;
      bit    seqm;
      string w;
      idle = run % 3;
      seqm = (run >= 3);
      w = $sformatf("idle %s, %s mode", arp_dom_record::mode_name(idle),
                    seqm ? "sequencer" : "expander");
      cl_wr(k, ClCtrl, ctrl_word(1'b1, idle, cd));
      set_ctrl(cd, 1'b0, ModeOff, 8, seqm);
      dom_latency(cd, DevLat, 0);
      env.wr(RegPdDone, 32'hFFFF_FFFF);
      env.wr(RegPdDeny, 32'hFFFF_FFFF);
      abort_run(idle, 5, w, outc, stg, r);
      check(outc == OutAborted && stg == AbDevch, $sformatf(
            "%s: a wake during the device entry: outcome %0d stage %0d, expected ABORTED, DEVCH",
            w,
            outc,
            stg
            ));
      check(r != null && r.t_clk_stop_req < 0 && r.t_iso_on < 0, $sformatf(
            "%s: clock stop or isolation in a transition cancelled in its device entry", w));
      env.read(RegPdDone, v);
      check(!v[cd], $sformatf("%s: PD_DONE bit of the cluster domain after an abort", w));
      env.read(RegPdDeny, v);
      check(!v[cd], $sformatf("%s: PD_DENY bit of the cluster domain after an abort", w));
    end
    check_counts("device entry aborts");
    // A deny takes precedence over a pending abort
    set_ctrl(cd, 1'b0, ModeOff, 8, 1'b0);
    env.drv.qdev[cd][0].deny_pct = 100;
    env.drv.pdev[cd][0].deny_pct = 100;
    begin
      longint t_m;
      longint t_c;
      int     cur;
      int     tgt;
      int     res;
      member_down(mb0, ModeOff, "deny: member down", t_m);
      wait_open(cd, 20000, "deny: the cluster domain's entry", r);
      env.wait_cycles(5);
      wake(mb0, 1'b1);
      wait_close(r, 20000, "deny", t_c);
      env.wait_cycles(10);
      pd_status(cd, cur, tgt, res, stg);
      check(r != null && r.denied && res == ResDenied, $sformatf(
            "a deny with an abort pending: result %0d, expected DENIED", res));
      wait_mode(mb0, ModeOn, "deny: member ON", 20000);
    end
    env.drv.qdev[cd][0].deny_pct = 0;
    env.drv.pdev[cd][0].deny_pct = 0;
    // Two members waking in the same cycle during the entry: one abort
    if (NumMember >= 2) begin
      logic        [31:0] mb;
      int unsigned        m1;
      int                 ent;
      int                 abt;
      int                 ent2;
      int                 abt2;
      bit                 e;
      layout(k, cd, mb);
      m1 = mb0 + 1;
      while (!mb[m1]) m1++;
      dep(m1, 32'h1 << cd, e);
      set_wake_mask(m1, 32'h1 << wake_of(m1));
      set_ctrl(m1, 1'b1, ModeOff, 8);
      cl_wr(k, ClMembers, (32'h1 << mb0) | (32'h1 << m1));
      members[k] = (32'h1 << mb0) | (32'h1 << m1);
      read_count(k, ent, abt);
      begin
        longint t_m;
        longint t_c;
        member_down(mb0, ModeOff, "two members: first down", t_m);
        wait_open(cd, 20000, "two members: the cluster domain's entry", r);
        env.wait_cycles(5);
        wake(mb0, 1'b1);
        wake(m1, 1'b1);
        wait_close(r, 20000, "two members", t_c);
        wait_mode(mb0, ModeOn, "two members: first ON", 20000);
        wait_mode(m1, ModeOn, "two members: second ON", 20000);
      end
      env.wait_cycles(20);
      read_count(k, ent2, abt2);
      check(abt2 == abt + 1 && ent2 == ent, $sformatf(
            "two members waking in one cycle: aborts %0d -> %0d, entries %0d -> %0d",
            abt,
            abt2,
            ent,
            ent2
            ));
      expect_status(k, StRun, "two members up", 0, 0, 0);
      wake(m1, 1'b0);
    end
    finish_runs();
  endtask
endclass
