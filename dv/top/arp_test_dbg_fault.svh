// Debug power requests on a domain in FAULT (specification: debug power requests, behaviour: a
// domain in FAULT keeps its FAULT, the hold does not clear it, and the acknowledge stays low
// until software has cleared the fault and the domain has come up; the policy unit's FAULT and
// software fault clear, which ends at OFF). The FAULT is provoked as in the acknowledge timeout
// test: a logic switch segment of domain D withholds its acknowledge on the way up, and the
// sequencer's acknowledge timeout (ACK_TIMEOUT = Timeout) puts D in FAULT.
// 1. Software requests ON: FAULT. D's request rises: for 3 Timeout cycles D stays in FAULT (the
//    pins keep isolation and the switch controls, PD_STATUS reads FAULT) with the acknowledge
//    low; DBG_REQ reads the request, DBG_ACK 0, DBG_EVT the request's rise. The request falls and
//    rises again in FAULT: nothing changes. The segment answers again and software clears the
//    fault under the request: D reaches OFF (the clear) and comes up ON under the hold; the
//    acknowledge rises only then, with D ON and its clocks running. The request falls: D returns
//    to OFF (its own target after a FAULT).
// 2. D OFF, the segment withheld again: D's request itself raises D, into FAULT: the acknowledge
//    never rises. The request falls in FAULT; software clears the fault: D goes OFF and stays OFF
//    (no request). A new request then brings D ON with its acknowledge.
// The power, debug and interrupt models check every cycle; the test checks the pins and the
// registers above. Cycle budget: 20 Timeout cycles to a FAULT, 4,000 per power-up.
class arp_test_dbg_fault extends arp_test_wkup_base;
  localparam int unsigned Timeout = 200;  // ACK_TIMEOUT
  localparam int unsigned FltSwLgc = 1;  // arp_fault_e: logic switch acknowledge
  localparam int unsigned IrqFault = 2;

  int unsigned d;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  // Polls PD_STATUS of d until FAULT (20 Timeout cycles at most); then the model is told the
  // fault's step and code, which a later read compares
  task wait_fault(string what);
    logic        [31:0] v;
    int unsigned        n;
    n = 0;
    do begin
      env.wait_cycles(20);
      env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
      n += 20;
      check(env.pmu_vif.dbg_ack[d] !== 1'b1, $sformatf(
            "%s: acknowledge high on the way into FAULT", what));
    end while (!v[PD_ST_FAULT] && n < 20 * Timeout);
    check(v[PD_ST_FAULT], $sformatf("%s: PD%0d not in FAULT after %0d cycles", what, d, n));
    env.model.enter_fault(d, StepLgcOn, FltSwLgc);
    env.rd(env.regs.pd_addr(d, PD_STATUS));
  endtask

  // For n cycles in FAULT: acknowledge low, isolation on and the switch controls unchanged
  task fault_hold(int unsigned n, string what);
    logic [NUM_LGC_SEG-1:0] lgc;
    logic [NUM_RAM_SEG-1:0] ram;
    logic [           31:0] v;
    lgc = env.pmu_vif.lgc_seg_en[d];
    ram = env.pmu_vif.ram_seg_en[d];
    for (int i = 0; i < n; i++) begin
      env.wait_cycles(1);
      if (env.pmu_vif.dbg_ack[d] !== 1'b0 || env.pmu_vif.iso_en[d] !== 1'b1 ||
          env.pmu_vif.lgc_seg_en[d] !== lgc || env.pmu_vif.ram_seg_en[d] !== ram) begin
        check(1'b0, $sformatf(
              "%s, cycle %0d: acknowledge %b, isolation %b, or the switch controls moved in FAULT",
              what,
              env.cycle(),
              env.pmu_vif.dbg_ack[d],
              env.pmu_vif.iso_en[d]
              ));
        break;
      end
    end
    env.read(env.regs.pd_addr(d, PD_STATUS), v);
    check(v[PD_ST_FAULT], $sformatf("%s: PD_STATUS 0x%08h: FAULT left without a clear", what, v));
  endtask

  // DBG_REQ, DBG_ACK and DBG_EVT against the test's expectation; DBG_EVT then cleared
  task dbg_regs(bit rq, bit ak, bit ev, string what);
    logic [31:0] v;
    dbg_read(DbgReq, v);
    check(v == (32'(rq) << d), $sformatf("%s: DBG_REQ 0x%08h", what, v));
    dbg_read(DbgAck, v);
    check(v == (32'(ak) << d), $sformatf("%s: DBG_ACK 0x%08h", what, v));
    dbg_read(DbgEvt, v);
    check(v == (32'(ev) << d), $sformatf("%s: DBG_EVT 0x%08h", what, v));
    env.wr(DbgBase + DbgEvt, 32'h1 << d);
  endtask

  // The software clear of d's FAULT (the segment answering again)
  task fault_clear();
    env.drv.lseg[d][0].withhold_on = 1'b0;
    env.sb.fault_clr_pend[d]       = 1'b1;
    env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1);
  endtask

  task clear_flags();
    env.wr(REG_PD_FAULT, 32'hFFFF_FFFF);
    env.wr(REG_PD_FCLR_DONE, 32'hFFFF_FFFF);
    env.wr(REG_PD_DONE, 32'hFFFF_FFFF);
    env.wr(RegIrqRaw, 32'h1 << IrqFault);
  endtask

  task body();
    logic   [31:0] v;
    longint        t_clr;
    d = NUM_PD - 1;
    wkdv_setup();
    env.wr(REG_ACK_TIMEOUT, 32'(Timeout));
    // ---- 1. A request on a domain already in FAULT ----
    env.drv.lseg[d][0].withhold_on = 1'b1;
    env.sb.fault_expect[d]         = 1'b1;
    req(d, ModeOn);
    wait_fault("1: software ON");
    dbg_set(d, 1'b1);
    fault_hold(3 * Timeout, "1: request on a domain in FAULT");
    dbg_regs(1'b1, 1'b0, 1'b1, "1: request in FAULT");
    dbg_set(d, 1'b0);
    fault_hold(50, "1: request fell in FAULT");
    dbg_set(d, 1'b1);
    fault_hold(50, "1: request rose again in FAULT");
    dbg_regs(1'b1, 1'b0, 1'b1, "1: request rose again in FAULT");
    // The clear under the request: OFF, then ON under the hold
    t_clr = env.cycle();
    fault_clear();
    `ARP_WAIT_UNTIL(
        env.mon.rec[d] == null && env.mon.settled[d] == ModeOff || env.pmu_vif.dbg_ack[d] === 1'b1,
        4000, "1: the fault clear under the request reaching OFF")
    check(env.pmu_vif.dbg_ack[d] === 1'b0, "1: acknowledge high before the clear reached OFF");
    wait_ack(d, 1'b1, 4000, "1: acknowledge once the domain came up after the clear");
    check(env.mon.pin_on(d) && env.mon.clk_run_state(d) && env.mon.clk_all_running(d), $sformatf(
          "1: acknowledge high with PD%0d not ON or its clocks not running (stopped:%s)",
          d,
          env.mon.clk_stopped_list(
              d
          )
          ));
    $display("DBG FAULT %s: acknowledge %0d cycles after the fault clear's write", name,
             env.cycle() - t_clr);
    env.wait_cycles(20);
    env.read(env.regs.pd_addr(d, PD_STATUS), v);
    check(!v[PD_ST_FAULT] && v[1:0] == 2'(ModeOn), $sformatf(
          "1: PD_STATUS 0x%08h after the clear under the request, expected ON without FAULT", v));
    env.rd(REG_PD_FCLR_DONE);
    dbg_regs(1'b1, 1'b1, 1'b0, "1: ON after the clear");
    dbg_set(d, 1'b0);
    wait_ack(d, 1'b0, 4, "1: acknowledge fall after the request fell");
    settle("1: request released");
    check(env.mon.settled[d] == ModeOff, "1: domain not back at OFF after the request fell");
    clear_flags();
    // ---- 2. The request's own power-up ends in FAULT ----
    env.drv.lseg[d][0].withhold_on = 1'b1;
    env.sb.fault_expect[d]         = 1'b1;
    dbg_set(d, 1'b1);
    wait_fault("2: the request's power-up");
    fault_hold(3 * Timeout, "2: FAULT under the request");
    dbg_regs(1'b1, 1'b0, 1'b1, "2: FAULT under the request");
    dbg_set(d, 1'b0);
    fault_hold(50, "2: request fell in FAULT");
    fault_clear();
    wait_mode(d, ModeOff, "2: the fault clear without a request", 4000);
    env.wait_cycles(200);
    check(env.mon.pin_on(d) == 1'b0 && env.mon.rec[d] == null && env.mon.settled[d] == ModeOff,
          "2: domain left OFF after a clear without a request");
    env.read(env.regs.pd_addr(d, PD_STATUS), v);
    check(!v[PD_ST_FAULT] && v[1:0] == 2'(ModeOff), $sformatf(
          "2: PD_STATUS 0x%08h after the clear, expected OFF without FAULT", v));
    clear_flags();
    dbg_set(d, 1'b1);
    wait_ack(d, 1'b1, 4000, "2: acknowledge of a new request after the clear");
    check(env.mon.pin_on(d), "2: acknowledge high with the domain not ON");
    dbg_set(d, 1'b0);
    wait_ack(d, 1'b0, 4, "2: acknowledge fall");
    settle("2: request released");
    env.check_status();
    wkdv_finish();
  endtask
endclass
