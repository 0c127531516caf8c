// Full-queue stall bound (specification: full-queue stall bound, behaviour cycle by cycle and what
// the APB side sees): domain D is held ON by its debug power request and given QDEPTH requests
// (OFF and MEM_RET in turn, MEM_RET last), which fill its queue; every request past them (FULL_RET,
// a mode no queued request has) is sent as a raw posted write the reference model does not see.
// - With QSTALL_LIMIT = L: a request to the full queue is dropped L + 1 aon_clk cycles into its
//   execute stage: the secure line (IRQ_EN bit 23 only) rises at least L + 1 and at most L + 8
//   cycles after the write completed on APB (the write executes within five aon_clk edges of its
//   push, uarch Latency; the line is registered; one cycle of sampling); PD_QOVF shows bit D alone,
//   IRQ_RAW bit 23 is set and PD_STATUS still shows QDEPTH requests queued.
// - K requests to the full queue, then a read of ID, a write and a read of another domain's
//   PD_WEIGHT: the ID read completes at least K (L + 1) and at most K (L + 1) + 33 cycles after the
//   first of them (the bound per command, the FIFO's drain, a read's latency of at most 19
//   apb_clk cycles and the first request's crossing), and returns the identification value.
// - Clearing PD_QOVF leaves the QOVF pending bit, clearing the pending bit leaves PD_QOVF clear.
// - With QSTALL_LIMIT = 0 the request to the full queue is dropped in its first execute cycle (the
//   line within 1 to 8 cycles of the write); a request of another domain, whose queue has room, is
//   posted with no wait state, runs and sets no PD_QOVF bit.
// - After the request falls, D goes through its queued requests and settles at MEM_RET (the
//   scoreboard checks every transition against the model, which never saw the dropped FULL_RET).
// Cycle budget: about 6 (L + 1) + 4,000 per transition.
class arp_test_qbound_hold extends arp_test_wkup_base;
  localparam int unsigned K = 3;  // requests to the full queue ahead of the ID read
  localparam int unsigned LineSlack = 7;  // see above: line at most L + 1 + LineSlack cycles
  localparam int unsigned ReadSlack = 33;  // see above

  int unsigned lim;
  int unsigned d;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  // A transfer the reference model does not see (a request it would otherwise queue)
  task raw(bit write, logic [15:0] addr, logic [31:0] wdata, output arp_apb_txn t);
    t         = new(write, addr, wdata, 4'hF);
    t.exp_err = 1'b0;
    env.apb.xfer(t, write);
  endtask

  task raw_rd(logic [15:0] addr, output logic [31:0] v);
    arp_apb_txn t;
    raw(1'b0, addr, '0, t);
    v = t.rdata;
  endtask

  task raw_wr(logic [15:0] addr, logic [31:0] v);
    arp_apb_txn t;
    raw(1'b1, addr, v, t);
  endtask

  // Waits for the secure line; returns the cycles from t0 to the first cycle it is seen high
  task wait_line(longint t0, int unsigned max, string what, output longint dt);
    `ARP_WAIT_UNTIL(env.pmu_vif.irq === 1'b1, max, what)
    dt = env.cycle() - t0;
  endtask

  task check_qovf(logic [31:0] exp, string when);
    logic [31:0] v;
    raw_rd(REG_PD_QOVF, v);
    check(v == exp, $sformatf("%s: PD_QOVF 0x%08h, expected 0x%08h", when, v, exp));
  endtask

  task check_pend(bit exp, string when);
    logic [31:0] v;
    raw_rd(REG_IRQ_RAW, v);
    check(v[IRQ_QOVF] == exp, $sformatf(
          "%s: IRQ_RAW bit 23 %0b, expected %0b", when, v[IRQ_QOVF], exp));
  endtask

  task check_queue(string when);
    logic [31:0] v;
    raw_rd(pd_reg(d, PD_STATUS), v);
    check(v[PD_ST_QLEVEL_LSB+:4] == QDEPTH && v[PD_ST_CUR_LSB+:2] == 2'(ModeOn), $sformatf(
          "%s: PD_STATUS of PD%0d 0x%08h, expected queue level %0d, mode ON", when, d, v, QDEPTH));
  endtask

  // Clears the QOVF pending bit and PD_QOVF; the line low after
  task clear_all(string when);
    raw_wr(REG_PD_QOVF, 32'hFFFF_FFFF);
    raw_wr(REG_IRQ_RAW, 32'h1 << IRQ_QOVF);
    check_qovf('0, when);
    check_pend(1'b0, when);
    env.wait_cycles(4);
    check(env.pmu_vif.irq === 1'b0, $sformatf("%s: secure line high", when));
  endtask

  task body();
    arp_apb_txn        t;
    longint            t0;
    longint            dt;
    logic       [31:0] v;
    d   = NUM_PD - 1;
    lim = 40 + $urandom_range(24, 0);
    wkdv_setup();
    // QOVF of every domain is left to this test's own reads
    env.sec.irqm.set_active(IRQ_QOVF, 1'b1);
    for (int i = 0; i < NUM_PD; i++) env.sec.irqm.pend[IRQ_QOVF][i] = arp_sec_irq::P_X;
    env.rd(REG_QSTALL_LIMIT);  // the reset value, checked by the register model
    dbg_set(d, 1'b1);
    wait_ack(d, 1'b1, 4000, "acknowledge of the request");
    env.wr(REG_QSTALL_LIMIT, 32'hFF00_0000 | lim);  // [31:24] reserved: ignored
    env.rd(REG_QSTALL_LIMIT);
    env.wr(REG_IRQ_EN, 32'h1 << IRQ_QOVF);
    for (int i = 0; i < QDEPTH; i++) sw_req(d, ((QDEPTH - 1 - i) % 2 == 0) ? ModeMemRet : ModeOff);
    env.wait_cycles(40);
    check_queue("queue filled under the hold");
    check_qovf('0, "queue full, nothing dropped yet");
    check(env.pmu_vif.irq === 1'b0, "secure line high before any drop");

    // One request to the full queue, the FIFO empty before it
    raw(1'b1, pd_reg(d, PD_REQ), ModeFullRet, t);
    check(t.waits == 0, $sformatf("request to the full queue: %0d wait states", t.waits));
    t0 = env.cycle();
    wait_line(t0, lim + 1 + LineSlack + 2, "QOVF on the secure line", dt);
    $display("QBOUND %s: LIMIT %0d, line high %0d aon_clk cycles after the write", name, lim, dt);
    check(dt >= lim + 1 && dt <= lim + 1 + LineSlack, $sformatf(
          "LIMIT %0d: line high %0d cycles after the write, expected %0d to %0d",
          lim,
          dt,
          lim + 1,
          lim + 1 + LineSlack
          ));
    check_qovf(32'h1 << d, "after the first drop");
    check_pend(1'b1, "after the first drop");
    check_queue("after the first drop");

    // K requests to the full queue, then reads and a write of other ranges behind them
    t0 = env.cycle();
    for (int i = 0; i < K; i++) raw_wr(pd_reg(d, PD_REQ), ModeFullRet);
    raw_rd(REG_ID, v);
    dt = env.cycle() - t0;
    $display("QBOUND %s: ID read behind %0d requests to the full queue: %0d aon_clk cycles", name,
             K, dt);
    check(v == ID_VALUE, $sformatf("ID read behind the waits: 0x%08h", v));
    check(dt >= K * (lim + 1) && dt <= K * (lim + 1) + ReadSlack, $sformatf(
          "ID read behind %0d waits completed in %0d cycles, expected %0d to %0d",
          K,
          dt,
          K * (lim + 1),
          K * (lim + 1) + ReadSlack
          ));
    raw_wr(pd_reg(0, PD_WEIGHT), 32'h0000_0203);
    raw_rd(pd_reg(0, PD_WEIGHT), v);
    check(v == 32'h0000_0203, $sformatf("PD_WEIGHT of PD0 read back 0x%08h after the drops", v));
    raw_wr(pd_reg(0, PD_WEIGHT), env.regs.get_rw(pd_reg(0, PD_WEIGHT)));
    check_qovf(32'h1 << d, "after the further drops");
    check_queue("after the further drops");

    // The event register and the pending bit clear independently
    raw_wr(REG_PD_QOVF, 32'h1 << d);
    check_qovf('0, "PD_QOVF cleared");
    check_pend(1'b1, "PD_QOVF cleared, pending bit kept");
    check(env.pmu_vif.irq === 1'b1, "secure line fell with the PD_QOVF clear");
    clear_all("pending bit cleared");

    // The shortest bound: dropped in the first execute cycle; a queue with room takes its request
    env.wr(REG_QSTALL_LIMIT, 32'h0);
    env.rd(REG_QSTALL_LIMIT);
    raw(1'b1, pd_reg(d, PD_REQ), ModeFullRet, t);
    t0 = env.cycle();
    wait_line(t0, 1 + LineSlack + 2, "QOVF at LIMIT 0", dt);
    $display("QBOUND %s: LIMIT 0, line high %0d aon_clk cycles after the write", name, dt);
    check(dt >= 1 && dt <= 1 + LineSlack, $sformatf(
          "LIMIT 0: line high %0d cycles after the write, expected 1 to %0d", dt, 1 + LineSlack));
    check_qovf(32'h1 << d, "LIMIT 0");
    check_queue("LIMIT 0");
    env.write(pd_reg(0, PD_REQ), ModeOn, 4'hF, 0, t);
    check(t.waits == 0, $sformatf("request of PD0 at LIMIT 0: %0d wait states", t.waits));
    `ARP_WAIT_UNTIL(env.mon.settled[0] == ModeOn, 4000, "PD0 ON at LIMIT 0")
    check_qovf(32'h1 << d, "PD0 served at LIMIT 0");
    clear_all("end of the drops");
    env.wr(REG_QSTALL_LIMIT, QSTALL_LIMIT_RST);

    // The hold falls: the queued requests run, none of the dropped ones
    dbg_set(d, 1'b0);
    wait_ack(d, 1'b0, 4, "acknowledge fall after the request fell");
    settle("request released: the queued requests served", 4000 * (QDEPTH + 2));
    check(env.mon.settled[d] == ModeMemRet, $sformatf(
          "PD%0d settled at %0d after the request fell, expected MEM_RET (the last queued)",
          d,
          env.mon.settled[d]
          ));
    env.rd(pd_reg(d, PD_STATUS));
    check_qovf('0, "after the queue drained");
    req(0, ModeOff);
    settle("PD0 OFF");
    env.check_status();
    wkdv_finish();
  endtask
endclass
