// The non-secure interrupt line as a system wake source (specification: system power-state
// controller section, "Wake condition": irq_ns_o with SYS_WAKE_SRC [17], the registered line, a
// level; registers, "Interrupt lines and banks"), and a wake input whose SYS_WAKE_EN bit is clear.
// Domain D (the last) is non-secure (SEC_PD_NS) and outside the rows; its ON request leaves a DONE
// pending in the non-secure bank. Rows of up to four other domains: 0 (wake row) ON, 1 (sleep row)
// OFF. (a) Asleep with SYS_WAKE_SRC [16] only (the secure line, low) and SYS_WAKE_EN every bit but
// wake input J's: the non-secure bank's IRQ_EN written with DONE raises irq_ns_o, and wake input J
// rises: the system stays asleep (the acknowledge high, SYS_STATUS SLEEP); then SYS_WAKE_SRC [17]
// written: the pending line wakes at once (cause [18]). (b) SYS_WAKE_SRC [17] from the start, the
// non-secure IRQ_EN cleared (line low): asleep, then the enable written: the line's rise wakes the
// system. (c) The line high and enabled when the sleep request comes: the entry is reversed at
// once. The acknowledge's edges, SYS_STATUS (the cause), SYS_PARTIAL, SYS_COUNT, SYS_EVT and every
// transition are checked against the models. Cycle budget: a move of the row domains per wait
// (MoveMax), 200 cycles of no wake per case.
class arp_test_sys_nswake extends arp_test_sys_base;
  localparam int unsigned QuietCycles = 200;

  int unsigned pd_d;
  int unsigned wj;  // the wake input whose SYS_WAKE_EN bit is clear

  function new(arp_env env);
    super.new(env, "sys_nswake");
  endfunction

  task ns_irq_en(bit en);
    env.wr(REG_IRQ_EN, en ? (32'h1 << IRQ_DONE) : 32'h0, 4'hF, 1'b1);
  endtask

  task wake_src(logic [31:0] v);
    env.wr(sys_reg(SYS_WAKE_SRC), v);
  endtask

  // No wake for QuietCycles: the acknowledge stays high and the model stays asleep.
  task stay_asleep(string what);
    logic [31:0] v;
    env.read(REG_ID, v);  // the commands so far have arrived
    env.wait_cycles(QuietCycles);
    check(env.pmu_vif.sys_sleep_ack === 1'b1 && env.model.sys.st == arp_ref_sys::ST_SLEEP,
          $sformatf(
          "%s: woken (acknowledge %b, model state %0d)",
          what,
          env.pmu_vif.sys_sleep_ack,
          env.model.sys.st
          ));
    check_sys(what);
  endtask

  task enter_sleep(string what);
    sys_ctrl(1'b1, 1'b0, 1);
    wait_sys_idle({what, ": idle before the request"});
    env.drv.sleep_req(1'b1);
    wait_ack(1'b1, {what, ": acknowledge rise (sleep row reached)"});
    wait_sys_sleep({what, ": asleep"});
    check_row_at_pins(1, {what, ": asleep"});
    check_sys({what, ": asleep"});
  endtask

  task end_wake(string what);
    wait_ack(1'b0, {what, ": acknowledge fall (wake row reached)"});
    check_row_at_pins(0, {what, ": awake"});
    env.drv.sleep_req(1'b0);
    wait_sys_idle({what, ": idle after the wake"});
    check_sys({what, ": awake"});
    check(
        env.model.sys.cause == (5'h1 << CauseIrq), $sformatf(
        "%s: the model's wake cause 0x%02h, the interrupt line expected", what, env.model.sys.cause
        ));
    clear_evt();
  endtask

  task body();
    logic  [31:0] others;
    string        w;
    pd_d   = NUM_PD - 1;
    wj     = 0;
    // Up to four domains below D in the rows (the run short on Phone)
    others = 32'((64'd1 << ((NUM_PD - 1 < 4) ? NUM_PD - 1 : 4)) - 1);
    setup_default();
    // The interrupt model of the banks: the PLL bring-up's locked events pending (secure), the
    // SYS source's pending bit left to the system state model (not compared in IRQ_RAW here)
    for (int p = 0; p < NUM_PLL; p++) env.sec.irqm.event_inst(IRQ_PLL, p);
    env.sec.irqm.set_active(IRQ_SYS, 1'b1);
    masks[0]    = others;
    masks[1]    = others;
    wake_row[0] = 0;
    wake_row[1] = 0;
    for (int d = 0; d < NUM_PD; d++) begin
      modes[0][d] = ModeOn;
      modes[1][d] = ModeOff;
    end
    write_row(0);
    write_row(1);
    sys_cmd(0);
    wait_sys_idle("the row domains ON");
    // D non-secure; its DONE pending in the non-secure bank, the line low (no enable)
    env.wr(sec_reg(SEC_PD_NS), 32'h1 << pd_d);
    req(pd_d, ModeOn);
    settle("D ON: DONE pending in the non-secure bank");
    check(env.pmu_vif.irq_ns === 1'b0 && env.pmu_vif.irq === 1'b0,
          "an interrupt line high with no enable");
    clear_evt();
    // (a) The line and wake input J not enabled as wake sources
    w = "(a) non-secure line not a wake source";
    env.wr(sys_reg(SYS_WAKE_EN), ~(32'h1 << wj));
    env.rd(sys_reg(SYS_WAKE_EN));
    wake_src(32'h1 << SYS_SRC_IRQ_S);
    enter_sleep(w);
    ns_irq_en(1'b1);
    `ARP_WAIT_UNTIL(env.pmu_vif.irq_ns === 1'b1, 100, {w, ": irq_ns_o high after its enable"})
    stay_asleep({w, ": irq_ns_o high"});
    env.pmu_vif.wake[wj] = 1'b1;
    stay_asleep({w, ": wake input J high, its SYS_WAKE_EN bit clear"});
    env.pmu_vif.wake[wj] = 1'b0;
    // Now the line is enabled as a wake source: the pending line wakes at once
    wake_src(32'h1 << SYS_SRC_IRQ_NS);
    end_wake({w, ", then SYS_WAKE_SRC [17]"});
    // (b) The line's rise while asleep
    w = "(b) the non-secure line rises while asleep";
    env.wr(sys_reg(SYS_WAKE_EN), 32'h0);
    ns_irq_en(1'b0);
    `ARP_WAIT_UNTIL(env.pmu_vif.irq_ns === 1'b0, 100, {w, ": irq_ns_o low after the enable's clear"
                    })
    enter_sleep(w);
    stay_asleep({w, ": the line low"});
    ns_irq_en(1'b1);
    end_wake(w);
    // (c) The line high and enabled at the sleep request: the entry reversed at once
    w = "(c) the non-secure line high at the request";
    sys_ctrl(1'b1, 1'b0, 1);
    wait_sys_idle({w, ": idle before the request"});
    env.drv.sleep_req(1'b1);
    wait_ack(1'b1, {w, ": acknowledge rise (reversed entry)"});
    end_wake(w);
    check(env.model.sys.cov_reverse == 1, $sformatf(
          "%0d reversed entries in the model, 1 expected", env.model.sys.cov_reverse));
    check(env.model.sys.n_sleep == 2, $sformatf(
          "%0d sleep entries in the model, 2 expected", env.model.sys.n_sleep));
    // The pending DONE cleared in its bank: the line falls
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_DONE, 4'hF, 1'b1);
    ns_irq_en(1'b0);
    wake_src(32'h0);
    sys_ctrl(1'b0, 1'b0, 0);
    env.rd(REG_IRQ_RAW, 1'b1);
    settle("end");
    env.check_status();
  endtask
endclass
