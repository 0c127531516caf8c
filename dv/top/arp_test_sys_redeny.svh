// A deny right before a return (specification: system power-state controller section, "System
// target of a policy unit", "Controller states"): with SYS_CTRL.PARTIAL_BACK set, a software move
// to a row that holds one domain alone, whose entry is denied by its device; the move completes
// with that deny and its return is loaded in the next cycle. (a) The return's wake row gives the
// denied domain another mode: the load clears the domain's drop, so it follows the return to that
// mode; MOVE_DONE and PARTIAL, SYS_PARTIAL names the domain, one partial entry. (b) The same
// domain's entry is denied again in the return: a second drop, the return ends with the domain
// left at ON (no further return), MOVE_DONE and PARTIAL, a second partial entry not counted.
// Every domain's transitions and the registers are checked against the models.
class arp_test_sys_redeny extends arp_test_sys_base;
  int unsigned dd;  // the domain whose entry is denied

  function new(arp_env env);
    super.new(env, "sys_redeny");
  endfunction

  // The next entry of domain dd is denied by its slot 0 device (a Q-Channel slot at reset).
  function void deny_next();
    env.drv.qdev[dd][0].force_next = 1;
    env.drv.pdev[dd][0].force_next = 1;
  endfunction

  // The deny of the move's entry has been taken by the device (its next entry is not forced).
  task wait_deny_taken(string what);
    `ARP_WAIT_UNTIL(env.drv.qdev[dd][0].force_next == -1, StepMax, what)
  endtask

  task body();
    logic [31:0] all;
    all = 32'((64'd1 << NUM_PD) - 1);
    dd  = NUM_PD - 1;
    setup_default();
    // Row 0: every domain ON; row 1: dd alone at OFF, wake row 2; row 2: every domain ON but dd
    // at MEM_RET
    masks[0]    = all;
    masks[1]    = 32'h1 << dd;
    masks[2]    = all;
    wake_row[0] = 0;
    wake_row[1] = 2;
    wake_row[2] = 2;
    for (int d = 0; d < NUM_PD; d++) begin
      modes[0][d] = ModeOn;
      modes[1][d] = ModeOff;
      modes[2][d] = (d == dd) ? ModeMemRet : ModeOn;
    end
    write_row(0);
    write_row(1);
    write_row(2);
    sys_ctrl(1'b0, 1'b1, 0);
    for (int twice = 0; twice < 2; twice++) begin
      string w;
      w = twice ? "denied in the move and in its return" : "denied in the move, then the return";
      sys_cmd(0);
      wait_sys_idle({w, ": every domain ON"});
      check_row_at_pins(0, {w, ": row 0"});
      clear_evt();
      check_sys({w, ": before"});
      deny_next();
      sys_cmd(1);
      if (twice) begin
        wait_deny_taken({w, ": the device took the first deny"});
        deny_next();
      end
      wait_sys_idle({w, ": the return done"});
      if (!twice) begin
        // The load of the return cleared the drop: dd follows the wake row's mode
        check_row_at_pins(2, {w, ": the return's row reached"});
      end else begin
        check(env.mon.rec[dd] == null && env.mon.settled[dd] == ModeOn, $sformatf(
              "%s: PD%0d denied twice at %0d, not ON", w, dd, env.mon.settled[dd]));
        check_row_at_pins(2, {w, ": the others at the return's row"}, 32'h1 << dd);
      end
      check(env.model.sys.partial == (32'h1 << dd), $sformatf(
            "%s: the model's SYS_PARTIAL 0x%08h, PD%0d alone expected", w, env.model.sys.partial, dd
            ));
      check(env.model.sys.n_part == 32'(twice + 1), $sformatf(
            "%s: the model counted %0d partial entries, %0d expected",
            w,
            env.model.sys.n_part,
            twice + 1
            ));
      check_sys({w, ": after"});
      settle({w, ": settled"});
      env.check_status();
    end
    check(env.model.sys.cov_partial[3] == 2, $sformatf(
          "software moves returned: %0d seen by the model, 2 expected", env.model.sys.cov_partial[3]
          ));
  endtask
endclass
