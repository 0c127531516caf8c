// Trace trigger with a post-trigger count (specification: transition trace buffer, "Trigger",
// interrupt 25): wrap mode with the trigger armed on type 0 (a power domain transition end) and
// TR_TRIG_POST = 5: violation records before it (not trigger types), a domain's transition, then
// more violations: the trace stops with the fifth record after the trigger record (STOP_TRIG,
// state DONE, TR_TRIG_POS the trigger record's word), captures nothing more, and its interrupt
// is pending. Then after a restart: TR_TRIG_POST = 0 on type 10 (the trigger record is the last
// one), and a trigger armed with TRIG_TYPES and TRIG_POST changed after the trigger (no effect).
// Every read and every RAM access is checked by the trace model.
class arp_test_trace_trig extends arp_test_stats_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task viols(int unsigned n);
    for (int i = 0; i < n; i++) env.wr(sec_reg(SEC_CTRL), 32'(i), 4'hF, 1'b1);
  endtask

  task obs_body();
    setup_default();
    env.wr(REG_IRQ_EN, 32'h1 << IRQ_TRACE);
    env.wr(tr_reg(TR_TRIG_TYPES), 32'h1);
    env.wr(tr_reg(TR_TRIG_POST), 32'd5);
    tr_ctrl(1'b1, 1'b0, 1'b1);
    tr_status();
    viols(6);
    tr_drain("violations before the trigger");
    req(0, ModeOn);
    settle("PD0 ON: the trigger record");
    tr_status();
    check(tr.tstate == tr.T_TRIG, "the trigger did not fire on PD0's end");
    env.wr(tr_reg(TR_TRIG_POST), 32'd40);
    env.wr(tr_reg(TR_TRIG_TYPES), 32'h0);
    viols(12);
    tr_drain("violations after the trigger");
    tr_status();
    check(tr.STOP_TRIG && tr.tstate == tr.T_DONE, "no stop by the trigger");
    env.sec.irqm.event_inst(IRQ_TRACE, 0);
    env.wait_cycles(8);
    env.rd(REG_IRQ_RAW);
    check(env.pmu_vif.irq === 1'b1, "irq_s_o low after the trigger's stop");
    req(0, ModeOff);
    settle("PD0 OFF while stopped");
    tr_status();
    tr_dump(0, 16);
    // TR_TRIG_POST = 0: the trigger record is the last
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_TRACE);
    env.wr(tr_reg(TR_TRIG_TYPES), 32'h1 << 10);
    env.wr(tr_reg(TR_TRIG_POST), 32'd0);
    tr_restart();
    tr_status();
    req(1, ModeOn);
    settle("PD1 ON before the trigger type");
    viols(4);
    tr_drain("violations with the trigger at 0 after");
    tr_status();
    check(tr.STOP_TRIG, "no stop by a trigger with no record after it");
    env.sec.irqm.event_inst(IRQ_TRACE, 0);
    env.wait_cycles(8);
    env.rd(REG_IRQ_RAW);
    tr_dump(0, 4);
    // Disarmed: no trigger
    tr_ctrl(1'b1, 1'b0, 1'b0);
    tr_restart();
    viols(4);
    tr_drain("violations disarmed");
    tr_status();
    check(!tr.STOP_TRIG, "a stop by a disarmed trigger");
    env.wr(tr_reg(TR_CMD), 32'h2);
    tr_status();
  endtask
endclass
