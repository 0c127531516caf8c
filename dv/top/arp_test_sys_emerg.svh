// The thermal emergency and the trip against the system power-state controller (specification:
// system power-state controller section, "Controller states": a domain leaves the move while
// the emergency requests it OFF, every domain once the trip has frozen the policy units;
// "Errors"; thermal manager, emergency sequence; policy unit, emergency OFF above every target).
// Domains: P (0, masked, ON by software) and its child C (1, not masked, ON), which keeps P ON
// and so holds the emergency's OFF step (no trip without the trip timeout); X (the last, masked).
// Phase 1, the emergency during system sleep: rows 0 (wake row: X and C ON) and 1 (sleep row: X
// MEM_RET, C ON); asleep, TH_TRIG: X is taken OFF above its system target, the system stays
// asleep (the emergency is no wake cause: no interrupt enabled), SYS_STATUS SLEEP; a wake input:
// the exit gives X ON, which the emergency refuses, so X leaves the exit at its load and the exit
// completes with the others: the acknowledge falls, WAKE_DONE and PARTIAL, SYS_PARTIAL names X,
// X stays OFF. Power-on reset. Phase 2, the emergency during a software move: X on its way down
// (row 2: X OFF, C ON; long isolation and switch-off steps) when TH_TRIG is written: X, not yet
// reached, leaves the move (SYS_PARTIAL names it, though it ends at its row's OFF), MOVE_DONE and
// PARTIAL. (A transition to ON in progress at the emergency's start is not used: the domain
// model takes the emergency OFF as in force from the start of such a record.) Then the trip by the
// trip timeout during a software move (row 3: C OFF with long steps, X ON, PARTIAL_BACK 1): the
// freeze makes every domain leave, C's transition in progress runs to its end, the return to the
// wake row is loaded and completes at once (every domain frozen), MOVE_DONE and PARTIAL,
// SYS_PARTIAL names C and X; no transition starts after the trip (the freeze checker at the
// pins). The acknowledge, the registers of range 9 and every transition are checked against the
// models; the thermal, DVFS and freeze models against the pins. Cycle budget: MoveMax per wait,
// the trip timeout (4,096 cycles from the sequence's start).
class arp_test_sys_emerg extends arp_pdt_base;
  localparam int unsigned MoveMax = 30000;
  localparam int unsigned StepMax = 4000;
  localparam int unsigned TripUnits = 256;  // TH_EMG_TIMING trip timeout: 16 x 256 cycles
  localparam int unsigned Retry = 16;
  localparam int unsigned SlowTicks = 150;  // step delays of the slow transitions (prescale 0)
  localparam int ModeOff = 0;
  localparam int ModeMemRet = 1;
  localparam int ModeOn = 3;
  localparam int unsigned StepLgcOff = 2;
  localparam int unsigned StepIsoDly = 15;

  int unsigned pd_p;
  int unsigned pd_c;
  int unsigned pd_x;

  function new(arp_env env);
    super.new(env, "sys_emerg");
  endfunction

  // ---- Range 9 -------------------------------------------------------------------------------
  // Row r: domain C at mode mc, X at mode mx, both participating (wake row 0).
  task write_row(int r, int mc, int mx);
    logic [31:0] m0;
    logic [31:0] m1;
    m0 = '0;
    m1 = '0;
    if (pd_c < 16) m0[2*pd_c+:2] = 2'(mc);
    if (pd_x < 16) m0[2*pd_x+:2] = 2'(mx);
    else m1[2*(pd_x-16)+:2] = 2'(mx);
    env.wr(sys_row_reg(r, SYS_ROW_MASK), (32'h1 << pd_c) | (32'h1 << pd_x));
    env.wr(sys_row_reg(r, SYS_ROW_CFG), 32'h0);
    env.wr(sys_row_reg(r, SYS_ROW_OPP), 32'h0);
    env.wr(sys_row_reg(r, SYS_ROW_MODE0), m0);
    if (NUM_PD > 16) env.wr(sys_row_reg(r, SYS_ROW_MODE1), m1);
  endtask

  task sys_ctrl(bit sleep_en, bit pb, int sleep_row);
    logic [31:0] v;
    v                        = '0;
    v[SYS_CTRL_SLEEP_EN]     = sleep_en;
    v[SYS_CTRL_PARTIAL_BACK] = pb;
    v[SYS_CTRL_ROW_LSB+:3]   = 3'(sleep_row);
    env.wr(sys_reg(SYS_CTRL), v);
  endtask

  task check_sys();
    env.rd(sys_reg(SYS_STATUS));
    env.rd(sys_reg(SYS_PARTIAL));
    env.rd(sys_reg(SYS_COUNT));
    env.rd(sys_reg(SYS_EVT));
  endtask

  task clear_evt();
    env.wr(sys_reg(SYS_EVT), 32'hF);
  endtask

  task wait_sys_idle(string what);
    logic [31:0] v;
    env.read(REG_ID, v);
    `ARP_WAIT_UNTIL(env.model.sys.st == arp_ref_sys::ST_IDLE && env.model.sys.quiet(), MoveMax,
                    what)
  endtask

  function bit asleep();
    return env.model.sys.st == arp_ref_sys::ST_SLEEP && env.pmu_vif.sys_sleep_ack === 1'b1 &&
        env.model.sys.quiet();
  endfunction

  task wait_sys_sleep(string what);
    `ARP_WAIT_UNTIL(asleep(), MoveMax, what)
  endtask

  task wait_ack(bit v, string what);
    `ARP_WAIT_UNTIL(env.pmu_vif.sys_sleep_ack === v, MoveMax, what)
  endtask

  task wait_mode(int unsigned d, int m, string what);
    `ARP_WAIT_UNTIL(env.mon.rec[d] == null && env.mon.settled[d] == m, StepMax, what)
  endtask

  // ---- Set-up ---------------------------------------------------------------------------------
  task set_dly(int unsigned d, int unsigned step, int unsigned ticks);
    logic [15:0] a;
    logic [31:0] v;
    a                = env.regs.pd_addr(d, 'h20 + 4 * (step / 4));
    v                = env.regs.get_rw(a);
    v[8*(step%4)+:8] = 8'(ticks);
    env.wr(a, v);
  endtask

  // P and C ON (C a child of P), the emergency's mask P and X, its timing.
  task phase_setup(int unsigned trip_units);
    bit err;
    dep(pd_c, 32'h1 << pd_p, err);
    check(!err, "dependency row of C refused");
    req(pd_p, ModeOn);
    req(pd_c, ModeOn);
    settle("P and C ON");
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_MASK), (32'h1 << pd_p) | (32'h1 << pd_x));
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_TIMING), {16'(Retry), 16'(trip_units)});
    write_row(0, ModeOn, ModeOn);
    write_row(1, ModeOn, ModeMemRet);
    write_row(2, ModeOn, ModeOff);
    write_row(3, ModeOff, ModeOn);
  endtask

  task trigger(string what);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_TRIG), arp_pdt_regs::TH_TRIG_KEY);
    chk.therm.start_emergency(1'b1);
    $display("%t %s: emergency triggered (%s)", $realtime, name, what);
  endtask

  task check_partial(logic [31:0] exp, string what);
    check(env.model.sys.partial == exp, $sformatf(
          "%s: the model's SYS_PARTIAL 0x%08h, the case gives 0x%08h (test error or model)",
          what,
          env.model.sys.partial,
          exp
          ));
    check_sys();
  endtask

  // ---- Phase 1: the emergency during system sleep -------------------------------------------
  task phase_sleep();
    string w;
    w = "emergency during sleep";
    phase_setup(0);
    env.wr(sys_reg(SYS_WAKE_EN), 32'h1 << (NUM_WAKE - 1));
    env.wr(sys_reg(SYS_CMD), 32'h0);
    wait_sys_idle({w, ": row 0 (X ON)"});
    sys_ctrl(1'b1, 1'b0, 1);
    wait_sys_idle({w, ": idle before the request"});
    env.drv.sleep_req(1'b1);
    wait_ack(1'b1, {w, ": acknowledge"});
    wait_sys_sleep({w, ": asleep"});
    check(env.mon.settled[pd_x] == ModeMemRet, {w, ": X not at its sleep-row MEM_RET"});
    check_sys();
    clear_evt();
    trigger(w);
    wait_mode(pd_x, ModeOff, {w, ": X OFF by the emergency while asleep"});
    env.wait_cycles(200);
    check(env.pmu_vif.sys_sleep_ack === 1'b1 && env.model.sys.st == arp_ref_sys::ST_SLEEP, {
          w, ": the system woke by the emergency (no wake cause)"});
    check(env.mon.settled[pd_c] == ModeOn && env.mon.settled[pd_p] == ModeOn, {
          w, ": C or P left ON (P waits for its child)"});
    check(chk.therm.step == 2, $sformatf(
          "%s: the emergency in step %0d, its OFF step (2) expected", w, chk.therm.step));
    check_sys();
    // The wake: the exit's X ON refused by the emergency
    env.pmu_vif.wake[NUM_WAKE-1] = 1'b1;
    wait_ack(1'b0, {w, ": acknowledge fall (the exit done without X)"});
    check(env.mon.settled[pd_x] == ModeOff && env.mon.settled[pd_c] == ModeOn, $sformatf(
          "%s: after the exit X at %0d (OFF expected), C at %0d (ON expected)",
          w,
          env.mon.settled[pd_x],
          env.mon.settled[pd_c]
          ));
    env.drv.sleep_req(1'b0);
    env.pmu_vif.wake[NUM_WAKE-1] = 1'b0;
    wait_sys_idle({w, ": idle after the exit"});
    check_partial(32'h1 << pd_x, {w, ": after the exit"});
    check(env.model.sys.evt[SYS_EVT_WAKE_DONE] && env.model.sys.evt[SYS_EVT_PARTIAL], {
          w, ": WAKE_DONE and PARTIAL not both predicted (test error or model)"});
    env.wait_cycles(50);
    chk.check_regs("emergency during sleep");
  endtask

  // ---- Phase 2: the emergency during a software move, then the trip during one --------------
  task phase_move();
    string  w;
    longint t_trig;
    longint t_trip;
    w = "emergency during a move";
    phase_setup(TripUnits);
    env.wr(sys_reg(SYS_CMD), 32'h0);
    wait_sys_idle({w, ": row 0"});
    // Row 2 takes X down with long steps; the emergency comes during X's way down: X is taken
    // by the emergency in its transition (not reached), leaves the move, reaches OFF
    set_dly(pd_x, StepIsoDly, SlowTicks);
    set_dly(pd_x, StepLgcOff, SlowTicks);
    sys_ctrl(1'b0, 1'b0, 0);
    clear_evt();
    env.wr(sys_reg(SYS_CMD), 32'h2);
    `ARP_WAIT_UNTIL(env.mon.rec[pd_x] != null, StepMax, {w, ": X's way down started at the pins"})
    t_trig = env.cycle();
    trigger(w);
    wait_sys_idle({w, ": move done with X taken by the emergency"});
    wait_mode(pd_x, ModeOff, {w, ": X OFF"});
    check_partial(32'h1 << pd_x, {w, ": after the move"});
    check(env.model.sys.evt[SYS_EVT_MOVE_DONE] && env.model.sys.evt[SYS_EVT_PARTIAL], {
          w, ": MOVE_DONE and PARTIAL not both predicted (test error or model)"});
    check(env.pmu_vif.thermtrip === 1'b0, {w, ": tripped before the timeout (P is held ON)"});
    clear_evt();
    // The trip during a move: C down with long steps, started so that the timeout falls inside
    w = "trip during a move";
    set_dly(pd_c, StepIsoDly, SlowTicks);
    set_dly(pd_c, StepLgcOff, SlowTicks);
    sys_ctrl(1'b0, 1'b1, 0);
    `ARP_WAIT_UNTIL(env.cycle() >= t_trig + 16 * TripUnits - 120, 16 * TripUnits, {
                    w, ": 120 cycles before the trip timeout"})
    check(env.mon.rec[pd_c] == null && env.mon.settled[pd_c] == ModeOn, {w, ": C not ON"});
    env.wr(sys_reg(SYS_CMD), 32'h3);
    `ARP_WAIT_UNTIL(env.pmu_vif.thermtrip === 1'b1, 400, {w, ": the trip by the timeout"})
    t_trip = env.cycle();
    check(env.mon.rec[pd_c] != null, {w, ": C's transition not in progress at the trip"});
    wait_sys_idle({w, ": the move and its return done under the freeze"});
    wait_mode(pd_c, ModeOff, {w, ": C's transition in progress ran to OFF"});
    check(chk.therm.by_timeout, {w, ": the thermal model's trip not by the timeout"});
    check_partial((32'h1 << pd_c) | (32'h1 << pd_x), {w, ": after the return"});
    check(
        env.model.sys.evt[SYS_EVT_MOVE_DONE] && env.model.sys.evt[SYS_EVT_PARTIAL] &&
          env.model.sys.n_part == 2,
        {w, ": MOVE_DONE, PARTIAL and two partial entries not predicted (test error or model)"});
    $display("%t %s: trip %0d cycles after the trigger, C at %0d", $realtime, name,
             t_trip - t_trig, env.mon.settled[pd_c]);
    env.wait_cycles(300);
    check(env.mon.settled[pd_p] == ModeOn, {w, ": P moved after the trip"});
    check_sys();
  endtask

  task pdt_body();
    pd_p = 0;
    pd_c = 1;
    pd_x = NUM_PD - 1;
    phase_sleep();
    // A new emergency needs a power-on reset: the models restart with the design
    n_local_errors += chk.total_errors();
    chk.reset();
    env.por(5);
    chk.reset();
    chk.active = 1'b1;
    pdt_setup();
    phase_move();
  endtask
endclass
