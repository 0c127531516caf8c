// Trace wrap, stop when full and reads during recording (specification: transition trace buffer,
// "RAM port, write pointer, wrap and stop", "Software read", "Restart", interrupt 25): records of
// security violations (non-secure writes to a secure register, one record each) and of power
// domain transitions. Wrap mode: TRACE_DEPTH + 20 records, with reads of the RAM through TR_RPTR
// and TR_DATA_LO / TR_DATA_HI interleaved with the writes (each fetch takes the RAM port, a
// record write waits in the FIFO); WRAP set, WPTR past the wrap, the whole ring read back. Stop
// mode after a restart: TRACE_DEPTH + 10 records, STOP_FULL with WPTR 0 after the last word, no
// capture while stopped (more violations and a transition), the TRACE interrupt pending (IRQ_RAW
// bit 25) and the event kept across a restart, which records again. Every read and every RAM
// access is checked by the trace model.
class arp_test_trace_wrap extends arp_test_stats_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  // n violation records, with a read of the record at the read pointer every k of them
  task viols(int unsigned n, int unsigned k);
    logic [31:0] v;
    for (int i = 0; i < n; i++) begin
      env.wr(sec_reg(SEC_CTRL), 32'(i), 4'hF, 1'b1);
      if (k != 0 && i % k == k - 1) begin
        env.read(tr_reg(TR_DATA_LO), v);
        env.read(tr_reg(TR_DATA_HI), v);
      end
    end
  endtask

  task obs_body();
    setup_default();
    tr_ctrl(1'b1, 1'b0, 1'b0);
    tr_status();
    env.wr(tr_reg(TR_RPTR), 32'h0);
    all_to(pd_all(), ModeOn, "every domain ON");
    viols(TRACE_DEPTH + 20, 7);
    all_to(pd_all(), ModeOff, "every domain OFF");
    tr_drain("the wrap-mode records written");
    tr_status();
    check(tr.WRAP && tr.cov_wrap > 0, "the ring did not wrap");
    tr_dump(0, TRACE_DEPTH);
    // Stop when full
    tr_ctrl(1'b1, 1'b1, 1'b0);
    tr_restart();
    tr_status();
    env.wr(REG_IRQ_EN, 32'h1 << IRQ_TRACE);
    viols(TRACE_DEPTH + 10, 0);
    tr_drain("the stop-mode records written");
    tr_status();
    check(tr.STOP_FULL, "no stop when full");
    env.sec.irqm.event_inst(IRQ_TRACE, 0);
    env.wait_cycles(8);
    env.rd(REG_IRQ_RAW);
    check(env.pmu_vif.irq === 1'b1, "irq_s_o low with the TRACE source pending and enabled");
    // Stopped: nothing is captured
    viols(8, 0);
    all_to(pd_all(), ModeOn, "every domain ON while stopped");
    tr_status();
    tr_dump(TRACE_DEPTH - 4, 8);
    // A restart records again; the interrupt stays pending until software clears it
    tr_ctrl(1'b1, 1'b0, 1'b0);
    tr_restart();
    viols(5, 2);
    all_to(pd_all(), ModeOff, "every domain OFF after the restart");
    tr_drain("records after the restart");
    tr_status();
    env.rd(REG_IRQ_RAW);
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_TRACE);
    env.rd(REG_IRQ_RAW);
    tr_dump(0, 16);
  endtask
endclass
