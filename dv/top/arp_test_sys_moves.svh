// System state table by software moves (specification: system power-state controller section,
// "Controller states"): every row entered by SYS_CMD and left by the next command; row r gives
// domain d mode (r + d) mod 4, so each move takes every participating domain one mode up (OFF to
// MEM_RET to FULL_RET to ON) or from ON to OFF; the last row has every other domain only (the
// others released, kept where they are). Odd rows are commanded with HOLD (the domains stay held
// until RELEASE), even rows without (released at the end of the move). After each move: every
// participating domain at the row's mode at the pins, the settled state, PD_STATUS, and
// SYS_STATUS, SYS_PARTIAL, SYS_COUNT, SYS_EVT and IRQ_RAW against the model. Then a move replaced
// by a second command before it completes, a refused command (a row past the table, Bring-up;
// Phone's eight rows take every row field), and software requests served again once released.
class arp_test_sys_moves extends arp_test_sys_base;
  function new(arp_env env);
    super.new(env, "sys_moves");
  endfunction

  task body();
    logic [31:0] all;
    all = 32'((64'd1 << NUM_PD) - 1);
    setup_default();
    for (int r = 0; r < NUM_SYS_ROW; r++) begin
      masks[r]    = (r == NUM_SYS_ROW - 1) ? (all & 32'h5555_5555) : all;
      wake_row[r] = (r + 1) % NUM_SYS_ROW;
      for (int d = 0; d < NUM_PD; d++) modes[r][d] = (r + d + 1) % 4;
      write_row(r);
    end
    for (int r = 0; r < NUM_SYS_ROW; r++) begin
      bit hold;
      hold = r[0];
      sys_cmd(r, hold);
      wait_sys_idle($sformatf("move to row %0d", r));
      check_row_at_pins(r, $sformatf("row %0d", r));
      check_sys($sformatf("row %0d", r));
      if (hold) begin
        sys_cmd(0, 1'b0, 1'b1);
        wait_sys_idle($sformatf("release after row %0d", r));
        check_sys($sformatf("row %0d released", r));
      end
      settle($sformatf("after row %0d", r));
      env.check_status();
      clear_evt();
    end
    // A move replaced in flight: the second command's row is the one reached
    sys_cmd(0);
    sys_cmd(1);
    wait_sys_idle("a move replaced by a second command");
    check_row_at_pins(1, "the replacing move");
    check_sys("the replacing move");
    // A row past the table: refused, CMD_ERR, nothing moves
    if (NUM_SYS_ROW < 8) begin
      sys_cmd(NUM_SYS_ROW);
      wait_sys_idle("a refused command");
      check_row_at_pins(1, "after the refused command");
      check_sys("after the refused command");
    end
    clear_evt();
    // Released domains take software requests again
    for (int d = 0; d < NUM_PD; d++) req(d, ModeOn);
    settle("every domain ON by software after the moves");
    env.check_status();
    check_sys("end");
  endtask
endclass
