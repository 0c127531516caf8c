// Abort sweep of a dynamic-mode domain with the abort enable (specification: sequences, "Abort of a
// down leg and its undo"; registers, PD_CTRL and the abort stage of PD_STATUS): domain 0 in dynamic
// mode, abort enable set, software floor FULL_RET and then OFF; its devices and clocks answer
// DevLat cycles after each request; two settings of the idle hysteresis (8, 20) and of the SAVE,
// RESTORE and ISO delays (3 to 6 ticks, prescaler 0). A reference run (QACTIVE falls, no return)
// gives the cycles of the down leg's stages at the pins; then QACTIVE falls and rises again at
// every offset from the transition's start to past its first switch step. Each run either completes
// at the floor (past the point of no return, then back to ON) or ends ABORTED, and then, at the
// pins:
// - the reset, if it was asserted, is released only with every clock of the domain running
//   again, after the clocks opened and with isolation on;
// - after a retention save followed by the reset assertion, one restore strobe, with the clocks
//   open, after the assertion and ending before the release; no restore without that pair;
// - isolation off after the clocks opened and after the reset release; the devices exit after;
// - PD_STATUS reads settled ON, last result ABORTED and an abort stage, RST for a run whose reset
//   was asserted at the pins.
// Every floor must give at least one abort in the reset stage; FULL_RET one after a save. The
// scoreboard checks the same ordering rules at every cycle of every test.
class arp_test_abort_sweep extends arp_test_dyn_base;
  localparam int unsigned DevLat = 2;
  localparam int unsigned CtrlAbortEn = 3;  // PD_CTRL [3]: abort enable (dynamic mode)
  localparam int ResAborted = 4;  // arp_result_e ABORTED
  localparam int AbRst = 5;  // PD_STATUS [26:24]: abort stage RST

  int unsigned d;
  int          sq;
  int          n_abort;
  int          n_past;
  int unsigned hyst;

  function new(arp_env env);
    super.new(env, "abort_sweep");
  endfunction

  // Devices and clocks of d answer lat cycles after each request, never deny.
  function void dom_latency(int unsigned lat);
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[d][s].lat_min  = lat;
      env.drv.qdev[d][s].lat_max  = lat;
      env.drv.qdev[d][s].deny_pct = 0;
      env.drv.pdev[d][s].lat_min  = lat;
      env.drv.pdev[d][s].lat_max  = lat;
      env.drv.pdev[d][s].deny_pct = 0;
    end
    foreach (env.mon.dom_clks[d][i]) begin
      env.drv.cdev[env.mon.dom_clks[d][i]].lat_min  = lat;
      env.drv.cdev[env.mon.dom_clks[d][i]].lat_max  = lat;
      env.drv.cdev[env.mon.dom_clks[d][i]].deny_pct = 0;
    end
  endfunction

  task set_dyn(int floor_mode);
    logic [31:0] v;
    v              = ctrl_val(1'b1, 1'b0, floor_mode, hyst);
    v[CtrlAbortEn] = 1'b1;
    env.wr(env.regs.pd_addr(d, PdCtrl), v);
    dyn[d]     = 1'b1;
    floor_m[d] = floor_mode;
  endtask

  task wait_open(int unsigned timeout, string what, output arp_dom_record r);
    int unsigned n;
    n = 0;
    while (env.mon.rec[d] == null && n < timeout) begin
      env.wait_cycles(1);
      n++;
    end
    r = env.mon.rec[d];
    check(r != null, $sformatf("%s: no transition of PD%0d within %0d cycles", what, d, timeout));
  endtask

  task wait_close(arp_dom_record r, int unsigned timeout, string what);
    int unsigned n;
    n = 0;
    if (r == null) return;
    while (env.mon.rec[d] == r && n < timeout) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.mon.rec[d] != r, $sformatf(
          "%s: the transition opened at %0d still open after %0d cycles", what, r.t_open, timeout));
  endtask

  // The checks at the pins of an aborted record r (see the header).
  function void check_undo(arp_dom_record r, string what);
    bit reset_owed;
    if (r.t_rst_assert >= 0) begin
      check(r.t_rst_release > r.t_rst_assert, $sformatf(
            "%s: reset asserted at %0d, no release seen", what, r.t_rst_assert));
      check(r.t_clk_open >= 0 && r.t_clk_open <= r.t_rst_release, $sformatf(
            "%s: reset released at %0d, the domain's clocks running again from %0d",
            what,
            r.t_rst_release,
            r.t_clk_open
            ));
      check(r.t_iso_off > r.t_rst_release, $sformatf(
            "%s: isolation off at %0d, reset released at %0d", what, r.t_iso_off, r.t_rst_release));
    end
    reset_owed = r.n_save == 1 && r.t_save_fall >= 0 && r.t_rst_assert >= r.t_save_fall;
    if (reset_owed) begin
      check(
          r.n_restore == 1 && r.t_restore_rise > r.t_rst_assert &&
                r.t_restore_rise >= r.t_clk_open && r.t_restore_fall >= 0 &&
                r.t_restore_fall <= r.t_rst_release,
          $sformatf(
          {
            "%s: save %0d..%0d, reset %0d, clocks open %0d, release %0d: restores %0d ",
            "(%0d..%0d), expected one with the clocks open before the release"
          },
          what,
          r.t_save_rise,
          r.t_save_fall,
          r.t_rst_assert,
          r.t_clk_open,
          r.t_rst_release,
          r.n_restore,
          r.t_restore_rise,
          r.t_restore_fall
          ));
    end else begin
      check(r.n_restore == 0, $sformatf(
            "%s: %0d restore strobes with no save followed by reset (saves %0d, reset %0d)",
            what,
            r.n_restore,
            r.n_save,
            r.t_rst_assert
            ));
    end
    if (r.t_iso_on >= 0) begin
      check(
          r.t_iso_off > r.t_iso_on && (r.t_clk_stopped < 0 || (r.t_clk_open >= 0 &&
                                                               r.t_iso_off >= r.t_clk_open)),
          $sformatf(
          "%s: isolation off at %0d, clocks stopped %0d, open again %0d",
          what,
          r.t_iso_off,
          r.t_clk_stopped,
          r.t_clk_open
          ));
      check(
          r.t_dev_exit_req < 0 || r.t_dev_exit_req >= r.t_iso_off, $sformatf(
          "%s: device exit at %0d before isolation off at %0d", what, r.t_dev_exit_req, r.t_iso_off
          ));
    end
  endfunction

  // One floor mode: the reference run, then the sweep.
  task one_floor(int floor_mode);
    arp_dom_record        r;
    string                w;
    int                   a_step;
    int                   n_rst;
    int                   n_rst_save;
    logic          [31:0] v;
    w = $sformatf("hysteresis %0d floor %s", hyst, arp_dom_record::mode_name(floor_mode));
    set_dyn(floor_mode);
    set_slot_act(d, sq, ModeOn);
    wait_mode(d, ModeOn, {w, ": QACTIVE high"}, 20000);
    // Reference: QACTIVE falls and stays low
    set_slot_act(d, sq, -1);
    wait_open(20000, {w, ": reference"}, r);
    wait_close(r, 20000, {w, ": reference"});
    if (r == null) return;
    check(
        r.to_mode == floor_mode && r.t_rst_assert >= 0 && r.t_first_step >= 0 &&
              (floor_mode != ModeFullRet || r.n_save == 1),
        $sformatf("%s: reference transition %s", w, r.sprint()));
    a_step = int'(r.t_first_step - r.t_open);
    $display({"ABORT %s %s: from the transition's start: clock stop %0d, isolation %0d, save ",
              "%0d, reset %0d, first switch step %0d"}, CFG_NAME, w, r.t_clk_stop_req - r.t_open,
               r.t_iso_on - r.t_open, (r.n_save > 0) ? r.t_save_rise - r.t_open : -1,
               r.t_rst_assert - r.t_open, a_step);
    set_slot_act(d, sq, ModeOn);
    wait_mode(d, ModeOn, {w, ": reference, back to ON"}, 20000);
    n_rst      = 0;
    n_rst_save = 0;
    for (int o = 0; o <= a_step + 2; o++) begin
      string what;
      int    cur;
      int    res;
      int    stage;
      what = $sformatf("%s offset %0d", w, o);
      env.wait_cycles(hyst + 20);
      set_slot_act(d, sq, -1);
      wait_open(20000, what, r);
      if (r == null) return;
      env.wait_cycles(o);
      set_slot_act(d, sq, ModeOn);
      wait_close(r, 20000, what);
      if (r.to_mode == ModeOn && r.from_mode == ModeOn && r.tuples.size() == 0 && !r.denied) begin
        n_abort++;
        env.wait_cycles(10);
        env.read(env.regs.pd_addr(d, PdStatus), v);
        cur   = v[1:0];
        res   = {v[15], v[7:6]};
        stage = v[26:24];
        check(cur == ModeOn && res == ResAborted && stage >= 1, $sformatf(
              "%s: cancelled at the pins, PD_STATUS 0x%08h (expected ON, ABORTED, a stage)", what, v
              ));
        check(r.t_rst_assert < 0 || stage == AbRst, $sformatf(
              "%s: reset asserted at the pins, abort stage %0d", what, stage));
        check_undo(r, what);
        if (stage == AbRst) begin
          n_rst++;
          if (r.n_save == 1 && r.t_rst_assert >= r.t_save_fall) n_rst_save++;
        end
        $display("ABORT %s %s: ABORTED, stage %0d, reset %0d, clocks open %0d, restore %0d, %s%0d",
                 CFG_NAME, what, stage, r.t_rst_assert, r.t_clk_open, r.t_restore_rise, "release ",
                 r.t_rst_release);
      end else begin
        check(r.from_mode == ModeOn && r.to_mode == floor_mode, $sformatf(
              "%s: unexpected outcome %s", what, r.sprint()));
        n_past++;
        wait_mode(d, ModeOn, {what, ": back to ON"}, 20000);
      end
    end
    $display("ABORT %s %s: %0d aborts in the reset stage, %0d of them after a save", CFG_NAME, w,
             n_rst, n_rst_save);
    check(n_rst > 0, $sformatf("%s: no offset cancelled the transition in its reset stage", w));
    check(floor_mode != ModeFullRet || n_rst_save > 0, $sformatf(
          "%s: no reset-stage abort after a retention save", w));
  endtask

  task body();
    setup_default();
    all_inactive();
    d  = 0;
    sq = -1;
    for (int s = 0; s < NUM_SLOT; s++) if (slot_type(d, s) == SlotQ && sq < 0) sq = s;
    check(sq >= 0, "domain 0 needs a Q-Channel slot");
    if (sq < 0) return;
    env.wr(RegDlyPrescale, 32'h0);
    dom_latency(DevLat);
    n_abort = 0;
    n_past  = 0;
    // Hysteresis and the SAVE, RESTORE and ISO delays in ticks, per setting
    for (int k = 0; k < 2; k++) begin
      hyst = (k == 0) ? 8 : 20;
      set_step_delay(d, StepSave, (k == 0) ? 5 : 3);
      set_step_delay(d, StepRestore, (k == 0) ? 3 : 6);
      set_step_delay(d, StepIso, (k == 0) ? 4 : 6);
      one_floor(ModeFullRet);
      one_floor(ModeOff);
    end
    $display("ABORT %s: %0d runs aborted, %0d past the point of no return", CFG_NAME, n_abort,
             n_past);
    check(n_abort > 0 && n_past > 0, "the sweep must give both outcomes");
    set_ctrl(d, 1'b0);
    settle("end");
  endtask
endclass
