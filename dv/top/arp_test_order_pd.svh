// Reads behind commands of the register block's own registers and the system state range
// (specification: registers, access classes, "Read behind a command"; the fault clear's PD_STATUS
// busy; the system power-state controller's move timing): each command below is written and its
// status read right behind it, two APB transfers back to back, timed at the register block's
// ports by arp_order_pair; the value read must show the command:
// - PD_REQ ON of an OFF domain: PD_STATUS busy, a queued request or the target ON; then a read
//   while the transition shows at the pins (the model predicts busy);
// - RST_CFG software assert of a released reset domain: RST_STATUS bit r low;
// - PD_FAULT_CLR of a domain in FAULT: PD_STATUS busy ("high from the clear until it ends");
// - SEC_VIOL_CLR after a violation: SEC_VIOL_COUNT zero;
// - CLK_CFG ratio change of a running clock: CLK_STATUS change in flight or the new ratio; the
//   same for a change written right behind another change of the clock;
// - SYS_CMD of a row that moves domains: SYS_STATUS ENTRY and the row as the target row.
// Each precondition is read and checked before its command. Every read is also compared with
// the reference model where it predicts the register.
class arp_test_order_pd extends arp_test_sys_base;
  localparam int unsigned TIMEOUT = 300;
  localparam int unsigned Row = 1;

  arp_order_pair o;

  function new(arp_env env, string name);
    super.new(env, name);
    o = new(env, name);
  endfunction

  task pd_req_case(int unsigned d);
    logic [31:0] v;
    int          g;
    env.read(env.regs.pd_addr(d, PD_STATUS), v);
    check(v[1:0] == 2'd0 && !v[PD_ST_BUSY] && v[PD_ST_QLEVEL_LSB+:4] == 0, $sformatf(
          "PD%0d: PD_STATUS 0x%08h: not settled OFF before the request", d, v));
    o.start();
    req(d, ModeOn);
    o.read_behind(env.regs.pd_addr(d, PD_REQ), env.regs.pd_addr(d, PD_STATUS), v, g, $sformatf(
                  "PD_REQ ON of PD%0d", d));
    check(v[PD_ST_BUSY] || v[PD_ST_QLEVEL_LSB+:4] != 0 || v[PD_ST_TGT_LSB+:2] == 2'd3, $sformatf(
          "PD%0d: PD_STATUS 0x%08h behind PD_REQ ON: not busy, nothing queued, target not ON", d, v
          ));
    // Once the transition shows at the pins, a read while it runs: compared with the reference
    // model, which predicts busy high while the record it opened is still open at the read's end
    while (env.mon.rec[d] == null && env.mon.settled[d] != 3) env.wait_cycles(1);
    env.rd(env.regs.pd_addr(d, PD_STATUS));
    settle($sformatf("PD%0d ON", d));
  endtask

  task rst_case(int unsigned r);
    logic [31:0] v;
    int          g;
    logic [15:0] a;
    a = env.regs.rst_addr(r);
    env.read(REG_RST_STATUS, v);
    check(v[r], $sformatf("RST_STATUS 0x%08h: reset domain %0d not released before the assert", v, r
          ));
    o.start();
    env.wr(a, 32'h1 << RST_CFG_SW_ASSERT);
    o.read_behind(a, REG_RST_STATUS, v, g, $sformatf("RST_CFG assert of reset domain %0d", r));
    check(!v[r], $sformatf(
          "RST_STATUS 0x%08h behind the software assert: reset domain %0d still released", v, r));
    // Released again with the domain OFF (the sequencer holds its resets then), so that the
    // release is no reset release under a powered domain
    req(rst_pd(r), ModeOff);
    settle($sformatf("PD%0d OFF with reset domain %0d asserted by software", rst_pd(r), r));
    env.wr(a, 32'h0);
  endtask

  task fault_clr_case(int unsigned d);
    logic        [31:0] v;
    int                 g;
    int unsigned        n;
    env.wr(REG_ACK_TIMEOUT, 32'(TIMEOUT));
    env.drv.lseg[d][0].withhold_on = 1'b1;
    env.sb.fault_expect[d]         = 1'b1;
    req(d, ModeOn);
    n = 0;
    do begin
      env.wait_cycles(20);
      env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
      n += 20;
    end while (!v[PD_ST_FAULT] && n < 20 * TIMEOUT);
    check(v[PD_ST_FAULT], $sformatf("PD%0d not in FAULT (segment withheld)", d));
    env.model.enter_fault(d, 1, 1);
    env.wait_cycles(20);
    env.read(env.regs.pd_addr(d, PD_STATUS), v);
    check(v[PD_ST_FAULT] && !v[PD_ST_BUSY], $sformatf(
          "PD%0d: PD_STATUS 0x%08h: not in FAULT, not busy, before the clear", d, v));
    env.drv.lseg[d][0].withhold_on = 1'b0;
    env.sb.fault_clr_pend[d]       = 1'b1;
    o.start();
    env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1);
    // Not compared with the reference model: it applies the clear's record at the read's APB
    // completion, and a clear this short can close at OFF between the read's execute cycle and
    // then (the read still shows FAULT and busy); the busy bit is checked here
    o.read_behind(env.regs.pd_addr(d, PD_FAULT_CLR), env.regs.pd_addr(d, PD_STATUS), v, g,
                  $sformatf("PD_FAULT_CLR of PD%0d", d), 1'b0);
    check(v[PD_ST_BUSY], $sformatf("PD%0d: PD_STATUS 0x%08h behind PD_FAULT_CLR: not busy", d, v));
    settle($sformatf("PD%0d OFF after the clear", d));
    env.wr(REG_ACK_TIMEOUT, 32'h1000);
  endtask

  // Clock c of an ON domain, outside every DVFS domain, on the reference clock at ratio 1: a
  // ratio change, then a change written right behind another change of the same clock
  task clk_case(int unsigned c);
    logic [31:0] v;
    int          g;
    logic [15:0] a;
    logic [15:0] s;
    a = env.regs.clk_addr(c, CLK_CFG);
    s = env.regs.clk_addr(c, CLK_STATUS);
    env.read(s, v);
    check(v[CLK_ST_GATE_OPEN] && !v[CLK_ST_BUSY] && v[11:4] == 8'h00, $sformatf(
          "clock %0d: CLK_STATUS 0x%08h: not running at source 0, ratio 1, before the change", c, v
          ));
    o.start();
    env.wr(a, 32'h0000_0020);
    o.read_behind(a, s, v, g, $sformatf("CLK_CFG ratio 3 of clock %0d", c), 1'b0);
    check(v[CLK_ST_BUSY] || (v[7:4] == 4'd0 && v[11:8] == 4'd2), $sformatf(
          "clock %0d: CLK_STATUS 0x%08h behind CLK_CFG ratio 3: no change in flight, not ratio 3",
          c,
          v
          ));
    env.wait_cycles(400);
    env.read(s, v);
    // Two changes back to back, then the read: the second change or a change in flight
    env.wr(a, 32'h0000_0030);
    o.start();
    env.wr(a, 32'h0000_0010);
    o.read_behind(a, s, v, g, $sformatf("CLK_CFG ratio 2 behind ratio 4 of clock %0d", c), 1'b0);
    check(v[CLK_ST_BUSY] || (v[7:4] == 4'd0 && v[11:8] == 4'd1), $sformatf(
          "clock %0d: CLK_STATUS 0x%08h behind CLK_CFG ratio 2 (behind ratio 4): %s",
          c,
          v,
          "no change in flight, not ratio 2"
          ));
    env.wait_cycles(400);
    env.read(s, v);
    env.wr(a, 32'h0000_0000);
    env.wait_cycles(400);
    env.read(s, v);
  endtask

  task sec_case();
    logic [31:0] v;
    int          g;
    logic [15:0] a;
    a = 16'(SEC_BASE + SEC_VIOL_COUNT);
    // A non-secure read of a secure-only register: a violation
    env.read(REG_WAKE_IN, v, 1'b1, 1'b1);
    env.read(a, v);
    check(v[7:0] != 0, $sformatf("SEC_VIOL_COUNT 0x%08h: no violation counted (test error)", v));
    o.start();
    env.wr(16'(SEC_BASE + SEC_VIOL_CLR), 32'h1);
    o.read_behind(16'(SEC_BASE + SEC_VIOL_CLR), a, v, g, "SEC_VIOL_CLR");
    check(v[7:0] == 0, $sformatf("SEC_VIOL_COUNT 0x%08h behind SEC_VIOL_CLR", v));
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_SEC_VIOL);
  endtask

  task sys_case();
    logic [31:0] v;
    int          g;
    masks[Row] = 32'((64'd1 << NUM_PD) - 1);
    for (int d = 0; d < NUM_PD; d++) modes[Row][d] = ModeOff;
    write_row(Row);
    wait_sys_idle("before the move");
    env.read(sys_reg(SYS_STATUS), v);
    check(!v[SYS_ST_ENTRY] && !v[SYS_ST_EXIT], $sformatf(
          "SYS_STATUS 0x%08h: a move in progress before SYS_CMD", v));
    o.start();
    sys_cmd(Row);
    o.read_behind(sys_reg(SYS_CMD), sys_reg(SYS_STATUS), v, g, $sformatf("SYS_CMD row %0d", Row));
    check(v[SYS_ST_ENTRY] && v[6:4] == 3'(Row), $sformatf(
          "SYS_STATUS 0x%08h behind SYS_CMD row %0d: expected ENTRY and target row %0d", v, Row, Row
          ));
    wait_sys_idle($sformatf("move to row %0d", Row));
    check_row_at_pins(Row, $sformatf("row %0d", Row));
    check_sys($sformatf("row %0d", Row));
    settle("after the move");
    clear_evt();
  endtask

  task body();
    int unsigned dn;
    setup_default();
    dn = NUM_PD - 1;
    pd_req_case(0);
    rst_case(0);
    fault_clr_case(dn);
    // A clock of the fault clear's domain (outside every DVFS domain), the domain ON again
    req(dn, ModeOn);
    settle($sformatf("PD%0d ON", dn));
    for (int c = 0; c < NUM_CLK; c++) begin
      if (clk_pd(c) == dn && clk_dvfs(c) < 0) begin
        clk_case(c);
        break;
      end
    end
    // Every domain ON, so that the row's OFF moves them
    for (int d = 0; d < NUM_PD; d++) if (env.model.last_target(d) != ModeOn) req(d, ModeOn);
    settle("domains ON before the move");
    sys_case();
    env.check_status();
    // Last: the violation's non-secure access (the interrupt banks are predicted by the
    // security model from then on), with every pending bit cleared first
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    sec_case();
    o.report();
    n_local_errors += o.n_errors;
  endtask
endclass
