// A domain that leaves a system move in FAULT or by an abort (specification: system power-state
// controller section, "Controller states", "Errors"; policy unit, FAULT (own target OFF after it)
// and abort): the domain leaves the move, SYS_PARTIAL names it, PARTIAL at the end of the move, a
// return or a hold by SYS_CTRL.PARTIAL_BACK. Domains: P (0, dynamic mode with abort enabled,
// floor ON), C (1, a child of P outside the abort row), F (the last). FAULT by a withheld logic
// switch acknowledge (the acknowledge timeout), on F's way up (with +SYS_FAULT_DOWN: its way
// down, the two sleep cases only): (a) sleep entry, PARTIAL_BACK 0: the acknowledge rises with F
// in FAULT, asleep partial; F cleared while asleep goes OFF and stays OFF (its own target after
// the FAULT), the exit gives it the wake row's mode; (b) the same with PARTIAL_BACK 1: the return
// starts at once (cause [20]), F still in FAULT leaves the return at its load, the others at the
// wake row; (c) a software move that takes F up, PARTIAL_BACK 0: held, MOVE_DONE and PARTIAL;
// (d) the same with PARTIAL_BACK 1: the return to the wake row, F leaving it at once. Abort: P's
// entry to OFF in a software move is cancelled in its isolation step by the dependency raise of
// C, which software requests ON: P leaves the move (ABORTED), with (e) PARTIAL_BACK 0 and (f) 1.
// The FAULT is taken into the models from the secure interrupt line (only IRQ_FAULT enabled),
// which rises within three cycles of the FAULT. The acknowledge, SYS_STATUS, SYS_PARTIAL,
// SYS_COUNT, SYS_EVT, PD_STATUS and every transition are checked against the models. Cycle
// budget: a move of three domains, the timeout of 200 cycles, a clear: MoveMax per move, 5,000
// cycles per settled state.
class arp_test_sys_fault extends arp_test_sys_base;
  localparam int unsigned Timeout = 200;
  localparam int unsigned IsoTicks = 120;
  localparam int unsigned StayCycles = 200;  // F watched after its clear while asleep
  localparam int unsigned SettleMax = 5000;  // the three domains' transitions, each a few hundred
  localparam int unsigned StepLgcOn1 = 1;  // arp_step_e: STEP_LGC_ON
  localparam int unsigned FltSwLgc = 1;  // arp_flt_e: logic switch acknowledge timeout
  localparam int unsigned ResBit2 = 15;  // PD_STATUS [15]: last result bit 2 (ABORTED is 4)
  localparam int unsigned CtrlAbortEn = 3;  // PD_CTRL [3]: abort enable (dynamic mode)

  int unsigned        pd_p;
  int unsigned        pd_c;
  int unsigned        pd_f;
  logic        [31:0] rows_set;  // the domains the rows name
  // FAULT expected on f_d (armed): taken into the models at the interrupt line's rise
  bit                 f_armed;
  bit                 f_seen;
  int unsigned        f_d;
  int unsigned        f_step;
  int unsigned        n_fault;
  int unsigned        n_abort;
  bit                 down;  // +SYS_FAULT_DOWN: the sleep entry's FAULT on F's way down

  function new(arp_env env);
    super.new(env, "sys_fault");
    f_armed = 1'b0;
    f_seen  = 1'b0;
    n_fault = 0;
    n_abort = 0;
  endfunction

  // Every cycle: the secure line's rise with a FAULT armed is the FAULT (IRQ_EN has only FAULT).
  task watch_fault();
    forever begin
      env.wait_cycles(1);
      if (f_armed && env.pmu_vif.irq === 1'b1) begin
        f_armed = 1'b0;
        f_seen  = 1'b1;
        env.model.enter_fault(f_d, f_step, FltSwLgc);
        $display("%t %s: PD%0d FAULT seen at the interrupt line", $realtime, name, f_d);
      end
    end
  endtask

  function void arm_fault(int unsigned d, bit up);
    f_d                    = d;
    f_step                 = up ? StepLgcOn1 : StepLgcOff;
    f_seen                 = 1'b0;
    f_armed                = 1'b1;
    env.sb.fault_expect[d] = 1'b1;
    env.model.sys.fault_expected(d);
    for (int s = 0; s < NUM_LGC_SEG; s++) begin
      if (up) env.drv.lseg[d][s].withhold_on = (s == 0);
      else env.drv.lseg[d][s].withhold_off = 1'b1;
    end
  endfunction

  // The FAULT was seen, the domain reads FAULT with its step and code (compared with the model).
  task check_fault(string what);
    logic [31:0] v;
    check(f_seen, $sformatf("%s: no FAULT of PD%0d at the interrupt line", what, f_d));
    env.read(env.regs.pd_addr(f_d, PD_STATUS), v);
    check(v[PD_ST_FAULT], $sformatf("%s: PD%0d not in FAULT (PD_STATUS 0x%08h)", what, f_d, v));
    if (f_seen) n_fault++;
  endtask

  // The switch acknowledges again; the software clear takes the domain to OFF.
  task clear_fault(string what);
    for (int s = 0; s < NUM_LGC_SEG; s++) begin
      env.drv.lseg[f_d][s].withhold_on  = 1'b0;
      env.drv.lseg[f_d][s].withhold_off = 1'b0;
    end
    env.sb.fault_clr_pend[f_d] = 1'b1;
    env.wr(env.regs.pd_addr(f_d, PD_FAULT_CLR), 32'h1);
    wait_mode(f_d, ModeOff, {what, ": the fault clear"}, 4000);
    env.wr(REG_PD_FAULT, 32'hFFFF_FFFF);
    env.wr(REG_PD_FCLR_DONE, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
  endtask

  task check_partial(logic [31:0] exp, string what);
    check(env.model.sys.partial == exp, $sformatf(
          "%s: the model's SYS_PARTIAL 0x%08h, the case gives 0x%08h (test error or model)",
          what,
          env.model.sys.partial,
          exp
          ));
    check_sys(what);
  endtask

  // Sleep entry to row 1 (every row domain OFF) with F's switch-off withheld.
  task sleep_fault(bit pb);
    string w;
    w = $sformatf("sleep entry with a FAULT on F's way %s, PARTIAL_BACK %0d", down ? "down" : "up",
                  pb);
    sys_ctrl(1'b1, pb, 1);
    enable_cause(CauseWake);
    wait_sys_idle({w, ": idle"});
    clear_evt();
    arm_fault(pd_f, !down);
    env.drv.sleep_req(1'b1);
    wait_ack(1'b1, {w, ": acknowledge"});
    if (!pb) begin
      wait_sys_sleep({w, ": asleep, partial"});
      check_fault(w);
      check_row_at_pins(1, {w, ": asleep"}, 32'h1 << pd_f);
      check_partial(32'h1 << pd_f, {w, ": asleep"});
      // Cleared while asleep: F is OFF and released (its own target after the FAULT is OFF);
      // the exit's load gives it the wake row's mode
      clear_fault(w);
      env.wait_cycles(StayCycles);
      check(env.mon.rec[pd_f] == null && env.mon.settled[pd_f] == ModeOff, $sformatf(
            "%s: F left OFF after its fault clear while asleep (at %0d, record open %0b)",
            w,
            env.mon.settled[pd_f],
            env.mon.rec[pd_f] != null
            ));
      check_sys({w, ": cleared while asleep"});
      clear_evt();
      apply_cause(CauseWake);
      wait_ack(1'b0, {w, ": acknowledge fall"});
      check_row_at_pins(0, {w, ": wake row, F included"});
    end else begin
      wait_ack(1'b0, {w, ": acknowledge fall after the return"});
      check_fault(w);
      check_row_at_pins(0, {w, ": returned to the wake row"}, 32'h1 << pd_f);
    end
    env.drv.sleep_req(1'b0);
    remove_cause(CauseWake);
    wait_sys_idle({w, ": idle after"});
    check_partial(32'h1 << pd_f, {w, ": after"});
    if (pb) clear_fault(w);
    settle({w, ": settled"}, SettleMax);
    env.check_status();
    clear_evt();
  endtask

  // Software move to row r whose F is ON, with F's switch-on withheld (F OFF before).
  task move_fault(bit pb, int r);
    string w;
    w = $sformatf("software move with a FAULT, PARTIAL_BACK %0d", pb);
    sys_ctrl(1'b0, pb, 0);
    check(env.mon.settled[pd_f] == ModeOff, {w, ": F not OFF before (test error)"});
    clear_evt();
    arm_fault(pd_f, 1'b1);
    sys_cmd(r);
    wait_sys_idle({w, ": move done"});
    check_fault(w);
    if (!pb) check_row_at_pins(r, {w, ": row reached but F"}, 32'h1 << pd_f);
    else check_row_at_pins(wake_row[r], {w, ": returned to the wake row but F"}, 32'h1 << pd_f);
    check_partial(32'h1 << pd_f, {w, ": after"});
    clear_fault(w);
    settle({w, ": settled"}, SettleMax);
    env.check_status();
    clear_evt();
  endtask

  // Software move to row 3 (P and F OFF); P's entry aborted by C's raise in its isolation step.
  task move_abort(bit pb);
    string        w;
    logic  [31:0] v;
    w = $sformatf("software move with an abort, PARTIAL_BACK %0d", pb);
    sys_ctrl(1'b0, pb, 0);
    sys_cmd(0);
    wait_sys_idle({w, ": every row domain ON"});
    req(pd_c, ModeOff);
    settle({w, ": C OFF"}, SettleMax);
    clear_evt();
    env.wr(REG_PD_DONE, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    sys_cmd(3);
    `ARP_WAIT_UNTIL(env.mon.rec[pd_p] != null, StepMax, {w, ": P's entry started at the pins"})
    req(pd_c, ModeOn);
    wait_sys_idle({w, ": move done"});
    // C comes up behind P's abort (the move does not wait for it: C is outside the row)
    wait_mode(pd_c, ModeOn, {w, ": C ON"}, StepMax);
    check(
        env.mon.settled[pd_p] == ModeOn && env.mon.settled[pd_c] == ModeOn, $sformatf(
        "%s: P at %0d, C at %0d, both ON expected", w, env.mon.settled[pd_p], env.mon.settled[pd_c]
        ));
    env.read(env.regs.pd_addr(pd_p, PD_STATUS), v);
    check(v[ResBit2] && v[PD_ST_RESULT_LSB+:2] == 2'b00, $sformatf(
          "%s: P's last result not ABORTED (PD_STATUS 0x%08h)", w, v));
    if (v[ResBit2]) n_abort++;
    if (!pb) check(env.mon.settled[pd_f] == ModeOff, {w, ": F not at row 3's OFF"});
    else check_row_at_pins(0, {w, ": returned to the wake row"});
    check_partial(32'h1 << pd_p, {w, ": after"});
    settle({w, ": settled"}, SettleMax);
    env.check_status();
    clear_evt();
  endtask

  task body();
    bit err;
    pd_p     = 0;
    pd_c     = 1;
    pd_f     = NUM_PD - 1;
    rows_set = (32'h1 << pd_p) | (32'h1 << pd_c) | (32'h1 << pd_f);
    down     = $test$plusargs("SYS_FAULT_DOWN");
    setup_default();
    env.wr(REG_ACK_TIMEOUT, 32'(Timeout));
    env.wr(REG_IRQ_EN, 32'h1 << IRQ_FAULT);
    fork
      watch_fault();
    join_none
    // Row 0 (the wake row of every row): P and C ON, F OFF (ON with down); row 1 (the sleep
    // row): P and C OFF, F ON (OFF with down); row 2: P and C MEM_RET, F ON; row 3: P and F OFF
    // (C outside)
    for (int r = 0; r < 4; r++) begin
      masks[r]    = rows_set;
      wake_row[r] = 0;
    end
    masks[3] = rows_set & ~(32'h1 << pd_c);
    for (int d = 0; d < NUM_PD; d++) begin
      modes[0][d] = (d == pd_f && !down) ? ModeOff : ModeOn;
      modes[1][d] = (d == pd_f && !down) ? ModeOn : ModeOff;
      modes[2][d] = (d == pd_f) ? ModeOn : ModeMemRet;
      modes[3][d] = ModeOff;
    end
    for (int r = 0; r < 4; r++) write_row(r);
    sys_cmd(0);
    wait_sys_idle("row 0");
    sleep_fault(1'b0);
    sleep_fault(1'b1);
    if (down) begin
      check(n_fault == 2, $sformatf("cases provoked: %0d FAULTs of 2", n_fault));
      return;
    end
    // F is OFF after the clear, P and C ON
    move_fault(1'b0, 2);
    move_fault(1'b1, 2);
    // Abort: C a child of P; P in dynamic mode with the abort enabled, floor ON, a long
    // isolation step so that C's request reaches it before the point of no return
    dep(pd_c, 32'h1 << pd_p, err);
    check(!err, "dependency row of C refused");
    env.wr(env.regs.pd_addr(pd_p, PdCtrl), ctrl_val(1'b1, 1'b0, ModeOn, 8
           ) | (32'h1 << CtrlAbortEn));
    dyn[pd_p]     = 1'b1;
    floor_m[pd_p] = ModeOn;
    set_step_delay(pd_p, StepIso, IsoTicks);
    move_abort(1'b0);
    move_abort(1'b1);
    check(n_fault == 4 && n_abort == 2, $sformatf(
          "cases provoked: %0d FAULTs of 4, %0d aborts of 2", n_fault, n_abort));
    check(
        env.model.sys.cov_partial[0] == 1 && env.model.sys.cov_partial[1] == 1 &&
          env.model.sys.cov_partial[2] == 2 && env.model.sys.cov_partial[3] == 2,
        $sformatf(
        "partial outcomes seen by the model %0d %0d %0d %0d, expected 1 1 2 2",
        env.model.sys.cov_partial[0],
        env.model.sys.cov_partial[1],
        env.model.sys.cov_partial[2],
        env.model.sys.cov_partial[3]
        ));
  endtask
endclass
