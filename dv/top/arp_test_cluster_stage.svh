// Abort in each of the sequencer's ordering stages before the first switch step (the cluster unit
// section of the specification, "Abort and point of no return"; the sequencer's "Cancel"): the
// cluster domain's devices answer at once, its clock Q-Channels after ClkLat cycles (clock stop
// stage), its isolation and retention save delays are StageDly ticks (isolation and save stages),
// the reset stage lasts as long as the reset acknowledge. A reference run without a wake gives
// the cycles at which each stage starts at the pins; then the member's wake is raised so that the
// cancel lands in the middle of the clock stop, isolation and save stages, and at every cycle
// from before the reset assertion to the first switch step. Each run must end ABORTED with the
// stage it was taken in (PD_STATUS [26:24]), the stages undone in reverse order (the
// scoreboard's ordering checks), or, once the first switch step has started, complete and come
// straight back up; the outcomes must follow the stage order over the offsets, every stage must
// be seen, and the point of no return holds on every run. Idle modes FULL_RET (with its save
// stage) and OFF.
class arp_test_cluster_stage extends arp_test_cluster_abort_base;
  localparam int unsigned ClkLat = 30;
  localparam int unsigned StageDly = 30;

  function new(arp_env env);
    super.new(env, "cluster_stage");
  endfunction

  // Rank of an outcome in the stage order (past the point last).
  function int rank(int outc, int stg);
    if (outc == OutPast) return 10;
    if (outc == OutAborted) return stg;
    return -1;
  endfunction

  task one_mode(int idle);
    arp_dom_record r;
    longint        t_m;
    longint        t_c;
    int            a_clk;
    int            a_iso;
    int            a_save;
    int            a_rst;
    int            a_step;
    int            offs      [$];
    int            need      [$];
    int            seen      [6];
    int            last_rank;
    string         w;
    w = $sformatf("idle %s", arp_dom_record::mode_name(idle));
    cl_wr(k, ClCtrl, ctrl_word(1'b1, idle, cd));
    dom_latency(cd, 0, ClkLat);
    set_step_delay(cd, StepIso, StageDly);
    set_step_delay(cd, StepSave, StageDly);
    // Reference: no wake
    member_down(mb0, ModeOff, {w, ": reference, member down"}, t_m);
    wait_open(cd, 20000, {w, ": reference"}, r);
    wait_close(r, 20000, {w, ": reference"}, t_c);
    if (r == null || t_c < 0) return;
    n_down++;
    check(
        r.to_mode == idle && r.t_clk_stop_req >= 0 && r.t_iso_on >= 0 && r.t_rst_assert >= 0 &&
              r.t_first_step >= 0 && (idle != ModeFullRet || r.n_save == 1),
        $sformatf("%s: reference transition %s", w, r.sprint()));
    a_clk  = int'(r.t_clk_stop_req - r.t_open);
    a_iso  = int'(r.t_iso_on - r.t_open);
    a_save = (r.n_save > 0) ? int'(r.t_save_rise - r.t_open) : a_iso + 1 + int'(StageDly);
    a_rst  = int'(r.t_rst_assert - r.t_open);
    a_step = int'(r.t_first_step - r.t_open);
    $display({"CLUSTER %s %s: stages at the pins from the entry: clock stop %0d, isolation %0d, ",
              "%s%0d, reset %0d, first switch step %0d"}, CFG_NAME, w, a_clk, a_iso,
               (r.n_save > 0) ? "save " : "(no save) ", a_save, a_rst, a_step);
    member_up(mb0, {w, ": reference, member wakes"});
    // Offsets: the cancel (about CancelMax / 2 cycles after the wake) in the middle of each
    // stage, then every cycle around the reset stage, then past the first switch step
    offs.push_back((a_clk + a_iso) / 2 - 5);
    need.push_back(AbClkStop);
    offs.push_back((a_iso + ((idle == ModeFullRet) ? a_save : a_rst)) / 2 - 5);
    need.push_back(AbIso);
    if (idle == ModeFullRet) begin
      offs.push_back((a_save + a_rst) / 2 - 5);
      need.push_back(AbSave);
    end
    for (int o = a_rst - CancelMax - 2; o <= a_step + 1; o++) begin
      offs.push_back(o);
      need.push_back(-1);
    end
    offs.push_back(a_step + 3);
    need.push_back(10);
    foreach (seen[i]) seen[i] = 0;
    last_rank = -1;
    foreach (offs[i]) begin
      int outc;
      int stg;
      int rk;
      abort_run(idle, (offs[i] < 0) ? 0 : offs[i], $sformatf("%s offset %0d", w, offs[i]), outc,
                stg, r);
      rk = rank(outc, stg);
      if (outc == OutAborted && stg >= 0 && stg < 6) seen[stg]++;
      if (need[i] >= 0) begin
        check(rk == need[i], $sformatf(
              "%s: wake at offset %0d: outcome rank %0d (stage %0d), expected %0d",
              w,
              offs[i],
              rk,
              stg,
              need[i]
              ));
      end
      // Over the scan the outcomes follow the stage order
      if (i > 0 && offs[i] > offs[i-1]) begin
        check(rk >= last_rank, $sformatf(
              "%s: offset %0d gave rank %0d after rank %0d at offset %0d",
              w,
              offs[i],
              rk,
              last_rank,
              offs[i-1]
              ));
      end
      last_rank = rk;
    end
    check(seen[AbRst] > 0, $sformatf("%s: no offset cancelled the transition in its reset stage", w
          ));
    set_step_delay(cd, StepIso, 0);
    set_step_delay(cd, StepSave, 0);
    dom_latency(cd, 0, 0);
  endtask

  task body();
    abort_setup(ModeFullRet);
    one_mode(ModeFullRet);
    one_mode(ModeOff);
    check_counts("sequencer stage aborts");
    finish_runs();
  endtask
endclass
