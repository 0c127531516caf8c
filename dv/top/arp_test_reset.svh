// Reset test: from a random state (random pin values and simulator-random flop values), power-on
// reset must leave every control output known and at its reset value, and the identification,
// configuration and every read/write register at its reset value; repeated after a reset under
// traffic, whose first accesses are posted writes (no wait state, each takes effect).
class arp_test_reset extends arp_test_base;
  function new(arp_env env);
    super.new(env, "reset");
  endfunction

  task check_pins(string when);
    virtual arp_pmu_intf p;
    p = env.pmu_vif;
    check(p.lgcpwrn === '1 && p.lgcretn === '1 && p.rampwrn === '1 && p.ramretn === '1, {
          when, ": power and retention controls not all high"});
    check(p.lgc_seg_en === '0 && p.ram_seg_en === '0, {when, ": a segment enable is not low"});
    check(p.iso_en === '1, {when, ": isolation not on in every domain"});
    check(p.ret_save === '0 && p.ret_restore === '0, {when, ": save or restore strobe not low"});
    check(p.rst_n === '0, {when, ": a reset domain output is not asserted"});
    check(p.dev_preq === '0, {when, ": a PREQ is not low"});
    check(p.dev_pstate === '0, {when, ": a PSTATE is not OFF"});
    check(p.dev_qreqn === '0, {when, ": a device QREQn is not low"});
    check(p.brg_qreqn === '0, {when, ": a bridge QREQn is not low"});
    check(p.clk_qreqn === '0, {when, ": a clock QREQn is not low"});
    check(p.irq === 1'b0, {when, ": irq_o not low"});
    check(
        p.pll_en === '0 && p.pll_cfg === '0 && p.vreg_req === '0 && p.vreg_code === '0 &&
          p.ts_req === '0 && p.thermtrip === 1'b0,
        {when, ": PLL, regulator, sensor or thermal-trip output not at reset"});
    check(env.apb_vif.pready === 1'b0 || env.apb_vif.pready === 1'b1, {when, ": PREADY unknown"});
    check(!$isunknown(env.apb_vif.pslverr), {when, ": PSLVERR unknown"});
  endtask

  // Every gated clock stays stopped while every domain is OFF.
  task check_clocks_stopped(string when);
    realtime t0;
    t0 = $realtime;
    env.wait_cycles(20);
    for (int c = 0; c < NUM_CLK; c++) begin
      check(env.pmu_vif.gclk_rise_t[c] < t0, $sformatf(
            "%s: gated clock %0d runs after reset", when, c));
    end
  endtask

  task check_regs();
    env.rd(REG_ID);
    env.rd(REG_CONFIG0);
    env.rd(REG_CONFIG1);
    env.rd(REG_IRQ_RAW);
    env.rd(REG_IRQ_EN);
    env.rd(REG_IRQ_STATUS);
    env.rd(REG_PD_DONE);
    env.rd(REG_PD_DENY);
    env.rd(REG_PD_FAULT);
    env.rd(REG_PD_WAKE);
    env.rd(REG_INRUSH_BUDGET);
    env.rd(REG_INRUSH_AGE);
    env.rd(REG_INRUSH_STATUS);
    env.rd(REG_ACK_TIMEOUT);
    env.rd(REG_DLY_PRESCALE);
    env.rd(REG_DEP_STATUS);
    env.rd(REG_RST_REASON);
    env.rd(REG_SYS_RST);
    env.rd(REG_RST_STATUS);
    for (int d = 0; d < NUM_PD; d++) begin
      for (int off = PD_REQ; off <= PD_DLY3; off += 4) env.rd(env.regs.pd_addr(d, off));
    end
    for (int c = 0; c < NUM_CLK; c++) begin
      env.rd(env.regs.clk_addr(c, CLK_CFG));
      env.rd(env.regs.clk_addr(c, CLK_STATUS));
    end
    for (int r = 0; r < NUM_RST; r++) env.rd(env.regs.rst_addr(r));
  endtask

  // The first accesses after reset are posted writes, back to back: no wait state, and each
  // takes effect (read back, and a PD_REQ among them runs).
  task first_writes();
    arp_apb_txn        t;
    logic       [15:0] a [$];
    a = {
      REG_IRQ_EN, REG_INRUSH_AGE, env.regs.pd_addr(0, PD_WAKE_MASK), env.regs.pd_addr(0, PD_DLY0)
    };
    foreach (a[i]) begin
      env.write(a[i], 32'h0000_0011 + i, 4'hF, 0, t);
      check(t.waits == 0, $sformatf(
            "posted write to 0x%04h right after reset: %0d wait states", a[i], t.waits));
    end
    for (int c = 0; c < NUM_CLK; c++) env.wr(env.regs.clk_addr(c, CLK_CFG), 32'h0000_0000);
    env.write(env.regs.pd_addr(0, PD_REQ), 32'd3, 4'hF, 0, t);
    check(t.waits == 0, $sformatf("PD_REQ right after reset: %0d wait states", t.waits));
    settle("PD0 ON requested by the first accesses after reset");
    check(env.mon.settled[0] == 3, "PD_REQ written right after reset did not run");
    foreach (a[i]) env.rd(a[i]);
    req(0, 0);
    settle("PD0 OFF");
    // Back to the reset values for the register checks
    foreach (a[i]) env.wr(a[i], env.regs.rw_reset(arp_reg_model::K_NONE));
    env.wr(REG_INRUSH_AGE, 32'h40);
    for (int c = 0; c < NUM_CLK; c++) env.wr(env.regs.clk_addr(c, CLK_CFG), 32'h0000_0100);
    env.wr(REG_PD_DONE, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, IRQ_ALL);
  endtask

  task body();
    env.wait_cycles(2);
    check_pins("after power-on reset");
    check_clocks_stopped("after power-on reset");
    first_writes();
    check_regs();
    // Traffic, then a power-on reset in the middle of it
    setup_default();
    for (int d = 0; d < NUM_PD; d++) req(d, 3);
    env.wait_cycles(60 + $urandom_range(200, 0));
    env.por(5);
    env.wait_cycles(2);
    check_pins("after power-on reset under traffic");
    check_clocks_stopped("after power-on reset under traffic");
    check_regs();
    // Posted writes as the very first accesses after this reset, then the block works
    first_writes();
    setup_default();
    for (int d = 0; d < NUM_PD; d++) req(d, 3);
    settle("all ON after reset");
    env.check_status();
  endtask
endclass
