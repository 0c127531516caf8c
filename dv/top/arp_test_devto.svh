// Device channel handshake timeout (the specification's device channel section: a slot whose
// handshake started in cycle s and has not completed by cycle s + timeout - 1 pulses its timeout
// event in cycle s + timeout, at most once per handshake, and the handshake goes on and completes
// normally if the device answers later; the register section: DEVCH_TIMEOUT, PD_DEVCH_TO bit per
// domain, PD_TO_SLOT [3:0] external slots and [15:8] bridge slots, IRQ_DEVCH_TO; W1C):
// - a device that never answers within the test's window: PD_DEVCH_TO names the domain,
//   PD_TO_SLOT the slot, IRQ_RAW bit 12 is set and irq_o rises with the source enabled; the
//   domain stays in its transition (not abandoned) until the device answers, then completes;
// - a device that answers after the timeout (timeout + 40 cycles): the same records, and the
//   handshake completes normally (the domain reaches OFF; the model checks the transition);
// - devices answering within the timeout, and a timeout of 0 (off): nothing recorded;
// - write-one-to-clear of the records.
// Entry of a Q-Channel slot and of a P-Channel slot, going down from ON. The registers are
// accessed with the specification's expected responses directly (the environment's register
// model does not yet know them).
class arp_test_devto extends arp_test_dyn_base;
  localparam logic [15:0] RegIrqEn = 16'h0014;
  localparam logic [15:0] RegDevchTimeout = 16'h0064;
  localparam logic [15:0] RegPdDevchTo = 16'h0068;
  localparam int unsigned PdToSlot = 'h30;
  localparam int unsigned IrqDevchTo = 12;
  localparam int unsigned Tmo = 60;

  function new(arp_env env);
    super.new(env, "devto");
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

  // Expected records: domain bit and slot bits (0: none).
  task check_records(int unsigned d, logic [31:0] exp_slots, string what);
    logic [31:0] v;
    rd_raw(RegPdDevchTo, v);
    check(v == ((exp_slots != 0) ? (32'h1 << d) : 32'h0), $sformatf(
          "%s: PD_DEVCH_TO 0x%08h", what, v));
    rd_raw(env.regs.pd_addr(d, PdToSlot), v);
    check(v == exp_slots, $sformatf("%s: PD_TO_SLOT 0x%08h, expected 0x%08h", what, v, exp_slots));
    env.read(RegIrqRaw, v, 1'b0);
    check(v[IrqDevchTo] == (exp_slots != 0), $sformatf("%s: IRQ_RAW 0x%08h", what, v));
  endtask

  task clear_records(int unsigned d);
    wr_raw(RegPdDevchTo, 32'hFFFF_FFFF);
    wr_raw(env.regs.pd_addr(d, PdToSlot), 32'hFFFF_FFFF);
    env.wr(RegIrqRaw, 32'h1 << IrqDevchTo);
  endtask

  // ON -> OFF of d with slot s answering its entry after lat cycles (lat < 0: not before the
  // test lets it, after a window of 4 timeouts).
  task one(int unsigned d, int unsigned s, bit pch, int lat, bit exp_to, string what);
    int unsigned n;
    req(d, ModeOn);
    settle({what, ": ON"});
    clear_records(d);
    if (pch) begin
      env.drv.pdev[d][s].lat_min = (lat < 0) ? 100000 : lat;
      env.drv.pdev[d][s].lat_max = (lat < 0) ? 100000 : lat;
    end else begin
      env.drv.qdev[d][s].lat_min = (lat < 0) ? 100000 : lat;
      env.drv.qdev[d][s].lat_max = (lat < 0) ? 100000 : lat;
    end
    req(d, ModeOff);
    if (lat < 0) begin
      env.wait_cycles(4 * Tmo + 50);
      check(env.mon.rec[d] != null && env.mon.c_tup[d] == 4'b0101, {
            what, ": domain left ON or the transition closed with a device not answering"});
      check_records(d, exp_to ? (32'h1 << s) : 32'h0, {what, ", device not answering"});
      check(env.pmu_vif.irq === 1'b1, {what, ": irq_o low with IRQ_DEVCH_TO enabled"});
      // the device answers now (and drops its response at once)
      env.drv.set_dev_behaviour(0, 0, 3);
      if (pch) env.drv.pdev[d][s].cnt = 0;
      else env.drv.qdev[d][s].cnt = 0;
    end
    settle({what, ": OFF"});
    if (lat >= 0) check_records(d, exp_to ? (32'h1 << s) : 32'h0, what);
    env.drv.set_dev_behaviour(0, 0, 3);
  endtask

  task body();
    int unsigned d;
    int          sq;
    int          sp;
    setup_default();
    d  = NUM_PD - 1;
    sq = -1;
    sp = -1;
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (slot_type(d, s) == SlotQ && sq < 0) sq = s;
      if (slot_type(d, s) == SlotP && sp < 0) sp = s;
    end
    env.wr(RegIrqEn, 32'h1 << IrqDevchTo);
    wr_raw(RegDevchTimeout, Tmo);
    one(d, sq, 1'b0, -1, 1'b1, "Q-Channel entry, no answer");
    clear_records(d);
    one(d, sp, 1'b1, -1, 1'b1, "P-Channel entry, no answer");
    clear_records(d);
    one(d, sq, 1'b0, Tmo + 40, 1'b1, "Q-Channel entry, answer after the timeout");
    clear_records(d);
    one(d, sp, 1'b1, Tmo + 40, 1'b1, "P-Channel entry, answer after the timeout");
    clear_records(d);
    one(d, sq, 1'b0, Tmo / 4, 1'b0, "Q-Channel entry within the timeout");
    wr_raw(RegDevchTimeout, 0);
    one(d, sq, 1'b0, Tmo + 40, 1'b0, "timeout off");
    clear_records(d);
    check_records(d, 32'h0, "after clearing");
    env.wr(RegIrqEn, 32'h0);
    env.check_status();
  endtask
endclass
