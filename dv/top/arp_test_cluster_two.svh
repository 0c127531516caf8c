// Two members waking in the same cycle with their cluster down (the cluster unit section of the
// specification: the first member up raises the cluster domain through the dependency matrix,
// the hold falls as soon as a member wants up): cluster 0 with every member of the layout (Phone
// eight, Bring-up two), all down, the cluster domain held in its idle mode. Two wake inputs rise
// in the same cycle: the cluster domain comes up once (one transition), both members come ON,
// CL_STATUS reads RUN with CL_MDOWN showing the members still down; then every member wakes at
// once, and all go down again: the cluster is held again after the hysteresis, counted once per
// entry. Each idle mode.
class arp_test_cluster_two extends arp_test_cluster_base;
  localparam int unsigned Hyst = 20;

  function new(arp_env env);
    super.new(env, "cluster_two");
  endfunction

  task body();
    int unsigned        k;
    int unsigned        cd;
    logic        [31:0] mb;
    int unsigned        ms    [$];
    int                 n_ent;
    setup_default();
    env.drv.set_dev_behaviour(0, 0, 2);
    all_inactive();
    k = 0;
    layout(k, cd, mb);
    for (int d = 0; d < NUM_PD; d++) if (mb[d]) ms.push_back(d);
    cl_setup(k, cd, mb, ModeOff, Hyst);
    wait_mode(cd, ModeOff, "enabled with every member down", 20000);
    n_ent = 1;
    for (int idle = ModeOff; idle <= ModeFullRet; idle++) begin
      arp_dom_record        r;
      arp_dom_record        r_up;
      longint               t_c;
      logic          [31:0] v;
      int                   ent;
      int                   abt;
      string                w;
      w = $sformatf("idle %s", arp_dom_record::mode_name(idle));
      cl_wr(k, ClCtrl, ctrl_word(1'b1, idle, cd));
      wait_mode(cd, idle, {w, ": held"}, 20000);
      env.wait_cycles(20);
      expect_status(k, StHold, {w, ": held"}, 1, 1, 0);
      // Two members in the same cycle
      wake(ms[0], 1'b1);
      wake(ms[ms.size()-1], 1'b1);
      wait_open(cd, 200, {w, ": cluster domain raised"}, r_up);
      wait_close(r_up, 4000, {w, ": cluster domain up"}, t_c);
      check(r_up != null && r_up.to_mode == ModeOn, {w, ": the cluster domain did not come ON"});
      wait_mode(ms[0], ModeOn, {w, ": first member ON"}, 4000);
      wait_mode(ms[ms.size()-1], ModeOn, {w, ": second member ON"}, 4000);
      check(env.mon.rec[cd] == null && env.mon.settled[cd] == ModeOn, {
            w, ": the cluster domain moved again after the two wakes"});
      env.wait_cycles(20);
      expect_status(k, StRun, {w, ": members up"}, 0, 0, 0);
      cl_rd(k, ClMdown, v);
      begin
        logic [31:0] exp_md;
        exp_md = mb & ~((32'h1 << ms[0]) | (32'h1 << ms[ms.size()-1]));
        check(v == exp_md, $sformatf("%s: CL_MDOWN 0x%08h, expected 0x%08h", w, v, exp_md));
      end
      // Every member at once, then all down
      foreach (ms[i]) wake(ms[i], 1'b1);
      foreach (ms[i]) wait_mode(ms[i], ModeOn, {w, ": every member ON"}, 4000);
      env.wait_cycles(20);
      cl_rd(k, ClMdown, v);
      check(v == 0, $sformatf("%s: CL_MDOWN 0x%08h with every member up", w, v));
      foreach (ms[i]) wake(ms[i], 1'b0);
      wait_open(cd, 20000, {w, ": last man down"}, r);
      wait_close(r, 20000, {w, ": last man down"}, t_c);
      check(r != null && r.to_mode == idle, {w, ": the cluster domain did not reach its idle mode"
            });
      foreach (ms[i]) begin
        check(env.mon.rec[ms[i]] == null && env.mon.settled[ms[i]] == ModeOff, $sformatf(
              "%s: member %0d not down when the cluster domain went down", w, ms[i]));
      end
      n_ent++;
      env.wait_cycles(20);
      read_count(k, ent, abt);
      check(ent == n_ent && abt == 0, $sformatf(
            "%s: CL_COUNT entries %0d aborts %0d, expected %0d and 0", w, ent, abt, n_ent));
    end
    cl_wr(k, ClEvt, 32'h7);
    env.wr(RegIrqRaw, 32'h1 << IrqCluster);
    env.wr(RegPdWake, 32'hFFFF_FFFF);
    env.wr(RegIrqRaw, 32'h1 << IrqWake);
    settle("end");
    env.check_status();
  endtask
endclass
