// Wake conditions against the sleep entry (specification: system power-state controller
// section, "Controller states", "Wake condition"): (a) an enabled wake input rising in the same
// cycle as the sleep request: the level reverses the entry at once (acknowledge, exit to the wake
// row, no sleep counted, cause wake input); (b) the wake input rising during the entry, while the
// domains' devices are slow to accept: the entry is reversed, the domains on their way down come
// back as their policy units allow; (c) the wake-up timer's match during the entry. The model
// checks the acknowledge, the registers and IRQ_RAW bit 20; the domain models every transition.
class arp_test_sys_race extends arp_test_sys_base;
  function new(arp_env env);
    super.new(env, "sys_race");
  endfunction

  task body();
    logic [31:0] all;
    all = 32'((64'd1 << NUM_PD) - 1);
    setup_default();
    // Row 0: every domain ON (the wake row); row 1: every domain OFF (the sleep row)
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
    // (a) The wake input and the request in the same cycle
    sys_ctrl(1'b1, 1'b0, 1);
    enable_cause(CauseWake);
    wait_sys_idle("a: idle before the request");
    @(posedge env.pmu_vif.aon_clk);
    #1ps;
    env.pmu_vif.wake[n_wake_w] = 1'b1;
    env.pmu_vif.sys_sleep_req  = 1'b1;
    wait_ack(1'b1, "a: acknowledge of the reversed entry", StepMax);
    wait_ack(1'b0, "a: acknowledge fall at the wake row", MoveMax);
    check_row_at_pins(0, "a: wake row");
    env.drv.sleep_req(1'b0);
    remove_cause(CauseWake);
    wait_sys_idle("a: idle after the reversal");
    check_sys("a: after the reversal");
    settle("a: settled");
    env.check_status();
    clear_evt();
    // (b) The wake input during the entry, every device slow to accept
    env.drv.set_dev_behaviour(0, 150, 200);
    env.drv.sleep_req(1'b1);
    env.wait_cycles(60);
    apply_cause(CauseWake);
    wait_ack(1'b1, "b: acknowledge of the reversed entry", StepMax);
    wait_ack(1'b0, "b: acknowledge fall at the wake row", MoveMax);
    check_row_at_pins(0, "b: wake row");
    env.drv.sleep_req(1'b0);
    remove_cause(CauseWake);
    wait_sys_idle("b: idle after the reversal");
    check_sys("b: after the reversal");
    settle("b: settled");
    env.check_status();
    clear_evt();
    // (c) The timer's match (a value in the past) during the entry
    enable_cause(CauseTimer);
    wait_sys_idle("c: idle before the request");
    env.drv.sleep_req(1'b1);
    env.wait_cycles(60);
    apply_cause(CauseTimer);
    wait_ack(1'b1, "c: acknowledge of the reversed entry", StepMax);
    wait_ack(1'b0, "c: acknowledge fall at the wake row", MoveMax);
    check_row_at_pins(0, "c: wake row");
    env.drv.sleep_req(1'b0);
    remove_cause(CauseTimer);
    env.drv.set_dev_behaviour(0, 0, 3);
    wait_sys_idle("c: idle after the reversal");
    check_sys("c: after the reversal");
    settle("c: settled");
    env.check_status();
    check(env.model.sys.cov_reverse == 3, $sformatf(
          "%0d entries reversed by the model, 3 expected", env.model.sys.cov_reverse));
  endtask
endclass
