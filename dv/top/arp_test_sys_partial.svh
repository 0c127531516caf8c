// Partial entries (specification: system power-state controller section, "Controller states",
// "Errors"): a device deny of one domain's entry makes it leave the move, in both settings of
// SYS_CTRL.PARTIAL_BACK, for the sleep entry and for a software move: (a) sleep entry, holding:
// the acknowledge rises with the denied domain still ON and released, SYS_PARTIAL names it alone,
// PARTIAL event, sleep and partial entries counted, a SYS_CMD during the handshake refused, then a
// wake; (b) sleep entry, returning: the acknowledge rises and the exit to the wake row starts at
// once (cause [20]), partial counted, no sleep counted; (c) software move, holding: MOVE_DONE and
// PARTIAL, the row reached by the others; (d) software move, returning: the wake row of the
// target row loaded as a return, MOVE_DONE after it. Every domain's transitions, the
// acknowledge and the registers are checked against the models.
class arp_test_sys_partial extends arp_test_sys_base;
  int unsigned dd;  // the domain whose entry is denied

  function new(arp_env env);
    super.new(env, "sys_partial");
  endfunction

  // The next entry of domain dd is denied by its slot 0 device (a Q-Channel slot at reset).
  function void deny_next();
    env.drv.qdev[dd][0].force_next = 1;
    env.drv.pdev[dd][0].force_next = 1;
  endfunction

  task body();
    logic [31:0] all;
    all = 32'((64'd1 << NUM_PD) - 1);
    dd  = NUM_PD - 1;
    setup_default();
    // Row 0: every domain ON (the wake row of both); row 1: every domain OFF
    masks[0]    = all;
    masks[1]    = all;
    wake_row[0] = 0;
    wake_row[1] = 0;
    for (int d = 0; d < NUM_PD; d++) begin
      modes[0][d] = ModeOn;
      modes[1][d] = ModeOff;
    end
    write_row(0);
    write_row(1);
    sys_cmd(0);
    wait_sys_idle("every domain ON");
    enable_cause(CauseWake);
    for (int pb = 0; pb < 2; pb++) begin
      string w;
      w = $sformatf("sleep entry, PARTIAL_BACK %0d", pb);
      sys_ctrl(1'b1, pb[0], 1);
      wait_sys_idle({w, ": idle"});
      deny_next();
      env.drv.sleep_req(1'b1);
      wait_ack(1'b1, {w, ": acknowledge"});
      if (pb == 0) begin
        wait_sys_sleep({w, ": asleep, partial"});
        check(env.mon.settled[dd] == ModeOn, $sformatf(
              "%s: denied PD%0d at %0d, not ON", w, dd, env.mon.settled[dd]));
        check_row_at_pins(1, {w, ": asleep"}, 32'h1 << dd);
        check_sys({w, ": asleep"});
        // Refused during the handshake
        sys_cmd(0);
        env.wait_cycles(40);
        check_sys({w, ": command refused"});
        apply_cause(CauseWake);
      end
      wait_ack(1'b0, {w, ": acknowledge fall"});
      check_row_at_pins(0, {w, ": wake row"});
      env.drv.sleep_req(1'b0);
      remove_cause(CauseWake);
      wait_sys_idle({w, ": idle after"});
      check_sys({w, ": after"});
      settle({w, ": settled"});
      env.check_status();
      clear_evt();
    end
    sys_ctrl(1'b0, 1'b0, 0);
    for (int pb = 0; pb < 2; pb++) begin
      string w;
      w = $sformatf("software move, PARTIAL_BACK %0d", pb);
      sys_ctrl(1'b0, pb[0], 0);
      sys_cmd(0);
      wait_sys_idle({w, ": every domain ON"});
      clear_evt();
      deny_next();
      sys_cmd(1);
      wait_sys_idle({w, ": move done"});
      if (pb == 0) begin
        check(env.mon.settled[dd] == ModeOn, $sformatf(
              "%s: denied PD%0d at %0d, not ON", w, dd, env.mon.settled[dd]));
        check_row_at_pins(1, {w, ": row reached"}, 32'h1 << dd);
      end else begin
        check_row_at_pins(0, {w, ": returned to the wake row"});
      end
      check_sys({w, ": after"});
      settle({w, ": settled"});
      env.check_status();
      clear_evt();
    end
    check(
        env.model.sys.cov_partial[0] == 1 && env.model.sys.cov_partial[1] == 1 &&
          env.model.sys.cov_partial[2] == 1 && env.model.sys.cov_partial[3] == 1,
        $sformatf(
        "partial outcomes seen by the model %0d %0d %0d %0d, one each expected",
        env.model.sys.cov_partial[0],
        env.model.sys.cov_partial[1],
        env.model.sys.cov_partial[2],
        env.model.sys.cov_partial[3]
        ));
  endtask
endclass
