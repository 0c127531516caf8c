// Software reset of a reset domain of a power domain that is ON (specification: reset
// controller, "held = system reset active OR sw_assert OR pd_rst_req", the release rule and its
// latency; registers, RST_CFG and RST_STATUS). The power domain with two reset domains (Phone:
// domain 2 with reset domains 2 and 26; Bring-up: domain 0 with 0 and 3) is ON; its reset domains
// get the stages 1 (lower index) and 4. Cases, each with the devices idle and then with traffic
// (device and clock QACTIVE toggling at random, idle auto-gating of the reset domains' target
// clock, and another domain powered up and down meanwhile):
// - one reset domain asserted by software, then released: it falls within the assertion latency
//   of its write, rises once within the release latency of the release write (the scoreboard
//   holds the edge to the model's bound and the domain powered ON), and no other reset domain,
//   the domain's isolation, switches or power state moves;
// - both asserted, then released in stage order, the lower stage's write first: the higher stage
//   rises strictly after the lower one (the release rule);
// - both asserted, the higher stage's release written first: it may rise at once, the lower stage
//   being held, and the lower one rises once released.
// RST_STATUS and RST_CFG are read right behind each write (compared with the model, which allows
// the released bit low until the release and its acknowledge are done) and after the release.
class arp_test_rst_sw_on extends arp_clkrst_base;
  // Assertion latency (reset controller microarchitecture: assert_q at the edge after held,
  // rst_no falls with it), from the write's APB completion: the command's arrival (the model's
  // latest arrival, 8 cycles) plus two
  localparam int unsigned ASSERT_LAT = arp_ref_cmd_arrival::ARR_MAX + 2;

  int unsigned dom;  // the power domain whose reset domains are reset by software
  int unsigned other;  // a domain powered up and down as traffic
  int unsigned rl[$];  // reset domains of dom, lower index first
  bit traffic;  // the traffic thread runs
  int unsigned n_other_moves;

  function new(arp_env env, string name);
    super.new(env, name);
    traffic       = 1'b0;
    n_other_moves = 0;
  endfunction

  // Power traffic on another domain while traffic is set
  task other_traffic();
    forever begin
      wait (traffic);
      req(other, 3);
      env.wait_cycles($urandom_range(120, 40));
      req(other, 0);
      env.wait_cycles($urandom_range(120, 40));
      n_other_moves++;
    end
  endtask

  // Device and clock activity of dom (QACTIVE at random) and idle auto-gating of dom's first
  // clock (the target clock of its reset domains), or all of it idle
  task set_activity(bit on);
    int unsigned q[$];
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[dom][s].active_rand = on;
      env.drv.qdev[dom][s].active_val  = 1'b0;
      env.drv.qdev[dom][s].qactive     = 1'b0;
    end
    dom_clocks(dom, q);
    foreach (q[i]) begin
      env.drv.cdev[q[i]].active_rand = on;
      env.drv.cdev[q[i]].active_pct  = 10;
      env.drv.cdev[q[i]].active_val  = 1'b1;
    end
    set_clk(q[0], 0, 0, on, 4);
    traffic = on;
  endtask

  // The domain stays ON at the pins (no record opened, isolation off) at every sample; every
  // reset domain not in may_move has no edge since clear_rst_rec
  task hold_check(int unsigned n, bit may_move[NUM_RST], string what);
    for (int unsigned i = 0; i < n; i++) begin
      tick();
      check(
          env.mon.rec[dom] == null && env.mon.settled[dom] == 3 && env.pmu_vif.iso_en[dom] === 1'b0,
          $sformatf("%s: PD%0d left ON (isolation %b)", what, dom, env.pmu_vif.iso_en[dom]));
    end
    for (int r = 0; r < NUM_RST; r++) begin
      if (may_move[r] || rst_pd(r) == other) continue;
      check(rst_n_rise[r] == 0 && rst_n_fall[r] == 0, $sformatf(
            "%s: reset domain %0d changed (%0d rises, %0d falls)",
            what,
            r,
            rst_n_rise[r],
            rst_n_fall[r]
            ));
    end
  endtask

  // Software assertion of r: the pin falls within ASSERT_LAT cycles of the write
  task sw_assert(int unsigned r, string what);
    realtime t_wr;
    set_stage(r, stage[r], 1'b1);
    t_wr = $realtime;
    env.rd(REG_RST_STATUS);
    env.rd(env.regs.rst_addr(r));
    while (env.pmu_vif.rst_n[r] !== 1'b0 && $realtime - t_wr < (ASSERT_LAT + 1) * AON_NS) tick();
    check(
        env.pmu_vif.rst_n[r] === 1'b0 && rst_n_fall[r] == 1 &&
            rst_fall_t[r] - t_wr <= (ASSERT_LAT + 1) * AON_NS,
        $sformatf(
        "%s: reset domain %0d not asserted once within %0d cycles of its software assert",
        what,
        r,
        ASSERT_LAT
        ));
  endtask

  // Software release of r (the write only); returns the time of its APB completion
  task sw_release(int unsigned r, output realtime t_wr);
    set_stage(r, stage[r], 1'b0);
    t_wr = $realtime;
  endtask

  // Waits for the release of r at its pin, up to the model's bound (the release latency of its
  // write), then checks one rise after the write; returns the time of the rise
  task wait_release(int unsigned r, realtime t_wr, string what, output realtime t_rise);
    longint due;
    due = env.model.reads.rst_rel_due(r, 1'b0);
    while (env.pmu_vif.rst_n[r] !== 1'b1 && env.mon.t <= due) tick();
    check(env.pmu_vif.rst_n[r] === 1'b1 && rst_n_rise[r] == 1 && rst_rise_t[r] > t_wr, $sformatf(
          "%s: reset domain %0d not released once after its software release (by cycle %0d)",
          what,
          r,
          due
          ));
    t_rise = rst_rise_t[r];
  endtask

  // One reset domain asserted and released
  task one(int unsigned r, string what);
    bit      mv     [NUM_RST];
    realtime t_wr;
    realtime t_rise;
    foreach (mv[q]) mv[q] = 1'b0;
    mv[r] = 1'b1;
    clear_rst_rec();
    sw_assert(r, what);
    hold_check($urandom_range(200, 80), mv, {what, " (held)"});
    check(rst_n_rise[r] == 0, $sformatf("%s: reset domain %0d released while held", what, r));
    sw_release(r, t_wr);
    env.rd(REG_RST_STATUS);
    wait_release(r, t_wr, what, t_rise);
    $display("RST SW ON %s: reset domain %0d released %.1f aon_clk cycles after its write", what,
             r, (t_rise - t_wr) / AON_NS);
    hold_check(60, mv, {what, " (released)"});
    check(rst_n_fall[r] == 1 && rst_n_rise[r] == 1, $sformatf(
          "%s: reset domain %0d: %0d falls and %0d rises, one each expected",
          what,
          r,
          rst_n_fall[r],
          rst_n_rise[r]
          ));
    env.rd(REG_RST_STATUS);
    env.rd(env.regs.rst_addr(r));
  endtask

  // Both reset domains of dom asserted, then released with the write of first_r first
  task both(int unsigned first_r, int unsigned second_r, string what);
    bit      mv    [NUM_RST];
    realtime t_wr1;
    realtime t_wr2;
    realtime t_r1;
    realtime t_r2;
    foreach (mv[q]) mv[q] = 1'b0;
    mv[first_r]  = 1'b1;
    mv[second_r] = 1'b1;
    clear_rst_rec();
    sw_assert(first_r, what);
    sw_assert(second_r, what);
    hold_check($urandom_range(120, 40), mv, {what, " (held)"});
    sw_release(first_r, t_wr1);
    sw_release(second_r, t_wr2);
    env.rd(REG_RST_STATUS);
    wait_release(first_r, t_wr1, what, t_r1);
    wait_release(second_r, t_wr2, what, t_r2);
    $display("%s",
             $sformatf(
                 {"RST SW ON %s: reset domains %0d (stage %0d) and %0d (stage %0d) released %.1f ",
                  "and %.1f cycles after the first write"}, what, first_r, stage[first_r],
                   second_r, stage[second_r], (t_r1 - t_wr1) / AON_NS, (t_r2 - t_wr1) / AON_NS));
    // Release rule: with the lower stage's release executed first, the higher stage waits for
    // it to be released and acknowledged
    if (stage[first_r] < stage[second_r]) begin
      check(t_r2 > t_r1, $sformatf(
            "%s: reset domain %0d (stage %0d) released at %.1f ns, not after %0d (stage %0d: %.1f)",
            what,
            second_r,
            stage[second_r],
            t_r2,
            first_r,
            stage[first_r],
            t_r1
            ));
    end
    hold_check(60, mv, {what, " (released)"});
    env.rd(REG_RST_STATUS);
  endtask

  task body();
    int unsigned q[$];
    env.watchdog_cycles = 120000;
    setup_default();
    start_rst_recorder();
    if (NUM_PD > 8) begin
      dom   = 2;
      other = 3;
    end else begin
      dom   = 0;
      other = 2;
    end
    dom_resets(dom, rl);
    check(rl.size() == 2, $sformatf("PD%0d: %0d reset domains, two expected", dom, rl.size()));
    // Stages: the lower index at stage 1, the higher at stage 4; the others keep stage 0
    set_stage(rl[0], 1);
    set_stage(rl[1], 4);
    // The other domain's reset domains above both: their releases by its sequencer never hold
    // back the software releases (the release rule waits only for lower stages)
    begin
      int unsigned ol[$];
      dom_resets(other, ol);
      foreach (ol[i]) set_stage(ol[i], 6);
    end
    power(dom, 3);
    env.rd(REG_RST_STATUS);
    fork
      other_traffic();
    join_none
    for (int pass = 0; pass < 2; pass++) begin
      string w;
      w = pass ? "traffic" : "idle";
      set_activity(pass == 1);
      one(rl[0], {w, ": one, lower stage"});
      one(rl[1], {w, ": one, higher stage"});
      both(rl[0], rl[1], {w, ": both, lower stage released first"});
      both(rl[1], rl[0], {w, ": both, higher stage released first"});
      set_activity(1'b0);
      settle($sformatf("after the %s pass", w));
      req(other, 0);
      settle("the other domain OFF");
    end
    check(n_other_moves > 0, "no power traffic on the other domain during the traffic pass");
    $display("RST SW ON %s: PD%0d reset domains %0d and %0d, %0d up and down moves of PD%0d", name,
             dom, rl[0], rl[1], n_other_moves, other);
    power(dom, 0);
  endtask
endclass
