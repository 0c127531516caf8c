// Reset sources (specification: reset controller; RST_REASON, SYS_RST, RST_STATUS, RST_CFG).
// Some domains ON, the others OFF. Warm-reset pin, watchdog pin, both pins together and the
// software system reset (SYS_RST key) each assert every reset domain output that was released
// (the others are asserted already); RST_STATUS reads zero while the pin is held; RST_REASON
// then holds exactly the causes of that reset (replacing the previous value; power-on value: por
// only); after the source is gone the reset domains of ON domains release in stage order and
// those of OFF domains stay asserted; no domain changes its power state. A wrong SYS_RST key and
// a partial PSTRB get PSLVERR and reset nothing. A software per-domain reset (RST_CFG sw_assert)
// asserts exactly its reset domain, leaves RST_REASON alone and releases it when cleared; on a
// reset domain of an OFF domain it changes nothing. Finally an OFF domain powers up and releases.
class arp_test_rst_sources extends arp_clkrst_base;
  localparam int unsigned HOLD = 10;  // aon_clk cycles a reset pin is held low
  localparam logic [31:0] SYS_RST_KEY = 32'h5AFE_0001;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task read_reason(logic [4:0] exp, string what);
    logic [31:0] v;
    env.read(REG_RST_REASON, v, 1'b0);
    check(v == 32'(exp), $sformatf("%s: RST_REASON 0x%02h, expected 0x%02h", what, v, exp));
  endtask

  // One system reset of the given kind: "warm", "wdog", "both" (pins) or "sw" (SYS_RST).
  task sys_reset(string kind, logic [4:0] exp_reason);
    bit                    may   [NUM_RST];
    logic    [NUM_RST-1:0] rst_b;
    int                    mode_b[ NUM_PD];
    realtime               t_src;
    realtime               worst;
    logic    [       31:0] v;
    released_set(may);
    rst_b = env.pmu_vif.rst_n;
    for (int d = 0; d < NUM_PD; d++) mode_b[d] = env.mon.settled[d];
    env.sb.sys_rst_active = 1'b1;
    clear_rst_rec();
    tick();
    if (kind == "sw") begin
      t_src = $realtime;
      env.wr(REG_SYS_RST, SYS_RST_KEY);
      // The write is posted: wait for every released reset domain to assert
      for (int n = 0; n < 100; n++) begin
        bit all;
        all = 1'b1;
        for (int r = 0; r < NUM_RST; r++) if (rst_b[r] === 1'b1 && rst_n_fall[r] == 0) all = 1'b0;
        if (all) break;
        tick();
      end
    end else begin
      @(negedge env.pmu_vif.aon_clk);
      t_src = $realtime;
      if (kind != "wdog") env.pmu_vif.warm_rst_n = 1'b0;
      if (kind != "warm") env.pmu_vif.wdog_rst_n = 1'b0;
      ticks(HOLD);
      check(
          env.pmu_vif.rst_n === '0, $sformatf(
          "%s reset: rst_no 0x%08h with the pin held low %0d cycles", kind, env.pmu_vif.rst_n, HOLD
          ));
      env.read(REG_RST_STATUS, v, 1'b0);
      check(v == 0, $sformatf("%s reset: RST_STATUS 0x%08h while the pin is held", kind, v));
      env.pmu_vif.warm_rst_n = 1'b1;
      env.pmu_vif.wdog_rst_n = 1'b1;
    end
    wait_released(may, 3000, {kind, " reset release"});
    ticks(30);
    worst = 0.0;
    for (int r = 0; r < NUM_RST; r++) begin
      if (rst_b[r] === 1'b1) begin
        check(rst_n_fall[r] >= 1, $sformatf("%s reset: reset domain %0d was not asserted", kind, r
              ));
        if (rst_n_fall[r] >= 1 && rst_fall_t[r] - t_src > worst) worst = rst_fall_t[r] - t_src;
      end
    end
    check_stage_order(may, {kind, " reset"});
    read_reason(exp_reason, {kind, " reset"});
    for (int d = 0; d < NUM_PD; d++) begin
      check(env.mon.settled[d] == mode_b[d] && env.mon.rec[d] == null, $sformatf(
            "%s reset: PD%0d changed power state", kind, d));
    end
    env.sb.sys_rst_active = 1'b0;
    env.rd(REG_RST_STATUS);
    $display("%s", $sformatf({"RESET %s: every released reset domain asserted within ",
                              "%.1f ns of the source, reason 0x%02h"}, kind, worst, exp_reason));
  endtask

  task wrong_key();
    arp_apb_txn        t;
    logic       [31:0] keys[3];
    logic       [ 3:0] strb[3];
    keys = '{32'h5AFE_0002, 32'h0000_0001, SYS_RST_KEY};
    strb = '{4'hF, 4'hF, 4'b0111};
    clear_rst_rec();
    foreach (keys[i]) begin
      env.write(REG_SYS_RST, keys[i], strb[i], 0, t);
      check(t.err === 1'b1, $sformatf("SYS_RST 0x%08h strobe %b: no PSLVERR", keys[i], strb[i]));
    end
    ticks(60);
    for (int r = 0; r < NUM_RST; r++) begin
      check(rst_n_fall[r] == 0 && rst_n_rise[r] == 0, $sformatf(
            "refused SYS_RST write: reset domain %0d changed", r));
    end
    read_reason(5'b01000, "after refused SYS_RST writes");
  endtask

  task per_domain(int unsigned r, logic [4:0] reason);
    bit on;
    on = env.mon.settled[rst_pd(r)] == 3;
    clear_rst_rec();
    set_stage(r, stage[r], 1'b1);
    ticks(40);
    check(env.pmu_vif.rst_n[r] === 1'b0, $sformatf(
          "software reset: reset domain %0d not asserted", r));
    for (int q = 0; q < NUM_RST; q++) begin
      check(rst_n_rise[q] == 0 && (q == r || rst_n_fall[q] == 0), $sformatf(
            "software reset of reset domain %0d: reset domain %0d changed", r, q));
    end
    env.rd(REG_RST_STATUS);
    env.rd(env.regs.rst_addr(r));
    read_reason(reason, $sformatf("software reset of reset domain %0d", r));
    // Release (the scoreboard's order checks apply to sequencer resets, not to this one)
    env.sb.sys_rst_active = 1'b1;
    set_stage(r, stage[r], 1'b0);
    ticks(60);
    if (on) begin
      check(env.pmu_vif.rst_n[r] === 1'b1 && rst_n_rise[r] == 1, $sformatf(
            "software reset: reset domain %0d not released after the clear", r));
    end else begin
      check(env.pmu_vif.rst_n[r] === 1'b0 && rst_n_rise[r] == 0, $sformatf(
            "software reset cleared: reset domain %0d of an OFF domain released", r));
    end
    for (int q = 0; q < NUM_RST; q++) begin
      if (q == r) continue;
      check(rst_n_rise[q] == 0 && rst_n_fall[q] == 0, $sformatf(
            "software reset of reset domain %0d: reset domain %0d changed", r, q));
    end
    env.sb.sys_rst_active = 1'b0;
    env.rd(REG_RST_STATUS);
    env.rd(env.regs.rst_addr(r));
  endtask

  task body();
    int unsigned on_doms [$];
    int unsigned off_dom;
    int unsigned rl      [$];
    env.watchdog_cycles = 80000;
    setup_default();
    start_rst_recorder();
    env.rd(REG_RST_REASON);
    read_reason(5'b00001, "after power-on reset");
    if (NUM_PD > 8) begin
      on_doms = '{0, 1, 9, 16, 23};
      off_dom = 2;
    end else begin
      on_doms = '{0, 2};
      off_dom = 1;
    end
    foreach (on_doms[i]) req(on_doms[i], 3);
    settle("domains ON");
    foreach (on_doms[i]) check(env.mon.settled[on_doms[i]] == 3, "a domain did not reach ON");
    env.rd(REG_RST_STATUS);
    // A few release stages, so that the release order is not trivial
    for (int r = 0; r < NUM_RST; r++) set_stage(r, (r * 3) % 4);
    sys_reset("warm", 5'b00010);
    sys_reset("wdog", 5'b00100);
    sys_reset("both", 5'b00110);
    sys_reset("sw", 5'b01000);
    wrong_key();
    dom_resets(on_doms[0], rl);
    per_domain(rl[rl.size()-1], 5'b01000);
    dom_resets(off_dom, rl);
    per_domain(rl[0], 5'b01000);
    sys_reset("warm", 5'b00010);
    // The OFF domain still powers up and releases its reset domains
    clear_rst_rec();
    power(off_dom, 3);
    foreach (rl[i])
      check(env.pmu_vif.rst_n[rl[i]] === 1'b1 && rst_n_rise[rl[i]] == 1, $sformatf(
            "PD%0d ON: reset domain %0d not released", off_dom, rl[i]));
    env.rd(REG_RST_STATUS);
    power(off_dom, 0);
  endtask
endclass
