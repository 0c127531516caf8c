// Base of the cluster abort tests (the cluster unit section of the specification, "Abort and
// point of no return"; the policy unit's "Abort"; the sequencer's "Cancel"): cluster 0 with one
// member, residency hysteresis 1; one run puts the member down, waits for the cluster domain's
// transition down to open at the pins and raises the member's wake a chosen number of cycles
// later. The outcome is read from the pins and PD_STATUS: ABORTED (back at ON with no switch
// step, last result ABORTED, an abort stage) or past the point of no return (the transition
// completes at the idle mode, DONE, and the next transition to ON opens at once).
//
// Point of no return, checked on every run: a wake reaches the cluster domain's policy unit
// through the wake synchronizer, the member's target, the dependency matrix's raise and the
// policy unit's cancel flop, at most CancelMax cycles after the pin's edge; so a transition whose
// first switch step starts later than that must be cancelled, and one whose first switch step
// started before the wake edge must not be.
class arp_test_cluster_abort_base extends arp_test_cluster_base;
  localparam int CancelMax = 10;
  localparam int OutAborted = 0;
  localparam int OutPast = 1;
  localparam int OutOther = 2;

  int unsigned k;
  int unsigned cd;
  int unsigned mb0;
  int          n_aborted;  // ABORTED outcomes seen (CL_COUNT aborts expected)
  int          n_down;  // cluster-down entries (CL_COUNT entries expected)

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  // Cluster 0 with its first member only, hysteresis 1, idle mode idle; held down at the end.
  task abort_setup(int idle);
    logic [31:0] mb;
    setup_default();
    env.drv.set_dev_behaviour(0, 0, 0);
    env.drv.set_brg_behaviour(0, 0, 0);
    env.drv.set_clk_behaviour(0, 0, 0, 1'b0);
    env.drv.set_seg_behaviour(0, 0, 0, 0);
    all_inactive();
    env.wr(RegDlyPrescale, 32'h0);
    k = 0;
    layout(k, cd, mb);
    mb0 = 0;
    while (!mb[mb0]) mb0++;
    n_aborted = 0;
    n_down    = 0;
    cl_setup(k, cd, 32'h1 << mb0, idle, 1);
    wait_mode(cd, idle, "enabled with the member down", 20000);
    n_down++;
    member_up(mb0, "first wake");
  endtask

  // The stage the pins of a cancelled record r show: the last ordering stage whose output
  // reached them (reset asserted, save strobe, isolation, clock stop request, device entry).
  function int pin_stage(arp_dom_record r);
    if (r.t_rst_assert >= 0) return AbRst;
    if (r.n_save > 0) return AbSave;
    if (r.t_iso_on >= 0) return AbIso;
    if (r.t_clk_stop_req >= 0) return AbClkStop;
    return AbDevch;
  endfunction

  // One run: member down with the cluster domain ON; off cycles after the cluster domain's
  // transition opens at the pins, the member's wake rises. Returns the outcome, the abort stage
  // PD_STATUS reports (ABORTED) and the cluster domain's record down. Ends with the member ON.
  task abort_run(int idle, int off, string what, output int outcome, output int stage,
                 output arp_dom_record r);
    longint        t_m;
    longint        t_w;
    longint        t_c;
    int            cur;
    int            tgt;
    int            res;
    arp_dom_record r2;
    string         outcome_name;
    outcome = OutOther;
    stage   = -1;
    member_down(mb0, ModeOff, {what, ": member down"}, t_m);
    wait_open(cd, 20000, {what, ": the cluster domain's transition down"}, r);
    if (r == null) return;
    env.wait_cycles(off);
    t_w = env.cycle();
    wake(mb0, 1'b1);
    wait_close(r, 20000, what, t_c);
    if (t_c < 0) return;
    if (r.from_mode == ModeOn && r.to_mode == ModeOn && !r.denied && r.tuples.size() == 0) begin
      outcome = OutAborted;
      n_aborted++;
      // Read once the member is ON (the raise bit then has its settled value)
      wait_mode(mb0, ModeOn, {what, ": member ON after the abort"}, 20000);
      env.wait_cycles(20);
      pd_status(cd, cur, tgt, res, stage);
      check(cur == ModeOn && res == ResAborted, $sformatf(
            "%s: cancelled at the pins, PD_STATUS mode %0d result %0d (expected ON, ABORTED)",
            what,
            cur,
            res
            ));
      // The stage the pins show, or the next one when its first output had not reached them
      check(stage == pin_stage(r) || stage == pin_stage(r) + 1 || (pin_stage(r
            ) == AbIso && idle != ModeFullRet && stage == AbRst), $sformatf(
            "%s: abort stage %0d, the pins show stage %0d", what, stage, pin_stage(r)));
    end else if (r.from_mode == ModeOn && r.to_mode == idle) begin
      outcome = OutPast;
      n_down++;
      // Straight back up: the next transition, to ON, opens at once
      wait_open(cd, 200, {what, ": back up after the point of no return"}, r2);
      check(r2 == null || (r2.from_mode == idle && r2.t_open - t_c <= 40), $sformatf(
            "%s: the cluster domain's transition to ON opened %0d cycles after it reached %s",
            what,
            (r2 != null) ? r2.t_open - t_c : -1,
            arp_dom_record::mode_name(
                idle
            )
            ));
      env.cov.clu_cov.past++;
    end else begin
      check(1'b0, $sformatf("%s: unexpected outcome %s", what, r.sprint()));
    end
    // Point of no return
    if (outcome == OutPast) begin
      check(r.t_first_step >= 0 && r.t_first_step - t_w <= CancelMax, $sformatf(
            {
              "%s: the transition's first switch step came %0d cycles after the wake ",
              "(more than %0d): it should have been cancelled"
            },
            what,
            r.t_first_step - t_w,
            CancelMax
            ));
    end
    if (outcome == OutAborted) begin
      check(r.t_open <= t_w, $sformatf("%s: cancelled before the wake", what));
    end
    outcome_name = (outcome == OutAborted) ? "ABORTED" : "?";
    if (outcome == OutPast) outcome_name = "past the point of no return";
    $display("CLUSTER %s %s: wake %0d cycles after the transition opened: %s, stage %0d", CFG_NAME,
             what, off, outcome_name, stage);
    wait_mode(mb0, ModeOn, {what, ": member ON"}, 20000);
  endtask

  // CL_COUNT, CL_EVT and IRQ_RAW bit 18 after the runs: the counts expected; then cleared.
  task check_counts(string what);
    int          ent;
    int          abt;
    logic [31:0] v;
    env.wait_cycles(20);
    read_count(k, ent, abt);
    check(ent == n_down && abt == n_aborted, $sformatf(
          "%s: CL_COUNT entries %0d aborts %0d, expected %0d and %0d",
          what,
          ent,
          abt,
          n_down,
          n_aborted
          ));
    cl_rd(k, ClEvt, v);
    check(v[EvtAbort] == (n_aborted > 0) && v[EvtDown] == (n_down > 0), $sformatf(
          "%s: CL_EVT 0x%08h", what, v));
    env.read(RegIrqRaw, v);
    check(v[IrqCluster], $sformatf("%s: IRQ_RAW 0x%08h without CLUSTER", what, v));
  endtask

  task finish_runs();
    cl_wr(k, ClEvt, 32'h7);
    env.wr(RegIrqRaw, 32'h1 << IrqCluster);
    env.wr(RegPdWake, 32'hFFFF_FFFF);
    env.wr(RegIrqRaw, 32'h1 << IrqWake);
    settle("end");
    env.check_status();
  endtask
endclass
