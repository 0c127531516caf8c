// Interrupts of the fault clear's outcomes (the register section: PD_FCLR_DONE at 0x070 and
// PD_FCLR_FAIL at 0x074, W1C, bit per domain; interrupt sources 13 FCLR_DONE and 14 FCLR_FAIL,
// set by the event pulse, not cleared by clearing a per-domain bit; IRQ_STATUS = IRQ_RAW &
// IRQ_EN; irq_o the registered OR; the sequences section, FAULT):
// - a clear that reaches OFF: domain A goes ON with a logic segment that never acknowledges
//   (FAULT); nothing of either outcome is reported before the clear; the clear takes A to OFF:
//   PD_FCLR_DONE names A alone, IRQ_RAW bit 13 is set and bit 14 is not, PD_FCLR_FAIL is zero;
// - a clear abandoned because the clocks do not stop: domain B goes ON while its first clock
//   device never answers the clock Q-Channel exit (FAULT by the clocks' RUN timeout after the
//   devices exited); the clear quiesces the devices, then waits for the clocks, which cannot
//   stop: after the acknowledge timeout the domain is still in FAULT (switched as before) and
//   PD_FCLR_FAIL names B alone, IRQ_RAW bit 14 is set, no FCLR_DONE; once the clock device
//   answers, a second clear reaches OFF and PD_FCLR_DONE names B;
// - for each source, irq_o and IRQ_STATUS follow IRQ_EN: low with the source disabled, high with
//   it enabled, low again once the IRQ_RAW bit is cleared; clearing the per-domain bit leaves
//   the IRQ_RAW bit set; the write-one-to-clear of each register.
// PD_FCLR_DONE and PD_FCLR_FAIL are accessed with the specification's expected responses
// directly; the transitions, FAULT reports and settled states are checked by the power model
// and the scoreboard.
class arp_test_fclr extends arp_test_base;
  localparam int unsigned TIMEOUT = 300;
  localparam logic [15:0] RegFclrDone = 16'h0070;
  localparam logic [15:0] RegFclrFail = 16'h0074;
  localparam int unsigned IrqFclrDone = 13;
  localparam int unsigned IrqFclrFail = 14;
  localparam logic [31:0] IrqAll15 = 32'h0000_7FFF;

  function new(arp_env env);
    super.new(env, "fclr");
  endfunction

  task wr_raw(logic [15:0] a, logic [31:0] v);
    arp_apb_txn t;
    t         = new(1'b1, a, v, 4'hF);
    t.exp_err = 1'b0;
    env.apb.xfer(t, 1'b1);
    check(!t.err, $sformatf("write 0x%04h: PSLVERR", a));
  endtask

  task rd_raw(logic [15:0] a, output logic [31:0] v);
    arp_apb_txn t;
    t         = new(1'b0, a);
    t.exp_err = 1'b0;
    env.apb.xfer(t, 1'b0);
    check(!t.err, $sformatf("read 0x%04h: PSLVERR", a));
    v = t.rdata;
  endtask

  // PD_FCLR_DONE, PD_FCLR_FAIL and IRQ_RAW bits 13 and 14 against the expected values
  task check_fclr(logic [31:0] done, logic [31:0] fail, string what);
    logic [31:0] v;
    rd_raw(RegFclrDone, v);
    check(v == done, $sformatf("%s: PD_FCLR_DONE 0x%08h, expected 0x%08h", what, v, done));
    rd_raw(RegFclrFail, v);
    check(v == fail, $sformatf("%s: PD_FCLR_FAIL 0x%08h, expected 0x%08h", what, v, fail));
    env.read(REG_IRQ_RAW, v, 1'b0);
    check(v[IrqFclrDone] == (done != 0) && v[IrqFclrFail] == (fail != 0), $sformatf(
          "%s: IRQ_RAW 0x%08h, expected FCLR_DONE %0b, FCLR_FAIL %0b", what, v, done != 0, fail != 0
          ));
  endtask

  // irq_o and IRQ_STATUS bit b with IRQ_EN = only bit b, only the other outcome's bit, and none;
  // the IRQ_RAW bit b is set and stays set when the per-domain register is cleared; then it is
  // cleared and irq_o falls. reg_a: the per-domain register of source b.
  task check_line(int unsigned b, logic [15:0] reg_a, string what);
    logic [31:0] v;
    env.wr(REG_IRQ_EN, 32'h0);
    env.wait_cycles(10);
    env.read(REG_IRQ_STATUS, v, 1'b0);
    check(v == 32'h0 && env.pmu_vif.irq === 1'b0, $sformatf(
          "%s: IRQ_EN 0: IRQ_STATUS 0x%08h, irq_o %b", what, v, env.pmu_vif.irq));
    env.wr(REG_IRQ_EN, 32'h1 << ((b == IrqFclrDone) ? IrqFclrFail : IrqFclrDone));
    env.wait_cycles(10);
    env.read(REG_IRQ_STATUS, v, 1'b0);
    check(v == 32'h0 && env.pmu_vif.irq === 1'b0, $sformatf(
          "%s: source %0d disabled: IRQ_STATUS 0x%08h, irq_o %b", what, b, v, env.pmu_vif.irq));
    env.wr(REG_IRQ_EN, 32'h1 << b);
    env.wait_cycles(10);
    env.read(REG_IRQ_STATUS, v, 1'b0);
    check(v == (32'h1 << b) && env.pmu_vif.irq === 1'b1, $sformatf(
          "%s: source %0d enabled: IRQ_STATUS 0x%08h, irq_o %b", what, b, v, env.pmu_vif.irq));
    // Clearing the per-domain register leaves the source set
    wr_raw(reg_a, 32'hFFFF_FFFF);
    env.wait_cycles(10);
    rd_raw(reg_a, v);
    check(v == 32'h0, $sformatf("%s: 0x%04h 0x%08h after a write of ones", what, reg_a, v));
    env.read(REG_IRQ_RAW, v, 1'b0);
    check(v[b] && env.pmu_vif.irq === 1'b1, $sformatf(
          "%s: IRQ_RAW 0x%08h, irq_o %b after clearing 0x%04h: source %0d must stay set",
          what,
          v,
          env.pmu_vif.irq,
          reg_a,
          b
          ));
    env.wr(REG_IRQ_RAW, 32'h1 << b);
    env.wait_cycles(10);
    env.read(REG_IRQ_RAW, v, 1'b0);
    check(!v[b] && env.pmu_vif.irq === 1'b0, $sformatf(
          "%s: IRQ_RAW 0x%08h, irq_o %b after clearing source %0d", what, v, env.pmu_vif.irq, b));
    env.wr(REG_IRQ_EN, 32'h0);
  endtask

  task wait_fault(int unsigned d, string what);
    logic        [31:0] v;
    int unsigned        n;
    n = 0;
    do begin
      env.wait_cycles(20);
      env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
      n += 20;
    end while (!v[PD_ST_FAULT] && n < 20 * TIMEOUT);
    check(v[PD_ST_FAULT], $sformatf("%s: PD%0d not in FAULT", what, d));
  endtask

  // Every source and per-domain record cleared
  task clear_all();
    wr_raw(RegFclrDone, 32'hFFFF_FFFF);
    wr_raw(RegFclrFail, 32'hFFFF_FFFF);
    env.wr(REG_PD_FAULT, 32'hFFFF_FFFF);
    env.wr(REG_PD_DONE, 32'hFFFF_FFFF);
    env.wr(REG_PD_DENY, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, IrqAll15);
  endtask

  task body();
    int unsigned        da;
    int unsigned        db;
    int unsigned        clk0;
    logic        [31:0] v;
    setup_default();
    da   = 0;
    db   = NUM_PD - 1;
    clk0 = env.mon.dom_clks[db][0];
    env.wr(REG_ACK_TIMEOUT, 32'(TIMEOUT));
    env.wr(REG_IRQ_EN, 32'h0);
    check_fclr(32'h0, 32'h0, "after reset");

    // ---- A clear that reaches OFF ----
    env.drv.lseg[da][0].withhold_on = 1'b1;
    env.sb.fault_expect[da]         = 1'b1;
    req(da, 3);
    wait_fault(da, "segment withheld");
    env.model.enter_fault(da, 1, 1);
    env.wait_cycles(20);
    env.check_status();
    clear_all();
    env.wait_cycles(20);
    check_fclr(32'h0, 32'h0, "in FAULT, before the clear");
    env.drv.lseg[da][0].withhold_on = 1'b0;
    env.sb.fault_clr_pend[da]       = 1'b1;
    env.wr(env.regs.pd_addr(da, PD_FAULT_CLR), 32'h1);
    settle($sformatf("PD%0d OFF after the clear", da));
    env.check_status();
    check_fclr(32'h1 << da, 32'h0, "clear reached OFF");
    check_line(IrqFclrDone, RegFclrDone, "FCLR_DONE");
    check_fclr(32'h0, 32'h0, "FCLR_DONE cleared");

    // ---- A clear abandoned: the clocks do not stop ----
    env.drv.cdev[clk0].hold = 1'b1;
    env.sb.fault_expect[db] = 1'b1;
    req(db, 3);
    wait_fault(db, "clock exit not answered");
    env.model.enter_fault(db, int'(arp_pkg::STEP_ISO), int'(arp_pkg::FLT_CLK));
    env.wait_cycles(20);
    env.check_status();
    clear_all();
    env.wait_cycles(20);
    check_fclr(32'h0, 32'h0, "clock FAULT, before the clear");
    env.wr(env.regs.pd_addr(db, PD_FAULT_CLR), 32'h1);
    env.wait_cycles(TIMEOUT + 200);
    env.read(env.regs.pd_addr(db, PD_STATUS), v, 1'b0);
    check(v[PD_ST_FAULT], $sformatf("PD%0d: FAULT left by a clear whose clocks did not stop", db));
    check(
        env.mon.c_tup[db] == 4'b0101 && env.mon.segs_on(db), $sformatf(
        "PD%0d: switched by a clear whose clocks did not stop (controls %b)", db, env.mon.c_tup[db]
        ));
    env.model.fault_report(db, int'(arp_pkg::STEP_LGC_OFF), int'(arp_pkg::FLT_CLK));
    env.check_status();
    check_fclr(32'h0, 32'h1 << db, "clear abandoned");
    check_line(IrqFclrFail, RegFclrFail, "FCLR_FAIL");
    check_fclr(32'h0, 32'h0, "FCLR_FAIL cleared");
    // The clock device answers; a second clear reaches OFF
    env.drv.cdev[clk0].hold = 1'b0;
    env.wait_cycles(100);
    env.sb.fault_clr_pend[db] = 1'b1;
    env.wr(env.regs.pd_addr(db, PD_FAULT_CLR), 32'h1);
    settle($sformatf("PD%0d OFF after the second clear", db));
    env.check_status();
    check_fclr(32'h1 << db, 32'h0, "second clear reached OFF");
    clear_all();
    // Both domains work again
    req(da, 3);
    req(db, 3);
    settle("ON after the clears");
    req(da, 0);
    req(db, 0);
    settle("OFF");
    env.check_status();
    check_fclr(32'h0, 32'h0, "end");
  endtask
endclass
