// Debug power requests under a cluster hold (specification: debug power requests, behaviour: the
// hold is above the cluster hold, a cluster going idle does not remove the domain's power while
// the request is high; cluster unit section: "Terms" (a member wants up while its effective
// target is ON), the state table, "Abort and point of no return", "Status, counts and events").
// The last cluster of the configuration, its members in dynamic mode with no activity, idle mode
// OFF, residency hysteresis Hyst; the members down, the hold takes the cluster domain CD to OFF.
// A. CD held OFF: CD's request brings it ON (acknowledge, clocks running) and keeps it ON for
//    2 Hyst cycles; the cluster stays in HOLD with the members down and the cluster not down, no
//    entry or abort counted; the request falls: CD goes OFF under the hold, an entry counted.
// B. A member's request with CD held OFF: the member wants up, CD is raised first, then the
//    member; the hold falls (RUN, members not down); both stay ON for 2 Hyst cycles (the member's
//    own dynamic target is OFF).
// C. CD's request raised in RUN, then the member's request falls: the member goes down, the
//    residency count runs and the cluster enters HOLD with CD still ON (not down, no entry) for
//    Hyst cycles; CD's request falls: CD goes OFF, an entry counted.
// D. The member wakes and goes down again, the hold starts CD's entry with a long isolation step;
//    CD's request rises during that step (before the first switch step): the entry is cancelled
//    (PD_STATUS ABORTED, stage ISO; CL_COUNT aborts, CL_EVT ABORT), CD stays ON under the request
//    with the cluster in HOLD; the request falls: CD goes OFF, an entry counted.
// CL_STATUS, CL_COUNT and CL_EVT are read against the test's expectation here and against the
// cluster model; the power and debug models check every transition and the acknowledge.
// Cycle budget: Hyst + 4,000 cycles per cluster-down entry, 6,000 per power-up.
class arp_test_dbg_cluster extends arp_test_cluster_base;
  localparam logic [15:0] DbgBase = 16'h4C00;
  localparam logic [9:0] DbgReq = 10'h000;
  localparam logic [9:0] DbgAck = 10'h004;
  localparam logic [9:0] DbgEvt = 10'h008;
  localparam int unsigned IrqDbg = 22;
  localparam int unsigned Hyst = 200;  // CL_HYST
  localparam int unsigned IsoTicks = 120;  // STEP_ISO delay of CD in case D
  localparam int unsigned UpMax = 6000;
  localparam int unsigned AckFallMax = 4;  // synchronizer (2 to 3) plus the acknowledge flop

  int unsigned        k;
  int unsigned        cd;
  int unsigned        m0;
  logic        [31:0] mb;
  int                 n_down;  // cluster-down entries expected in CL_COUNT
  int                 n_abort;  // aborts expected

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task dbg_pin(int unsigned d, bit v);
    #($urandom_range(1, AON_PERIOD_PS - 1) * 1ps);
    env.pmu_vif.dbg_req[d] = v;
    env.wait_cycles(1);
  endtask

  task wait_dbg_ack(int unsigned d, bit v, int unsigned timeout, string what);
    `ARP_WAIT_UNTIL(env.pmu_vif.dbg_ack[d] === v, timeout, $sformatf("%s: dbg_pwrup_ack_o[%0d] %s",
                                                                     what, d, v ? "high" : "low"))
  endtask

  // The request of d rises; its acknowledge follows once d is ON with its clocks running
  task dbg_up(int unsigned d, string what);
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
  endtask

  task dbg_down(int unsigned d, string what);
    dbg_pin(d, 1'b0);
    wait_dbg_ack(d, 1'b0, AckFallMax, what);
  endtask

  // For n cycles every domain of up ON at the pins with its acknowledge high where requested
  task hold_check(logic [31:0] up, logic [31:0] acked, int unsigned n, string what);
    for (int i = 0; i < n; i++) begin
      env.wait_cycles(1);
      for (int x = 0; x < NUM_PD; x++) begin
        if ((up[x] && !env.mon.pin_on(x)) || (acked[x] && env.pmu_vif.dbg_ack[x] !== 1'b1)) begin
          check(1'b0, $sformatf(
                "%s, cycle %0d: PD%0d left ON (or its acknowledge fell: %b) under a request",
                what,
                env.cycle(),
                x,
                env.pmu_vif.dbg_ack[x]
                ));
          return;
        end
      end
    end
  endtask

  task counts(string what);
    int ent;
    int abt;
    env.wait_cycles(20);
    read_count(k, ent, abt);
    check(
        ent == n_down && abt == n_abort, $sformatf(
        "%s: CL_COUNT entries %0d aborts %0d, expected %0d and %0d", what, ent, abt, n_down, n_abort
        ));
  endtask

  task dbg_regs(logic [31:0] req_m, logic [31:0] ack_m, string what);
    logic [31:0] v;
    env.read(DbgBase + DbgReq, v, 1'b0);
    check(v == req_m, $sformatf("%s: DBG_REQ 0x%08h, expected 0x%08h", what, v, req_m));
    env.read(DbgBase + DbgAck, v, 1'b0);
    check(v == ack_m, $sformatf("%s: DBG_ACK 0x%08h, expected 0x%08h", what, v, ack_m));
    env.read(DbgBase + DbgEvt, v, 1'b0);
    env.wr(DbgBase + DbgEvt, v);
  endtask

  task body();
    arp_dom_record        r;
    longint               t;
    int                   cur;
    int                   tgt;
    int                   res;
    int                   stage;
    logic          [31:0] v;
    setup_default();
    all_inactive();
    env.sec.irqm.set_active(IrqDbg, 1'b1);
    for (int i = 0; i < NUM_PD; i++) env.sec.irqm.pend[IrqDbg][i] = arp_sec_irq::P_X;
    k = NUM_CLUSTER - 1;
    layout(k, cd, mb);
    m0 = 0;
    while (!mb[m0]) m0++;
    n_down  = 0;
    n_abort = 0;
    cl_setup(k, cd, mb, ModeOff, Hyst);
    wait_mode(cd, ModeOff, "enabled with the members down: CD held OFF", Hyst + 4000);
    n_down++;
    env.wait_cycles(20);
    expect_status(k, StHold, "CD held OFF", 1, 1, 0);
    counts("CD held OFF");
    // ---- A. CD's request under the hold ----
    dbg_up(cd, "A: CD's request under the hold");
    hold_check(32'h1 << cd, 32'h1 << cd, 2 * Hyst, "A: CD requested under the hold");
    expect_status(k, StHold, "A: CD ON by its request under the hold", 1, 0, 0);
    counts("A: CD ON by its request under the hold");
    dbg_regs(32'h1 << cd, 32'h1 << cd, "A");
    dbg_down(cd, "A: CD's request fell");
    wait_mode(cd, ModeOff, "A: CD back OFF under the hold", 4000);
    n_down++;
    env.wait_cycles(20);
    expect_status(k, StHold, "A: CD OFF again", 1, 1, 0);
    counts("A: CD OFF again");
    // ---- B. A member's request with CD held OFF ----
    dbg_up(m0, "B: a member's request with CD held OFF");
    check(env.mon.pin_on(cd), "B: member's acknowledge high with CD not ON");
    env.wait_cycles(20);
    expect_status(k, StRun, "B: member ON by its request", 0, 0, 0);
    hold_check((32'h1 << cd) | (32'h1 << m0), 32'h1 << m0, 2 * Hyst, "B: member requested");
    expect_status(k, StRun, "B: member held ON", 0, 0, 0);
    counts("B: member held ON");
    // ---- C. CD's request kept across the next hold ----
    dbg_up(cd, "C: CD's request in RUN");
    dbg_regs((32'h1 << cd) | (32'h1 << m0), (32'h1 << cd) | (32'h1 << m0), "C");
    dbg_down(m0, "C: the member's request fell");
    wait_mode(m0, ModeOff, "C: member down after its request fell", 4000);
    hold_check(32'h1 << cd, 32'h1 << cd, Hyst + 100, "C: residency count and hold, CD requested");
    expect_status(k, StHold, "C: hold entered with CD requested", 1, 0, 0);
    counts("C: hold entered with CD requested");
    dbg_down(cd, "C: CD's request fell");
    wait_mode(cd, ModeOff, "C: CD OFF under the hold", 4000);
    n_down++;
    counts("C: CD OFF");
    // ---- D. CD's request during the held entry, before its first switch step ----
    member_up(m0, "D: member wakes");
    set_step_delay(cd, StepIso, IsoTicks);
    member_down(m0, ModeOff, "D: member down", t);
    wait_open(cd, Hyst + 4000, "D: CD's entry under the hold", r);
    if (r == null) return;
    `ARP_WAIT_UNTIL(r.t_iso_on >= 0 || env.mon.rec[cd] != r, 2000, "D: CD's isolation on")
    check(env.mon.rec[cd] == r && r.tuples.size() == 0, "D: CD's entry past its isolation step");
    env.wait_cycles(10);
    dbg_pin(cd, 1'b1);
    wait_close(r, 4000, "D: CD's cancelled entry", t);
    check(r.from_mode == ModeOn && r.to_mode == ModeOn && r.tuples.size() == 0 && !r.denied,
          $sformatf("D: CD's entry not cancelled by the request: %s", r.sprint()));
    n_abort++;
    wait_dbg_ack(cd, 1'b1, UpMax, "D: acknowledge after the cancelled entry");
    env.wait_cycles(20);
    pd_status(cd, cur, tgt, res, stage);
    check(cur == ModeOn && res == ResAborted && stage == AbIso, $sformatf(
          "D: PD_STATUS mode %0d result %0d stage %0d, expected ON, ABORTED, ISO", cur, res, stage
          ));
    expect_status(k, StHold, "D: CD ON after the cancel", 1, 0, 0);
    counts("D: after the cancel");
    cl_rd(k, ClEvt, v);
    check(v[EvtAbort], $sformatf("D: CL_EVT 0x%08h without ABORT", v));
    hold_check(32'h1 << cd, 32'h1 << cd, Hyst, "D: CD requested after the cancel");
    dbg_down(cd, "D: CD's request fell");
    wait_mode(cd, ModeOff, "D: CD OFF under the hold", 4000);
    n_down++;
    counts("D: CD OFF");
    cl_wr(k, ClEvt, 32'h7);
    env.wr(RegIrqRaw, IRQ_ALL);
    env.wr(RegPdWake, 32'hFFFF_FFFF);
    env.wr(RegPdDone, 32'hFFFF_FFFF);
    settle("end");
    env.check_status();
    env.model.dbg.final_check();
  endtask
endclass
