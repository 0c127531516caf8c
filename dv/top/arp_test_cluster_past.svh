// A wake just past the point of no return (the cluster unit section of the specification,
// "Abort and point of no return"): the cluster domain's first switch step of the way down is
// delayed (a step delay on it, so that the step runs long), and the member's wake rises right
// after that step has started at the pins. The transition must complete: settled at the idle
// mode, last result DONE (PD_DONE bit, DONE interrupt), CL_COUNT cluster-down entries + 1 and
// CL_EVT DOWN, no abort counted; the domain then comes straight back up (its transition to ON
// opens at once) and the member follows. Each idle mode.
class arp_test_cluster_past extends arp_test_cluster_abort_base;
  localparam int unsigned StepDly = 100;

  function new(arp_env env);
    super.new(env, "cluster_past");
  endfunction

  task body();
    logic [31:0] v;
    abort_setup(ModeOff);
    for (int idle = ModeOff; idle <= ModeFullRet; idle++) begin
      arp_dom_record r;
      longint        t_m;
      int            outc;
      int            stg;
      int            first;
      string         w;
      w = $sformatf("idle %s", arp_dom_record::mode_name(idle));
      cl_wr(k, ClCtrl, ctrl_word(1'b1, idle, cd));
      // The first switch step of each leg from ON (the step table): RAM_OFF to OFF, RAM_ON_ONRET
      // to a retention mode
      first = (idle == ModeOff) ? StepRamOff : int'(arp_pkg::STEP_RAM_ON_ONRET);
      clear_step_delays(cd);
      set_step_delay(cd, first, StepDly);
      env.wr(RegPdDone, 32'hFFFF_FFFF);
      env.wr(RegIrqRaw, 32'h1);
      // Find the cycle of the first switch step with a reference run, then wake just after it
      member_down(mb0, ModeOff, {w, ": reference, member down"}, t_m);
      wait_open(cd, 20000, {w, ": reference"}, r);
      begin
        longint t_c;
        int     a_step;
        wait_close(r, 20000, {w, ": reference"}, t_c);
        n_down++;
        a_step = (r != null && r.t_first_step >= 0) ? int'(r.t_first_step - r.t_open) : 0;
        member_up(mb0, {w, ": reference, member wakes"});
        abort_run(idle, a_step + 2, w, outc, stg, r);
        check(outc == OutPast, $sformatf(
              "%s: a wake after the first switch step: outcome %0d", w, outc));
      end
      env.read(RegPdDone, v);
      check(v[cd], $sformatf("%s: no PD_DONE bit of the cluster domain", w));
      env.read(RegIrqRaw, v);
      check(v[0], $sformatf("%s: no DONE interrupt", w));
      clear_step_delays(cd);
    end
    check_counts("past the point of no return");
    finish_runs();
  endtask
endclass
