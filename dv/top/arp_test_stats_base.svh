// Base of the statistics unit's and the trace buffer's top-level tests (specification:
// statistics unit; transition trace buffer): on the system state tests' base (its rows and moves
// start many domains in one cycle), with register helpers of ranges 12 and 13, waits on the
// statistics model's classes, idle gating of a domain's clocks, a deny and a fault of a domain,
// and the final report of both models. Every read of either range is compared by its model
// (arp_stats_model, arp_trace_model) with the value of its read strobe, at the unit and on APB;
// the trace model checks every access of the trace's RAM port in its cycle.
class arp_test_stats_base extends arp_test_sys_base;
  arp_stats_model st;
  arp_trace_model tr;
  bit             wide;  // Phone: the large figures

  function new(arp_env env, string name);
    super.new(env, name);
    st   = env.st;
    tr   = env.tr;
    wide = NUM_PD > 8;
  endfunction

  virtual task obs_body();
  endtask

  task body();
    check(
        arp_stats_probe_pkg::present && arp_trace_probe_pkg::present &&
          arp_ram_probe_pkg::present_stats && arp_ram_probe_pkg::present_trace,
        "a probe of the statistics unit, the trace buffer or their RAMs is not bound");
    obs_body();
    env.wait_cycles(20);
    st.tick();
    tr.tick();
    $display("STATS MODEL %s: %s", name, st.summary());
    $display("TRACE MODEL %s: %s", name, tr.summary());
    cov_line();
  endtask

  // The cover points of both models, for dv/cov_check.py
  function void cov_line();
    string s;
    s = $sformatf("COVERAGE %s obs classes", name);
    for (int c = 0; c < 5; c++) s = {s, $sformatf(" %0d", st.cov_ent[c])};
    s = {s, "; results"};
    for (int i = 0; i < 3; i++) s = {s, $sformatf(" %0d", st.cov_res[i])};
    s = {s, "; types"};
    for (int i = 0; i < 13; i++) s = {s, $sformatf(" %0d", tr.cov_type[i])};
    s = {
      s,
      $sformatf(
          "; wrap %0d trigger %0d stop_full %0d stop_trig %0d lost %0d; flush reads",
          tr.cov_wrap,
          tr.cov_trig,
          tr.cov_stop_full,
          tr.cov_stop_trig,
          tr.cov_lost
      )
    };
    for (int i = 0; i < 4; i++) s = {s, $sformatf(" %0d", st.cov_rd_stage[i])};
    s = {s, "; flush changes"};
    for (int i = 0; i < 4; i++) s = {s, $sformatf(" %0d", st.cov_chg_stage[i])};
    s = {
      s,
      $sformatf(
          "; clear in flush %0d; saturated %0d; fetch holds %0d",
          st.cov_clr_flush,
          st.cov_sat,
          tr.cov_fetch_hold
      )
    };
    $display("%s", s);
  endfunction

  // The default setup; each PLL's lock at the bring-up sets its PLL_EVT bit, an event of source
  // PLL (as the security tests' base tells the interrupt model)
  task setup_default();
    super.setup_default();
    if (!skip_pll_bringup) for (int p = 0; p < NUM_PLL; p++) env.sec.irqm.event_inst(IRQ_PLL, p);
  endtask

  // ---- Statistics registers ------------------------------------------------------------------
  task st_ctrl(bit en, bit frz);
    env.wr(stats_reg(STATS_CTRL), {30'd0, frz, en});
  endtask

  // Counter i of domain d: ST_SEL, then ST_LO (the snapshot), then ST_HI; v: the 48-bit value
  // and the flag as read
  task st_cnt(int unsigned d, int unsigned i, output longint v, output bit f);
    logic [31:0] lo;
    logic [31:0] hi;
    env.wr(st_reg(d, ST_SEL), 32'(i));
    env.read(st_reg(d, ST_LO), lo);
    env.read(st_reg(d, ST_HI), hi);
    v = {hi[15:0], lo};
    f = hi[31];
  endtask

  // Every counter of domain d (each read compared by the model)
  task st_dom(int unsigned d);
    longint v;
    bit     f;
    for (int i = 0; i < 16; i++) st_cnt(d, i, v, f);
    env.rd(st_reg(d, ST_SEL));
  endtask

  // A consistent set: FREEZE, every counter of the domains of mask, FREEZE off
  task st_set(logic [31:0] mask, string what);
    st_ctrl(1'b1, 1'b1);
    env.rd(stats_reg(STATS_STATUS));
    for (int d = 0; d < NUM_PD; d++) if (mask[d]) st_dom(d);
    env.rd(stats_reg(STATS_CTRL));
    st_ctrl(1'b1, 1'b0);
    $display("%t %s: counters of 0x%08h read frozen", $realtime, what, mask);
  endtask

  task st_clear(int unsigned d);
    env.wr(st_reg(d, ST_CMD), 32'h1);
  endtask

  task st_clear_all();
    env.wr(stats_reg(STATS_CMD), 32'h1);
  endtask

  // Counter i of d as the model holds it now, and as read from the registers (checked by the
  // model); the value read is returned for the test's own checks from its stimulus
  task st_expect(int unsigned d, int unsigned i, longint exp, string what);
    longint v;
    bit     f;
    st_cnt(d, i, v, f);
    check(v == exp, $sformatf(
          "%s: PD%0d counter %0d reads %0d, the sequence gives %0d", what, d, i, v, exp));
  endtask

  // ---- Domains -------------------------------------------------------------------------------
  // Every clock of domain d idle-gated (idle) or running
  // (running again: the devices active, and once every clock of d is out of its gating
  // handshake the idle auto-gating is cleared, so no clock is left gated without it)
  task dom_idle(int unsigned d, bit idle);
    for (int c = 0; c < NUM_CLK; c++) if (clk_pd(c) == d) env.drv.cdev[c].active_val = !idle;
    if (!idle) begin
      for (int n = 0; n < 200; n++) begin
        bit run;
        run = 1'b1;
        for (int c = 0; c < NUM_CLK; c++) begin
          if (clk_pd(c) == d && !(env.mon.c_cqreqn[c] && env.mon.c_cqacc[c])) run = 1'b0;
        end
        if (run || env.mon.settled[d] != 3) break;
        env.wait_cycles(1);
      end
      env.wait_cycles(4);
    end
    for (int c = 0; c < NUM_CLK; c++) begin
      logic [31:0] v;
      if (clk_pd(c) != d) continue;
      v                      = env.regs.get_rw(env.regs.clk_addr(c, CLK_CFG));
      v[CLK_CFG_AUTOGATE]    = idle;
      v[CLK_CFG_HYST_LSB+:8] = 8'd4;
      env.wr(env.regs.clk_addr(c, CLK_CFG), v);
    end
  endtask

  // Waits until the statistics model's registered class of domain d is c
  task wait_cls(int unsigned d, int c, int unsigned timeout, string what);
    `ARP_WAIT_UNTIL(st.C[d] == c, timeout, $sformatf("%s: PD%0d in class %0d", what, d, c))
  endtask

  // A DENIED result of d going to mode m: the first device slot denies
  task deny_once(int unsigned d, int m);
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[d][s].force_next = (s == 0) ? 1 : 0;
      env.drv.pdev[d][s].force_next = (s == 0) ? 1 : 0;
    end
    req(d, m);
    settle($sformatf("PD%0d denied", d));
    foreach (env.drv.qdev[d][s]) begin
      env.drv.qdev[d][s].force_next = -1;
      env.drv.pdev[d][s].force_next = -1;
    end
    env.wr(REG_PD_DENY, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, IRQ_ALL);
  endtask

  // A FAULT of d on its way ON (a withheld logic switch acknowledge), then the fault clear to OFF
  // and the switch answering again
  task fault_once(int unsigned d, int unsigned timeout);
    logic        [31:0] v;
    int unsigned        n;
    req(d, ModeOff);
    settle($sformatf("PD%0d OFF before its fault", d));
    env.wr(REG_ACK_TIMEOUT, 32'(timeout));
    env.drv.lseg[d][0].withhold_on = 1'b1;
    env.sb.fault_expect[d]         = 1'b1;
    req(d, ModeOn);
    n = 0;
    do begin
      env.wait_cycles(20);
      env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
      n += 20;
    end while (!v[5] && n < 40 * timeout);
    check(v[5], $sformatf("PD%0d: no FAULT after a withheld switch acknowledge", d));
    env.model.enter_fault(d, 1, 1);
    env.wait_cycles(10);
    env.sb.fault_clr_pend[d] = 1'b1;
    env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1);
    settle($sformatf("PD%0d OFF after the fault clear", d));
    env.drv.lseg[d][0].withhold_on = 1'b0;
    env.wr(REG_PD_FAULT, 32'hFFFF_FFFF);
    env.wr(REG_PD_DONE, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, IRQ_ALL);
    env.wr(REG_ACK_TIMEOUT, 32'h1000);
  endtask

  // Every domain of mask to mode m by software, settled
  task all_to(logic [31:0] mask, int m, string what);
    for (int d = 0; d < NUM_PD; d++) if (mask[d]) req(d, m);
    settle(what);
  endtask

  function logic [31:0] pd_all();
    return 32'((64'd1 << NUM_PD) - 1);
  endfunction

  // ---- Trace registers -----------------------------------------------------------------------
  task tr_ctrl(bit en, bit stop, bit trig);
    env.wr(tr_reg(TR_CTRL), {29'd0, trig, stop, en});
  endtask

  task tr_restart();
    env.wr(tr_reg(TR_CMD), 32'h1);
  endtask

  // Every status register of the trace (each compared by the model)
  task tr_status();
    env.rd(tr_reg(TR_STATUS));
    env.rd(tr_reg(TR_TRIG_POS));
    env.rd(tr_reg(TR_LOST));
    env.rd(tr_reg(TR_RPTR));
  endtask

  // Words [w0, w0 + n) of the RAM through the read pointer: TR_RPTR, then LO and HI of each
  // record (each read compared by the model with its copy of the RAM)
  task tr_dump(int unsigned w0, int unsigned n);
    logic [31:0] v;
    if (n == 0) return;
    env.wr(tr_reg(TR_RPTR), 32'(w0));
    for (int i = 0; i < n; i++) begin
      env.read(tr_reg(TR_DATA_LO), v);
      env.read(tr_reg(TR_DATA_HI), v);
    end
  endtask

  // Waits until the trace model has written every record it captured (nothing pending or in the
  // FIFO)
  task tr_drain(string what);
    tr_wait_init(what);
    `ARP_WAIT_UNTIL(!tr.busy(), 4 * (tr.NSRC + 8), what)
  endtask

  // Waits until the trace's clear walk is over (TRACE_DEPTH cycles from the reset: no record is
  // captured before)
  task tr_wait_init(string what);
    `ARP_WAIT_UNTIL(tr.init_done(), TRACE_DEPTH + 100, {what, ": the trace's clear walk over"})
  endtask
endclass
