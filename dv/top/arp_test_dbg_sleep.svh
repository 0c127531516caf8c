// Debug power requests and system sleep (specification: debug power requests, behaviour: the
// hold is above the system target, and a system sleep row does not remove the domain's power
// while the request is high; system power-state controller, "System target of a policy unit",
// "Controller states": a domain held above its row's mode by the debug hold is not reached, the
// move stays in progress until the request lets it go; the wake condition does not name a debug
// request). Domains P (parent), C (its dependency child) and O; row 0 gives the three ON, the
// sleep row 1 OFF with row 0 as its wake row.
// 1. Asleep in row 1 (all three OFF): C's request raises P, then C; C's acknowledge rises once C
//    is ON with its clocks running; the system stays asleep (acknowledge high, SYS_STATUS read
//    against the model), O stays OFF; the request falls: the acknowledge falls, C and P return to
//    the row's OFF, the system still asleep. The same with a request on P alone: P ON, C OFF.
//    A wake input then wakes the system to row 0.
// 2. C's request raised before the sleep request: the entry takes O OFF, and C (held) and P (its
//    parent) stay ON for EntryHold cycles with the entry in progress (sleep acknowledge low,
//    SYS_STATUS ENTRY); the request falls: C and P go OFF, the entry completes and the
//    acknowledge rises; a wake input wakes the system.
// The models check the transitions, the dependency rule, the debug acknowledge and events, the
// sleep acknowledge and the system registers every cycle or read. Cycle budget: MoveMax cycles
// per move, 4,000 per debug power-up.
class arp_test_dbg_sleep extends arp_test_sys_base;
  localparam logic [15:0] DbgBase = 16'h4C00;
  localparam logic [9:0] DbgReq = 10'h000;
  localparam logic [9:0] DbgAck = 10'h004;
  localparam logic [9:0] DbgEvt = 10'h008;
  localparam int unsigned IrqDbg = 22;
  localparam int unsigned UpMax = 4000;  // a debug power-up from OFF, parent first
  localparam int unsigned AckFallMax = 4;  // synchronizer (2 to 3) plus the acknowledge flop
  localparam int unsigned HoldCycles = 500;  // request held while asleep
  localparam int unsigned EntryHold = 1500;  // request held across the sleep entry
  localparam int RowWake = 0;
  localparam int RowSleep = 1;

  int unsigned p;
  int unsigned c;
  int unsigned o;

  function new(arp_env env, string name);
    super.new(env, name);
    p = 0;
    c = 1;
    o = 2;
  endfunction

  // Request pin of d to v at a random point of an aon_clk cycle (asynchronous)
  task dbg_pin(int unsigned d, bit v);
    #($urandom_range(1, AON_PERIOD_PS - 1) * 1ps);
    env.pmu_vif.dbg_req[d] = v;
    env.wait_cycles(1);
  endtask

  task wait_dbg_ack(int unsigned d, bit v, int unsigned timeout, string what);
    `ARP_WAIT_UNTIL(env.pmu_vif.dbg_ack[d] === v, timeout, $sformatf("%s: dbg_pwrup_ack_o[%0d] %s",
                                                                     what, d, v ? "high" : "low"))
  endtask

  // A read of range 11 (compared by the debug model with its strobe's value)
  task dbg_read(logic [9:0] off, output logic [31:0] v);
    env.read(DbgBase + off, v, 1'b0);
  endtask

  // The acknowledge of d rises: d ON at the pins with every clock running (no idle gating in
  // this test), and its parents as the dependency rows give them
  task dbg_up(int unsigned d, string what);
    longint t0;
    t0 = env.cycle();
    dbg_pin(d, 1'b1);
    wait_dbg_ack(d, 1'b1, UpMax, what);
    check(env.mon.pin_on(d) && env.mon.clk_run_state(d) && env.mon.clk_all_running(d), $sformatf(
          "%s: acknowledge high with PD%0d not ON or its clocks not running (stopped:%s)",
          what,
          d,
          env.mon.clk_stopped_list(
              d
          )
          ));
    $display("DBG SLEEP %s: %s: acknowledge %0d cycles after the request pin rose", name, what,
             env.cycle() - t0);
  endtask

  // For n cycles: every domain of up ON at the pins, the debug acknowledge of d high and the sleep
  // acknowledge at sl
  task hold_check(int unsigned d, logic [31:0] up, bit sl, int unsigned n, string what);
    for (int i = 0; i < n; i++) begin
      bit ok;
      env.wait_cycles(1);
      ok = env.pmu_vif.dbg_ack[d] === 1'b1 && env.pmu_vif.sys_sleep_ack === sl;
      for (int x = 0; x < NUM_PD; x++) if (up[x] && !env.mon.pin_on(x)) ok = 1'b0;
      if (!ok) begin
        check(1'b0, $sformatf(
              {
                "%s, cycle %0d: PD%0d acknowledge %b, sleep acknowledge %b (expected %b), ",
                "ON at the pins (P, C, O) %b"
              },
              what,
              env.cycle(),
              d,
              env.pmu_vif.dbg_ack[d],
              env.pmu_vif.sys_sleep_ack,
              sl,
              {
                env.mon.pin_on(p), env.mon.pin_on(c), env.mon.pin_on(o)
              }
              ));
        break;
      end
    end
  endtask

  // DBG_REQ, DBG_ACK and DBG_EVT read the bits of mask; the event bits are then cleared
  task dbg_regs(logic [31:0] mask, string what);
    logic [31:0] v;
    dbg_read(DbgReq, v);
    check(v == mask, $sformatf("%s: DBG_REQ 0x%08h, expected 0x%08h", what, v, mask));
    dbg_read(DbgAck, v);
    check(v == mask, $sformatf("%s: DBG_ACK 0x%08h, expected 0x%08h", what, v, mask));
    dbg_read(DbgEvt, v);
    check(v == mask, $sformatf("%s: DBG_EVT 0x%08h, expected 0x%08h", what, v, mask));
    env.wr(DbgBase + DbgEvt, mask);
  endtask

  // SYS_STATUS read (compared by the system model) and its state bits against the test's own
  // expectation: entry in progress / asleep
  task sys_state_bits(bit entry, bit sl, string what);
    logic [31:0] v;
    env.read(sys_reg(SYS_STATUS), v);
    check(v[SYS_ST_ENTRY] == entry && v[SYS_ST_SLEEP] == sl, $sformatf(
          "%s: SYS_STATUS 0x%08h, expected ENTRY %b SLEEP %b", what, v, entry, sl));
    check_sys(what);
  endtask

  // Wake by the wake input; the wake row reached, the request withdrawn, the controller idle
  task wake_up(string what);
    apply_cause(CauseWake);
    wait_ack(1'b0, {what, ": sleep acknowledge fall (wake row reached)"});
    check_row_at_pins(RowWake, {what, ": awake"});
    env.drv.sleep_req(1'b0);
    remove_cause(CauseWake);
    wait_sys_idle({what, ": idle after the wake"});
    check_sys({what, ": awake"});
  endtask

  task body();
    bit          e;
    logic [31:0] v;
    setup_default();
    // The DBG pending bits are left to the debug model (unknown to the interrupt model)
    env.sec.irqm.set_active(IrqDbg, 1'b1);
    for (int i = 0; i < NUM_PD; i++) env.sec.irqm.pend[IrqDbg][i] = arp_sec_irq::P_X;
    dep(c, 32'h1 << p, e);
    check(!e, "dependency row refused");
    masks[RowWake]     = (32'h1 << p) | (32'h1 << c) | (32'h1 << o);
    masks[RowSleep]    = masks[RowWake];
    wake_row[RowWake]  = RowWake;
    wake_row[RowSleep] = RowWake;
    for (int d = 0; d < NUM_PD; d++) modes[RowSleep][d] = ModeOff;
    write_row(RowWake);
    write_row(RowSleep);
    sys_cmd(RowWake);
    wait_sys_idle("software move to row 0");
    check_row_at_pins(RowWake, "after the move to row 0");
    // ---- 1. Requests while asleep ----
    sys_ctrl(1'b1, 1'b0, RowSleep);
    enable_cause(CauseWake);
    wait_sys_idle("idle before the first sleep request");
    env.drv.sleep_req(1'b1);
    wait_ack(1'b1, "first sleep: acknowledge rise (sleep row reached)");
    wait_sys_sleep("first sleep: asleep");
    check_row_at_pins(RowSleep, "first sleep: asleep");
    dbg_up(c, "asleep: request on the child");
    check(env.mon.pin_on(p), "asleep: the child's acknowledge high with its parent not ON");
    check(env.mon.rec[o] == null && env.mon.settled[o] == ModeOff,
          "asleep: a domain without a request left the sleep row's OFF");
    check(asleep(), "asleep: the system left sleep at the child's request");
    dbg_regs(32'h1 << c, "asleep, child requested");
    hold_check(c, (32'h1 << p) | (32'h1 << c), 1'b1, HoldCycles, "asleep, child requested");
    sys_state_bits(1'b0, 1'b1, "asleep, child requested");
    env.rd(env.regs.pd_addr(c, PD_STATUS));
    env.rd(env.regs.pd_addr(p, PD_STATUS));
    dbg_pin(c, 1'b0);
    wait_dbg_ack(c, 1'b0, AckFallMax, "asleep: acknowledge fall after the child's request fell");
    wait_mode(c, ModeOff, "asleep: child back to the sleep row's OFF", 4000);
    wait_mode(p, ModeOff, "asleep: parent back to the sleep row's OFF", 4000);
    check(asleep(), "asleep: the system left sleep after the child's request fell");
    check_row_at_pins(RowSleep, "asleep, child released");
    // The parent alone
    dbg_up(p, "asleep: request on the parent");
    check(env.mon.rec[c] == null && env.mon.settled[c] == ModeOff,
          "asleep: the child left OFF at its parent's request");
    hold_check(p, 32'h1 << p, 1'b1, HoldCycles / 2, "asleep, parent requested");
    dbg_regs(32'h1 << p, "asleep, parent requested");
    sys_state_bits(1'b0, 1'b1, "asleep, parent requested");
    dbg_pin(p, 1'b0);
    wait_dbg_ack(p, 1'b0, AckFallMax, "asleep: acknowledge fall after the parent's request fell");
    wait_mode(p, ModeOff, "asleep: parent back to the sleep row's OFF", 4000);
    check_row_at_pins(RowSleep, "asleep, parent released");
    wait_sys_sleep("asleep before the wake");
    check_sys("asleep before the wake");
    wake_up("first sleep");
    // ---- 2. A request raised before the sleep entry ----
    dbg_up(c, "awake: request on the child");
    env.wr(DbgBase + DbgEvt, 32'h1 << c);
    wait_sys_idle("idle before the second sleep request");
    env.drv.sleep_req(1'b1);
    wait_mode(o, ModeOff, "second entry: the domain without a request OFF", MoveMax);
    hold_check(c, (32'h1 << p) | (32'h1 << c), 1'b0, EntryHold,
               "second entry under the child's request");
    check(env.model.sys.st == arp_ref_sys::ST_ENTER, $sformatf(
          "second entry: the system model in state %0d, not in the entry", env.model.sys.st));
    sys_state_bits(1'b1, 1'b0, "second entry under the child's request");
    dbg_read(DbgAck, v);
    check(v == (32'h1 << c), $sformatf("second entry: DBG_ACK 0x%08h", v));
    dbg_pin(c, 1'b0);
    wait_dbg_ack(c, 1'b0, AckFallMax, "second entry: acknowledge fall after the request fell");
    wait_ack(1'b1, "second entry: sleep acknowledge rise once the request let the child go");
    wait_sys_sleep("second sleep: asleep");
    check_row_at_pins(RowSleep, "second sleep: asleep");
    check_sys("second sleep: asleep");
    wake_up("second sleep");
    settle("end");
    env.check_status();
    env.model.dbg.final_check();
  endtask
endclass
