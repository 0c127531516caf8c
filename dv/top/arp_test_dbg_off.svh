// Debug power request on a domain in OFF (specification: debug power requests, behaviour and
// timing; registers of range 11): domain C, a dependency child of domain P, both OFF. The
// request rises (asynchronously): the hold follows the pin by two to three cycles, P is raised
// ON through the dependency matrix and then C comes ON; the acknowledge rises once C is ON and
// settled (checked against the model every cycle, and here: P and C ON at the pins); DBG_REQ,
// DBG_ACK and DBG_EVT read the request, the acknowledge and the event; the DBG pending bit is on
// irq_s_o (line check). The request falls: the acknowledge falls within the synchronizer's delay
// plus one cycle, and both domains return to OFF (their software target). Then a non-secure
// domain N: its request's DBG pending bit is on irq_ns_o, a non-secure read of the range sees
// N's fields only, a secure read every field. Right after C's request rises DBG_REQ and DBG_ACK
// are read four times each while the domains power up (each read predicted by the register model
// at its execute cycle; here: DBG_REQ shows C's request in each but the first). Cycle budget:
// 4,000 cycles per power-up.
class arp_test_dbg_off extends arp_test_wkup_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    int unsigned        c;
    int unsigned        p;
    int unsigned        n;
    bit                 err;
    logic        [31:0] r;
    longint             t0;
    wkdv_setup();
    p = 0;
    c = 1;
    n = NUM_PD - 1;
    dep(c, 32'd1 << p, err);
    check(!err, "dependency row refused");
    irq_only((32'd1 << IrqWkup) | (32'd1 << IrqDbg), 1'b1);
    t0 = env.cycle();
    dbg_set(c, 1'b1);
    for (int k = 0; k < 4; k++) begin
      dbg_read(DbgReq, r);
      // The first read may execute within the synchronizer's delay
      if (k > 0) check(r[c], $sformatf("DBG_REQ 0x%08h while PD%0d's request is high", r, c));
      dbg_read(DbgAck, r);
    end
    wait_ack(c, 1'b1, 4000, "acknowledge of a request on a domain in OFF");
    check(env.mon.pin_on(p) && env.mon.pin_on(c), $sformatf(
          "acknowledge high with PD%0d or its parent PD%0d not ON at the pins", c, p));
    $display("DBG OFF %s: acknowledge %0d cycles after the request pin rose", name,
             env.cycle() - t0);
    dbg_read(DbgReq, r);
    check(r[c] && r[NUM_PD-1:0] == NUM_PD'(1 << c), $sformatf("DBG_REQ 0x%08h", r));
    dbg_read(DbgAck, r);
    check(r[NUM_PD-1:0] == NUM_PD'(1 << c), $sformatf("DBG_ACK 0x%08h", r));
    dbg_read(DbgEvt, r);
    check(r[NUM_PD-1:0] == NUM_PD'(1 << c), $sformatf("DBG_EVT 0x%08h", r));
    check(env.pmu_vif.irq === 1'b1, "DBG pending: irq_s_o low");
    env.read(RegIrqRaw, r, 1'b0);
    check(r[IrqDbg], $sformatf("IRQ_RAW 0x%08h: DBG not pending", r));
    env.wr(DbgBase + DbgEvt, 32'd1 << c);
    dbg_read(DbgEvt, r);
    check(r == 32'h0, $sformatf("DBG_EVT 0x%08h after the clear", r));
    irq_clear();
    env.wait_cycles(300);
    check(env.pmu_vif.dbg_ack[c] === 1'b1 && env.mon.pin_on(c), "acknowledge or domain fell");
    dbg_set(c, 1'b0);
    wait_ack(c, 1'b0, 4, "acknowledge fall after the request fell");
    settle("request released: both domains back to OFF");
    check(env.mon.settled[c] == ModeOff && env.mon.settled[p] == ModeOff,
          "domains not back at OFF after the request fell");
    // A non-secure domain
    env.wr(sec_reg(SEC_PD_NS), 32'd1 << n);
    env.rd(sec_reg(SEC_PD_NS));
    dbg_set(n, 1'b1);
    wait_ack(n, 1'b1, 4000, "acknowledge of the non-secure domain");
    env.wait_cycles(10);
    check(env.pmu_vif.irq_ns === 1'b1 && env.pmu_vif.irq === 1'b0, $sformatf(
          "non-secure domain's DBG pending: irq_s_o %b irq_ns_o %b",
          env.pmu_vif.irq,
          env.pmu_vif.irq_ns
          ));
    dbg_set(c, 1'b1);
    wait_ack(c, 1'b1, 4000, "acknowledge of the secure domain beside it");
    dbg_read(DbgAck, r, 1'b1);
    check(r == (32'd1 << n), $sformatf(
          "non-secure read of DBG_ACK 0x%08h: expected PD%0d only", r, n));
    dbg_read(DbgAck, r);
    check(r == ((32'd1 << n) | (32'd1 << c)), $sformatf("secure read of DBG_ACK 0x%08h", r));
    dbg_read(DbgEvt, r, 1'b1);
    check(r == (32'd1 << n), $sformatf("non-secure read of DBG_EVT 0x%08h", r));
    dbg_set(n, 1'b0);
    dbg_set(c, 1'b0);
    wait_ack(n, 1'b0, 4, "acknowledge fall of the non-secure domain");
    settle("requests released");
    irq_clear();
    env.check_status();
    wkdv_finish();
  endtask
endclass
