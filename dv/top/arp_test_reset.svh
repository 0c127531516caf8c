// Reset test: from a random state (random pin values and simulator-random flop values), power-on
// reset must leave every control output known and at its reset value, and every register of the
// map at its reset value: a sweep reads every word address of every range (global registers,
// per-domain registers with the device channel timeout registers, per-clock, per-reset-domain,
// PLL, DVFS and thermal ranges, the security range and the next-release unit ranges that are
// served, and the first unmapped instance past each configured count),
// compares each mapped register with the register model's reset value (the specification's reset
// columns) and each unmapped address with PSLVERR. Repeated after a reset under traffic in which
// the read/write registers hold random values. The first accesses after a reset are posted
// writes (no wait state, each takes effect).
class arp_test_reset extends arp_test_base;
  int unsigned n_mapped;  // registers met by the last sweep
  int unsigned n_unmapped;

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

  // One address of the sweep: a mapped register reads its reset value (and what the reference
  // model predicts); an unmapped address gets PSLVERR (the register model's decode gives the
  // expectation, the APB agent compares it).
  task check_addr(logic [15:0] a, string when);
    logic [31:0] v;
    logic [31:0] exp;
    bit          mapped;
    mapped = env.regs.reset_value(a, exp);
    env.read(a, v);
    if (mapped) begin
      n_mapped++;
      // The timestamp words count from the reset: the environment's read checked them
      if (!env.regs.reset_dynamic(a))
        check(v === exp, $sformatf(
              "%s: register 0x%04h reads 0x%08h, reset value 0x%08h", when, a, v, exp));
    end else begin
      n_unmapped++;
    end
  endtask

  // Every word address of a window: base + 4 * i for i < n.
  task sweep(logic [15:0] base, int unsigned n, string when);
    for (int unsigned i = 0; i < n; i++) check_addr(16'(base + 4 * i), when);
  endtask

  task check_regs(string when);
    n_mapped   = 0;
    n_unmapped = 0;
    // Global registers 0x000 to 0x0FC
    sweep(16'h0000, 64, when);
    // Every offset of each domain, and of the first domain past the count (unmapped)
    for (int d = 0; d < NUM_PD + 1 && d < 32; d++) sweep(env.regs.pd_addr(d, 6'h00), 16, when);
    for (int c = 0; c < NUM_CLK + 1 && c < 64; c++) sweep(env.regs.clk_addr(c, 3'h0), 2, when);
    for (int r = 0; r < NUM_RST + 1 && r < 32; r++) check_addr(env.regs.rst_addr(r), when);
    // PLL range: globals 0x000 to 0x07C, then the four words of each PLL and one past the count
    sweep(PLL_BASE, 32, when);
    for (int p = 0; p < NUM_PLL + 1 && p < 8; p++) sweep(env.regs.pll_addr(p, 4'h0), 4, when);
    // DVFS range: every word of each DVFS domain, and of one past the count
    for (int k = 0; k < NUM_DVFS + 1 && k < 4; k++) sweep(env.regs.dvfs_addr(k, 8'h00), 64, when);
    // Thermal range: globals, then the four words of each sensor and one past the count
    sweep(THERMAL_BASE, 32, when);
    for (int s = 0; s < NUM_SENSOR + 1 && s < 8; s++) sweep(env.regs.ts_addr(s, 4'h0), 4, when);
    // Security range and the next-release unit ranges, each while the register model serves it
    if (env.regs.has_sec) sweep(SEC_BASE, 16, when);
    for (int k = 0; k < NUM_DVFS + 1 && k < 4; k++) begin
      if (env.regs.has_avs) sweep(16'(AVS_BASE + 16'h100 * k), 64, when);
      if (env.regs.has_gov) sweep(16'(GOV_BASE + 16'h100 * k), 16, when);
      if (env.regs.has_energy) sweep(16'(ENERGY2_BASE + 16'h80 * k), 32, when);
    end
    for (int c = 0; c < NUM_CLUSTER + 1 && c < 32; c++) begin
      if (env.regs.has_cluster) sweep(16'(CLUSTER_BASE + 16'h20 * c), 8, when);
    end
    for (int d = 0; d < NUM_PD + 1 && d < 32; d++) begin
      if (env.regs.has_energy) sweep(16'(ENERGY_BASE + 16'h20 * d), 8, when);
    end
    // System state, wake-up timer and debug ranges: globals, then each row or comparator and one
    // past the count
    if (env.regs.has_sys) begin
      sweep(SYS_BASE, 16, when);
      for (int r = 0; r < NUM_SYS_ROW + 1 && r < 8; r++) sweep(sys_row_reg(r, 5'h00), 8, when);
    end
    if (env.regs.has_wkup) begin
      sweep(WKUP_BASE, 16, when);
      for (int j = 0; j < NUM_WKUP_CMP + 1 && j < 8; j++) sweep(wk_cmp_reg(j, 5'h00), 8, when);
    end
    if (env.regs.has_dbg) sweep(DBG_BASE, 4, when);
    // Statistics range: each domain's block and one past the count, the globals; trace range
    if (env.regs.has_stats) begin
      for (int d = 0; d < NUM_PD + 1 && d < 32; d++) sweep(st_reg(d, 4'h0), 4, when);
      sweep(stats_reg(STATS_CTRL), 4, when);
    end
    if (env.regs.has_trace) sweep(TRACE_BASE, 16, when);
    check(n_mapped == env.regs.n_registers(), $sformatf(
          "%s: the sweep met %0d registers, the map has %0d", when, n_mapped, env.regs.n_registers()
          ));
    $display("%t %s: %0d registers at their reset value checked, %0d unmapped addresses",
             $realtime, when, n_mapped, n_unmapped);
  endtask

  // Random values in the read/write registers whose units are idle in this test (no request
  // reads them while the reset test's traffic runs): the next sweep then shows that the reset
  // restores them. Left alone: the registers that steer the traffic (domain control, slots,
  // weights, dependency rows, budget, arbiter age, timeouts, clock sources and gating, reset
  // domains, PLL control) and the sensor enables.
  task scramble_regs();
    for (int d = 0; d < NUM_PD; d++) env.wr(env.regs.pd_addr(d, PD_WAKE_MASK), $urandom());
    env.wr(REG_IRQ_EN, $urandom());
    env.wr(env.regs.pll_glb_addr(PLL_TIMING), $urandom() | 32'h0000_0400);
    for (int k = 0; k < NUM_DVFS; k++) begin
      env.wr(env.regs.dvfs_addr(k, DVFS_TIMING), $urandom());
      for (int i = 0; i < NUM_OPP; i++) env.wr(env.regs.opp_addr(k, i), $urandom());
    end
    env.wr(env.regs.th_addr(TH_CTRL), $urandom() & 32'h0000_0700);
    env.wr(env.regs.th_addr(TH_PERIOD), $urandom());
    env.wr(env.regs.th_addr(TH_EMG_MASK), $urandom());
    env.wr(env.regs.th_addr(TH_EMG_TIMING), $urandom());
    env.wr(env.regs.th_addr(TH_MAP), $urandom());
    env.wr(env.regs.th_addr(TH_CAP), $urandom());
    for (int s = 0; s < NUM_SENSOR; s++) begin
      env.wr(env.regs.ts_addr(s, TS_THR), $urandom());
      env.wr(env.regs.ts_addr(s, TS_CRIT), $urandom());
      env.wr(env.regs.ts_addr(s, TS_HYST), $urandom());
    end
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
  endtask

  // Every domain requested ON with random register contents, then a power-on reset in the middle
  // of the traffic.
  task reset_under_traffic();
    setup_default();
    for (int d = 0; d < NUM_PD; d++) req(d, 3);
    scramble_regs();
    env.wait_cycles(60 + $urandom_range(200, 0));
    env.por(5);
    env.wait_cycles(2);
  endtask

  task body();
    env.wait_cycles(2);
    check_pins("after power-on reset");
    check_clocks_stopped("after power-on reset");
    check_regs("after power-on reset");
    reset_under_traffic();
    check_pins("after power-on reset under traffic");
    check_clocks_stopped("after power-on reset under traffic");
    check_regs("after power-on reset under traffic");
    // Posted writes as the very first accesses after a reset under traffic, then the block works
    reset_under_traffic();
    check_pins("after a second power-on reset under traffic");
    first_writes();
    setup_default();
    for (int d = 0; d < NUM_PD; d++) req(d, 3);
    settle("all ON after reset");
    env.check_status();
  endtask
endclass
