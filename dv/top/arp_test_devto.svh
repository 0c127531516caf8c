// Device channel handshake timeout (the specification's device channel section: a slot whose
// handshake started in cycle s and has not completed by cycle s + timeout - 1 pulses its timeout
// event in cycle s + timeout, at most once per handshake, and the handshake goes on and completes
// normally if the device answers later; the register section: DEVCH_TIMEOUT, PD_DEVCH_TO bit per
// domain, PD_TO_SLOT [3:0] external slots and [15:8] bridge slots, IRQ_DEVCH_TO; W1C):
// - a device that never answers within the test's window: PD_DEVCH_TO names the domain,
//   PD_TO_SLOT the slot, IRQ_RAW bit 12 is set and irq_o rises with the source enabled; the
//   domain stays in its transition (not abandoned) until the device answers, then completes;
// - a device that answers after the timeout (timeout + 40 cycles): the same records, and the
//   handshake completes normally (the domain reaches its mode; the model checks the transition);
// - devices answering within the timeout, and a timeout of 0 (off): nothing recorded;
// - write-one-to-clear of the records, one register at a time (clearing a per-domain register
//   leaves IRQ_RAW bit 12 set);
// - entry (ON -> OFF) and exit (OFF -> ON) of a Q-Channel slot and of a P-Channel slot, in
//   expander and in sequencer mode;
// - a bridge slot: the bridge answers its entry after the timeout, so the domain's bridge slot
//   waits past it: PD_TO_SLOT bit 8 + b.
// Every access goes through the environment, so the reference model predicts every read of
// PD_DEVCH_TO, PD_TO_SLOT and IRQ_RAW (bit 12 included) from the handshakes it sees at the pins;
// the test also checks each record against the case's expectation.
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

  // Expected records of domain d: its slot bits (0: none); every read is compared with the
  // model as well.
  task check_records(int unsigned d, logic [31:0] exp_slots, string what);
    logic [31:0] v;
    env.read(RegPdDevchTo, v);
    check(v == ((exp_slots != 0) ? (32'h1 << d) : 32'h0), $sformatf(
          "%s: PD_DEVCH_TO 0x%08h", what, v));
    env.read(env.regs.pd_addr(d, PdToSlot), v);
    check(v == exp_slots, $sformatf("%s: PD_TO_SLOT 0x%08h, expected 0x%08h", what, v, exp_slots));
    env.read(RegIrqRaw, v);
    check(v[IrqDevchTo] == (exp_slots != 0), $sformatf("%s: IRQ_RAW 0x%08h", what, v));
  endtask

  // Clears the records one register at a time, reading IRQ_RAW bit 12 in between: clearing the
  // per-domain registers leaves it set (register section).
  task clear_records(int unsigned d, bit was_set);
    logic [31:0] v;
    env.wr(RegPdDevchTo, 32'hFFFF_FFFF);
    env.wr(env.regs.pd_addr(d, PdToSlot), 32'hFFFF_FFFF);
    env.read(RegIrqRaw, v);
    check(v[IrqDevchTo] == was_set, $sformatf(
          "IRQ_RAW bit 12 %0b after clearing PD_DEVCH_TO and PD_TO_SLOT", v[IrqDevchTo]));
    env.wr(RegIrqRaw, 32'h1 << IrqDevchTo);
  endtask

  function void set_latency(int unsigned d, int unsigned s, bit pch, int unsigned lat);
    if (pch) begin
      env.drv.pdev[d][s].lat_min = lat;
      env.drv.pdev[d][s].lat_max = lat;
    end else begin
      env.drv.qdev[d][s].lat_min = lat;
      env.drv.qdev[d][s].lat_max = lat;
    end
  endfunction

  // A transition of d from the mode opposite to `to` into `to` (ON -> OFF: the slots' entry;
  // OFF -> ON: their exit), with slot s answering after lat cycles (lat < 0: not before the test
  // lets it, after a window of 4 timeouts).
  task one(int unsigned d, int unsigned s, bit pch, int lat, bit exp_to, int to, string what);
    int from;
    from = (to == ModeOff) ? ModeOn : ModeOff;
    req(d, from);
    settle({what, ": start"});
    clear_records(d, 1'b0);
    set_latency(d, s, pch, (lat < 0) ? 100000 : lat);
    req(d, to);
    if (lat < 0) begin
      env.wait_cycles(4 * Tmo + 50);
      check(env.mon.rec[d] != null, {what, ": the transition closed with a device not answering"});
      if (to == ModeOff) begin
        check(env.mon.c_tup[d] == 4'b0101, {what, ": domain left ON with a device not answering"});
      end
      check_records(d, exp_to ? (32'h1 << s) : 32'h0, {what, ", device not answering"});
      check(env.pmu_vif.irq === 1'b1, {what, ": irq_o low with IRQ_DEVCH_TO enabled"});
      // the device answers now (and drops its response at once)
      env.drv.set_dev_behaviour(0, 0, 3);
      if (pch) env.drv.pdev[d][s].cnt = 0;
      else env.drv.qdev[d][s].cnt = 0;
    end
    settle({what, ": end"});
    if (lat >= 0) check_records(d, exp_to ? (32'h1 << s) : 32'h0, what);
    env.drv.set_dev_behaviour(0, 0, 3);
    clear_records(d, exp_to);
  endtask

  // Domain bd's bridge slot of bridge b waits for the bridge, which answers its entry after lat
  // cycles.
  task bridge_case(int unsigned bd, int unsigned b, int unsigned lat, bit exp_to, string what);
    for (int k = 0; k < NUM_PD; k++) if (bridge_pd(b) [k]) req(k, ModeOn);
    settle({what, ": every domain of the bridge ON"});
    clear_records(bd, 1'b0);
    env.drv.brg[b].lat_min = lat;
    env.drv.brg[b].lat_max = lat;
    req(bd, ModeOff);
    settle({what, ": OFF"});
    check_records(bd, exp_to ? (32'h1 << (8 + b)) : 32'h0, what);
    env.drv.set_brg_behaviour(0, 0, 2);
    clear_records(bd, exp_to);
    for (int k = 0; k < NUM_PD; k++) if (bridge_pd(b) [k]) req(k, ModeOff);
    settle({what, ": every domain of the bridge OFF"});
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
    env.wr(RegDevchTimeout, Tmo);
    for (int dm = 0; dm < 2; dm++) begin
      string m;
      m = dm ? "sequencer mode" : "expander mode";
      set_ctrl(d, 1'b0, ModeOff, 8, dm[0]);
      one(d, sq, 1'b0, -1, 1'b1, ModeOff, {m, ", Q-Channel entry, no answer"});
      one(d, sp, 1'b1, -1, 1'b1, ModeOff, {m, ", P-Channel entry, no answer"});
      one(d, sq, 1'b0, Tmo + 40, 1'b1, ModeOff, {m, ", Q-Channel entry, answer after the timeout"});
      one(d, sp, 1'b1, Tmo + 40, 1'b1, ModeOff, {m, ", P-Channel entry, answer after the timeout"});
      one(d, sq, 1'b0, Tmo + 40, 1'b1, ModeOn, {m, ", Q-Channel exit, answer after the timeout"});
      one(d, sp, 1'b1, Tmo + 40, 1'b1, ModeOn, {m, ", P-Channel exit, answer after the timeout"});
      one(d, sq, 1'b0, -1, 1'b1, ModeOn, {m, ", Q-Channel exit, no answer"});
      one(d, sq, 1'b0, Tmo / 4, 1'b0, ModeOff, {m, ", Q-Channel entry within the timeout"});
      one(d, sp, 1'b1, Tmo / 4, 1'b0, ModeOn, {m, ", P-Channel exit within the timeout"});
    end
    set_ctrl(d, 1'b0, ModeOff, 8, 1'b0);
    // A bridge slot: the first domain of bridge 0 waits for the bridge's entry
    bridge_case(0, 0, Tmo + 40, 1'b1, "bridge slot, bridge answering after the timeout");
    bridge_case(0, 0, 2, 1'b0, "bridge slot, bridge answering at once");
    env.wr(RegDevchTimeout, 0);
    one(d, sq, 1'b0, Tmo + 40, 1'b0, ModeOff, "timeout off");
    check_records(d, 32'h0, "after clearing");
    env.wr(RegIrqEn, 32'h0);
    env.check_status();
  endtask
endclass
