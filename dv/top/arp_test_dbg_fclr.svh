// Debug power requests, a fault clear with the switch still failing and a request on a FAULT
// domain's parent (specification: debug power requests, behaviour: a domain in FAULT keeps its
// FAULT and its acknowledge stays low until software has cleared the fault and the domain has
// come up; a fault clear under the hold is served as any clear, then the hold brings the domain up
// from OFF like any ON target; while in FAULT under the hold the domain's parents stay raised;
// the hold is above every other target). Domain D (the last) is a dependency child of P (the one
// before it); a logic switch segment of D withholds its acknowledge on the way up and the
// sequencer's acknowledge timeout (ACK_TIMEOUT = Timeout) puts D in FAULT.
// A. D's request raises P, then D: FAULT. For 3 Timeout cycles D stays in FAULT with the
//    acknowledge low and P ON at the pins. Software clears the fault with the segment still
//    withholding: D reaches OFF, the hold brings it up again and it enters FAULT again, the
//    acknowledge never high, P still ON. The segment answers and software clears again: OFF,
//    then ON under the hold, the acknowledge only then. The request falls: D and P settle where
//    the model expects, D at OFF (its own target after a FAULT).
// B. Software requests D ON with the segment withheld: FAULT. P's request rises: P's
//    acknowledge once P is ON, D still in FAULT (pins unchanged, acknowledge low, PD_STATUS
//    FAULT). P's request falls: its acknowledge falls, D still in FAULT. The segment answers and
//    software clears D: D goes OFF and stays OFF.
// The power, debug and interrupt models check every cycle; the test checks the pins and the
// registers above. Cycle budget: 20 Timeout cycles to a FAULT, 4,000 per power-up.
class arp_test_dbg_fclr extends arp_test_wkup_base;
  localparam int unsigned Timeout = 200;  // ACK_TIMEOUT
  localparam int unsigned FltSwLgc = 1;  // arp_fault_e: logic switch acknowledge
  localparam int unsigned IrqFault = 2;

  int unsigned d;
  int unsigned p;
  int unsigned n_fault;  // FAULTs of D entered (each seen in PD_STATUS)

  function new(arp_env env, string name);
    super.new(env, name);
    n_fault = 0;
  endfunction

  // Polls PD_STATUS of D until FAULT (20 Timeout cycles at most), the acknowledge low meanwhile;
  // then the model is told the fault's step and code, which a later read compares
  task wait_fault(string what);
    logic        [31:0] v;
    int unsigned        k;
    k = 0;
    do begin
      env.wait_cycles(20);
      env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
      k += 20;
      check(env.pmu_vif.dbg_ack[d] !== 1'b1, $sformatf(
            "%s: acknowledge high on the way into FAULT", what));
    end while (!v[PD_ST_FAULT] && k < 20 * Timeout);
    check(v[PD_ST_FAULT], $sformatf("%s: PD%0d not in FAULT after %0d cycles", what, d, k));
    env.model.enter_fault(d, StepLgcOn, FltSwLgc);
    env.rd(env.regs.pd_addr(d, PD_STATUS));
    n_fault++;
  endtask

  // For n cycles with D in FAULT: D's acknowledge low, isolation on and its switch controls
  // unchanged; with p_on, P ON at the pins throughout
  task fault_hold(int unsigned n, bit p_on, string what);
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
      if (p_on && !env.mon.pin_on(p)) begin
        check(1'b0, $sformatf(
              "%s, cycle %0d: parent PD%0d not ON at the pins while PD%0d is in FAULT",
              what,
              env.cycle(),
              p,
              d
              ));
        break;
      end
    end
    env.read(env.regs.pd_addr(d, PD_STATUS), v);
    check(v[PD_ST_FAULT], $sformatf("%s: PD_STATUS 0x%08h: FAULT left without a clear", what, v));
  endtask

  // DBG_REQ and DBG_ACK against the test's expectation (bit masks of domains)
  task dbg_regs(logic [31:0] rq, logic [31:0] ak, string what);
    logic [31:0] v;
    dbg_read(DbgReq, v);
    check(v == rq, $sformatf("%s: DBG_REQ 0x%08h, expected 0x%08h", what, v, rq));
    dbg_read(DbgAck, v);
    check(v == ak, $sformatf("%s: DBG_ACK 0x%08h, expected 0x%08h", what, v, ak));
  endtask

  // The software clear of D's FAULT; answer: the segment acknowledges again
  task fault_clear(bit answer);
    if (answer) env.drv.lseg[d][0].withhold_on = 1'b0;
    env.sb.fault_clr_pend[d] = 1'b1;
    env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1);
  endtask

  task clear_flags();
    env.wr(REG_PD_FAULT, 32'hFFFF_FFFF);
    env.wr(REG_PD_FCLR_DONE, 32'hFFFF_FFFF);
    env.wr(REG_PD_DONE, 32'hFFFF_FFFF);
    env.wr(RegIrqRaw, 32'h1 << IrqFault);
    env.wr(DbgBase + DbgEvt, 32'hFFFF_FFFF);
  endtask

  task body();
    logic [31:0] v;
    bit          err;
    bit          up;
    d = NUM_PD - 1;
    p = NUM_PD - 2;
    wkdv_setup();
    env.wr(REG_ACK_TIMEOUT, 32'(Timeout));
    dep(d, 32'd1 << p, err);
    check(!err, "dependency row refused");
    // ---- A. A clear under the request with the switch still failing ----
    env.drv.lseg[d][0].withhold_on = 1'b1;
    env.sb.fault_expect[d]         = 1'b1;
    dbg_set(d, 1'b1);
    wait_fault("A: the request's power-up");
    fault_hold(3 * Timeout, 1'b1, "A: FAULT under the request");
    dbg_regs(32'd1 << d, 32'h0, "A: FAULT under the request");
    fault_clear(1'b0);
    `ARP_WAIT_UNTIL(
        env.mon.rec[d] == null && env.mon.settled[d] == ModeOff || env.pmu_vif.dbg_ack[d] === 1'b1,
        4000, "A: the first fault clear under the request reaching OFF")
    // The clear's record consumed the expectation: the hold's power-up is provoked to FAULT too
    env.sb.fault_expect[d] = 1'b1;
    check(env.pmu_vif.dbg_ack[d] === 1'b0, "A: acknowledge high after a clear, the switch failing");
    wait_fault("A: the hold's power-up after the clear, the switch still failing");
    fault_hold(3 * Timeout, 1'b1, "A: FAULT again under the request");
    dbg_regs(32'd1 << d, 32'h0, "A: FAULT again under the request");
    fault_clear(1'b1);
    `ARP_WAIT_UNTIL(
        env.mon.rec[d] == null && env.mon.settled[d] == ModeOff || env.pmu_vif.dbg_ack[d] === 1'b1,
        4000, "A: the second fault clear under the request reaching OFF")
    check(env.pmu_vif.dbg_ack[d] === 1'b0, "A: acknowledge high before the clear reached OFF");
    wait_ack(d, 1'b1, 4000, "A: acknowledge once the domain came up after the second clear");
    up = env.mon.pin_on(d) && env.mon.pin_on(p);
    up = up && env.mon.clk_run_state(d) && env.mon.clk_all_running(d);
    check(up, $sformatf(
          "A: acknowledge high with PD%0d or its parent not ON or its clocks not running", d));
    env.wait_cycles(20);
    env.read(env.regs.pd_addr(d, PD_STATUS), v);
    check(!v[PD_ST_FAULT] && v[1:0] == 2'(ModeOn), $sformatf(
          "A: PD_STATUS 0x%08h after the second clear, expected ON without FAULT", v));
    env.rd(REG_PD_FCLR_DONE);
    dbg_regs(32'd1 << d, 32'd1 << d, "A: ON after the second clear");
    dbg_set(d, 1'b0);
    wait_ack(d, 1'b0, 4, "A: acknowledge fall after the request fell");
    settle("A: request released");
    check(env.mon.settled[d] == ModeOff, "A: PD not back at OFF after the request fell");
    clear_flags();
    // ---- B. A request on the parent of a domain in FAULT ----
    env.drv.lseg[d][0].withhold_on = 1'b1;
    env.sb.fault_expect[d]         = 1'b1;
    sw_req(d, ModeOn);
    wait_fault("B: software's ON");
    env.wait_cycles(100);
    dbg_set(p, 1'b1);
    wait_ack(p, 1'b1, 4000, "B: the parent's acknowledge with its child in FAULT");
    check(env.mon.pin_on(p), "B: the parent's acknowledge high with the parent not ON");
    fault_hold(2 * Timeout, 1'b1, "B: the child in FAULT under its parent's request");
    dbg_regs(32'd1 << p, 32'd1 << p, "B: the parent's request");
    dbg_set(p, 1'b0);
    wait_ack(p, 1'b0, 4, "B: the parent's acknowledge fall after its request fell");
    fault_hold(Timeout, 1'b0, "B: the child in FAULT after its parent's request fell");
    fault_clear(1'b1);
    wait_mode(d, ModeOff, "B: the child's fault clear", 4000);
    env.wait_cycles(200);
    check(env.mon.pin_on(d) == 1'b0 && env.mon.rec[d] == null && env.mon.settled[d] == ModeOff,
          "B: the child left OFF after its clear");
    env.read(env.regs.pd_addr(d, PD_STATUS), v);
    check(!v[PD_ST_FAULT] && v[1:0] == 2'(ModeOff), $sformatf(
          "B: PD_STATUS 0x%08h after the clear, expected OFF without FAULT", v));
    settle("B: after the clear");
    clear_flags();
    check(n_fault == 3, $sformatf("%0d FAULTs provoked, 3 expected", n_fault));
    env.check_status();
    wkdv_finish();
  endtask
endclass
