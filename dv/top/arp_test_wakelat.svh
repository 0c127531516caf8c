// Wake latency, measured as the architecture's targets section defines it: from the wake pin's
// edge to QREQn high on every Q-Channel device of an OFF domain in dynamic mode, with its parent
// ON, no inrush contention (no other domain moves) and every model answering with no added
// delay, minus the sum of the programmed step delays of the OFF to ON transition: at most 40
// aon_clk cycles (the requirements' target, Phone). The wake input rises 1 ps after a rising
// edge of aon_clk (the worst phase for its synchronizer); the latency is the number of aon_clk
// rising edges up to and including the one at which the last QREQn rises.
// Runs: (a) every step delay zero; (b) an LGC_ON delay of 12 (prescale 0: a delay of N ticks is
// N cycles), which every later stage waits for by the power sequences section (the clocks open
// after the logic steps with their delays), so the latency must grow by exactly 12; (c) as (b)
// plus delays of steps that OFF to ON does not run, which must change nothing; (d) as (b) plus a
// RAM_ON delay of 8 and (e) as (b) plus an isolation delay of 20: the clocks may open during the
// RAM steps and the isolation delay may run beside other stages, so these may grow the latency by
// less than their value, never more and never shrink it; the figure subtracts every programmed
// delay whole (the requirements' "plus the programmed step delays"). Every clock of the domain
// runs on the reference clock and each wake edge comes at a chosen phase against it, so two runs
// at one phase cross into the output clock domains in the same way. Runs (a) and (b) are
// repeated at each of the four phases of the wake edge against the reference clock (aon_clk
// edges 0 to 3 of the 20 ns period). Each figure is printed with the largest of every run; the
// test fails on a miss.
class arp_test_wakelat extends arp_test_dyn_base;
  localparam int unsigned Limit = 40;
  // The reference clock and aon_clk line up again every 20 ns (4 aon_clk cycles): a wake edge at
  // the same phase of that period, with delays adding a multiple of 4 cycles, meets the reference
  // clock in the same phase at every crossing, so the runs can be compared cycle for cycle
  localparam longint AlignPs = 20000;
  localparam longint AlignAt = 2500;

  int unsigned d;  // domain under test
  int unsigned p;  // its parent
  int unsigned w;  // wake input
  int          worst;  // largest figure of every run

  function new(arp_env env);
    super.new(env, "wakelat");
  endfunction

  // One wake: delays programmed, domain OFF and idle; returns the latency in cycles (-1: none).
  task measure(string what, int unsigned ph, int unsigned dly_lgc_on, int unsigned dly_ram_on,
               int unsigned dly_iso, bit off_path, output int l);
    int          n;
    int unsigned sum;
    clear_step_delays(d);
    set_step_delay(d, StepLgcOn, dly_lgc_on);
    set_step_delay(d, StepRamOn, dly_ram_on);
    set_step_delay(d, StepIso, dly_iso);
    if (off_path) begin
      set_step_delay(d, StepLgcOff, 9);
      set_step_delay(d, StepRamOff, 11);
      set_step_delay(d, StepSave, 13);
      set_step_delay(d, StepRestore, 17);
      set_step_delay(d, 3, 19);
      set_step_delay(d, 12, 23);
    end
    wait_mode(d, ModeOff, {what, ": OFF before the wake"});
    env.wait_cycles(30);
    wait_qreqn(d, 1'b0, 1'b1, 0, n);
    check(n == 0, $sformatf("%s: a Q-Channel QREQn of PD%0d is high before the wake", what, d));
    // Same phase against the reference clock in every run (every clock of the domain runs on it)
    do
      @(posedge env.pmu_vif.aon_clk);
    while ((longint'($realtime / 1ps) % AlignPs) != AlignAt + 5000 * ph);
    #1ps;
    env.pmu_vif.wake[w] = 1'b1;
    l                   = -1;
    for (int k = 1; k <= 2000; k++) begin
      bit all;
      @(posedge env.pmu_vif.aon_clk);
      #1ps;
      all = 1'b1;
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (slot_type(d, s) == SlotQ && env.pmu_vif.dev_qreqn[d][s] !== 1'b1) all = 1'b0;
      end
      if (all) begin
        l = k;
        break;
      end
    end
    sum = dly_lgc_on + dly_ram_on + dly_iso;
    check(l > 0, $sformatf("%s: QREQn of PD%0d not high 2000 cycles after the wake", what, d));
    $display("%s", $sformatf({"WAKE LATENCY %s %s, phase %0d: %0d aon_clk cycles from the wake ",
                              "pin to QREQn high, step delays %0d, figure %0d (limit %0d)"},
                               CFG_NAME, what, ph, l, sum, l - int'(sum), Limit));
    if (l - int'(sum) > worst) worst = l - int'(sum);
    check(l > 0 && l - int'(sum) <= int'(Limit), $sformatf(
          "%s: wake latency %0d minus step delays %0d = %0d, above the limit %0d",
          what,
          l,
          sum,
          l - int'(sum),
          Limit
          ));
    wait_mode(d, ModeOn, {what, ": ON after the wake"});
    // Wake low: the own target falls to OFF after the hysteresis
    env.pmu_vif.wake[w] = 1'b0;
    wait_mode(d, ModeOff, {what, ": OFF after the wake fell"});
  endtask

  task body();
    bit e;
    setup_default();
    env.drv.set_dev_behaviour(0, 0, 0);
    env.drv.set_brg_behaviour(0, 0, 0);
    env.drv.set_clk_behaviour(0, 0, 0, 1'b0);
    env.drv.set_seg_behaviour(0, 0, 0, 0);
    all_inactive();
    d = NUM_PD - 1;
    p = NUM_PD - 2;
    w = NUM_WAKE - 1;
    env.wr(RegDlyPrescale, 32'h0);
    req(p, ModeOn);
    settle("parent ON");
    dep(d, 32'h1 << p, e);
    check(!e, "dependency row refused");
    set_wake_mask(d, 32'h1 << w);
    set_ctrl(d, 1'b1, ModeOff, 8);
    worst = 0;
    // Every phase of the wake edge against the reference clock; at each, the LGC_ON delay adds
    // exactly its value
    for (int unsigned ph = 0; ph < 4; ph++) begin
      int la;
      int lb;
      measure("a: no step delays", ph, 0, 0, 0, 1'b0, la);
      measure("b: LGC_ON 12", ph, 12, 0, 0, 1'b0, lb);
      check(lb == la + 12, $sformatf(
            "phase %0d: an LGC_ON delay of 12 cycles changed the latency by %0d", ph, lb - la));
      if (ph == 0) begin
        int lc;
        int ld;
        int le;
        measure("c: as b, off-path steps delayed", ph, 12, 0, 0, 1'b1, lc);
        check(lc == lb, $sformatf(
              "delays of steps OFF to ON does not run changed the latency from %0d to %0d", lb, lc
              ));
        measure("d: as b, RAM_ON 8", ph, 12, 8, 0, 1'b0, ld);
        check(ld >= lb && ld <= lb + 8, $sformatf(
              "a RAM_ON delay of 8 changed the latency from %0d to %0d", lb, ld));
        measure("e: as b, isolation 20", ph, 12, 0, 20, 1'b0, le);
        check(le >= lb && le <= lb + 20, $sformatf(
              "an isolation delay of 20 changed the latency from %0d to %0d", lb, le));
      end
    end
    $display("WAKE LATENCY %s: %0d aon_clk cycles, worst of every run (limit %0d), test %s",
             CFG_NAME, worst, Limit, name);
    set_ctrl(d, 1'b0);
    // The wake event bits are cleared before the status check
    env.wr(RegPdWake, 32'hFFFF_FFFF);
    env.wr(RegIrqRaw, 32'h1 << IrqWake);
    env.check_status();
  endtask
endclass
