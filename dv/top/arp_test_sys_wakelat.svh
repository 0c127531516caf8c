// System wake latency, the target of the system power-state controller section ("Targets"): a
// wake input during system sleep deasserts QREQn of the first domain of the wake row within 40
// aon_clk cycles plus its programmed step delays, measured at the pins from the wake pin's edge.
// The sleep row turns domain d (the wake row's only, so its first, domain) OFF; the wake row turns
// it ON; no other domain moves and every model answers with no added delay. The wake input rises
// 1 ps after a rising edge of aon_clk (the worst phase for its synchronizer); the latency is the
// number of aon_clk rising edges up to and including the one at which the last of d's Q-Channel
// QREQn rises. Runs at each of the four phases of the wake edge against the reference clock
// (aon_clk edges 0 to 3 of its 20 ns period), with every step delay zero and with an LGC_ON
// delay of 12 (prescale 0: 12 cycles), which the clocks' opening waits for, so the figure subtracts
// it. Each figure is printed with the worst of every run; the test fails on a miss.
class arp_test_sys_wakelat extends arp_test_sys_base;
  localparam int unsigned Limit = 40;
  localparam longint AlignPs = 20000;
  localparam longint AlignAt = 2500;

  int unsigned d;
  int          worst;

  function new(arp_env env);
    super.new(env, "sys_wakelat");
  endfunction

  task measure(string what, int unsigned ph, int unsigned dly, output int l);
    int n;
    clear_step_delays(d);
    set_step_delay(d, StepLgcOn, dly);
    // Asleep: d OFF
    wait_sys_idle({what, ": idle before the sleep"});
    env.drv.sleep_req(1'b1);
    wait_ack(1'b1, {what, ": asleep"});
    wait_sys_sleep({what, ": asleep, quiet"});
    env.wait_cycles(30);
    wait_qreqn(d, 1'b0, 1'b1, 0, n);
    check(n == 0, $sformatf("%s: a Q-Channel QREQn of PD%0d is high before the wake", what, d));
    do
      @(posedge env.pmu_vif.aon_clk);
    while ((longint'($realtime / 1ps) % AlignPs) != AlignAt + 5000 * ph);
    #1ps;
    env.pmu_vif.wake[n_wake_w] = 1'b1;
    l                          = -1;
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
    check(l > 0, $sformatf("%s: QREQn of PD%0d not high 2000 cycles after the wake", what, d));
    $display("%s", $sformatf({"SYS WAKE LATENCY %s %s, phase %0d: %0d aon_clk cycles from the ",
                              "wake pin to QREQn high, step delays %0d, figure %0d (limit %0d)"},
                               CFG_NAME, what, ph, l, dly, l - int'(dly), Limit));
    if (l - int'(dly) > worst) worst = l - int'(dly);
    check(l > 0 && l - int'(dly) <= int'(Limit), $sformatf(
          "%s: system wake latency %0d minus step delays %0d = %0d, above the limit %0d",
          what,
          l,
          dly,
          l - int'(dly),
          Limit
          ));
    wait_ack(1'b0, {what, ": awake"});
    env.drv.sleep_req(1'b0);
    env.pmu_vif.wake[n_wake_w] = 1'b0;
    wait_sys_idle({what, ": idle after the wake"});
    check_sys({what, ": after the wake"});
  endtask

  task body();
    setup_default();
    env.drv.set_dev_behaviour(0, 0, 0);
    env.drv.set_brg_behaviour(0, 0, 0);
    env.drv.set_clk_behaviour(0, 0, 0, 1'b0);
    env.drv.set_seg_behaviour(0, 0, 0, 0);
    d = 0;
    env.wr(RegDlyPrescale, 32'h0);
    // Row 0: d ON (the wake row); row 1: d OFF (the sleep row)
    masks[0]    = 32'h1 << d;
    masks[1]    = 32'h1 << d;
    wake_row[0] = 0;
    wake_row[1] = 0;
    modes[0][d] = ModeOn;
    modes[1][d] = ModeOff;
    write_row(0);
    write_row(1);
    sys_cmd(0);
    wait_sys_idle("PD d ON");
    sys_ctrl(1'b1, 1'b0, 1);
    enable_cause(CauseWake);
    worst = 0;
    for (int unsigned ph = 0; ph < 4; ph++) begin
      int la;
      int lb;
      measure("a: no step delays", ph, 0, la);
      measure("b: LGC_ON 12", ph, 12, lb);
    end
    $display("SYS WAKE LATENCY %s: %0d aon_clk cycles, worst of every run (limit %0d), test %s",
             CFG_NAME, worst, Limit, name);
    clear_evt();
    settle("end");
    env.check_status();
  endtask
endclass
