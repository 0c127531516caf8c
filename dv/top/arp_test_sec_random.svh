// Random test of the security split (specification: register section, "Security split"):
// secure and non-secure masters mixed over the whole map under power traffic. Each round: random
// attributes (secure writes), random policy requests to every domain from random worlds (those
// of the non-secure world to secure domains are ignored, which the model follows), random reads
// and writes of random registers of the map from random worlds (write values as the map test's),
// random device latencies and denies; then the settled state, the status registers, both
// interrupt banks and both lines are compared. Then the hardware safety rules across the split:
// - a non-secure child's ON request (non-secure world) raises its secure parent, which waits for
//   the child before it leaves ON (the scoreboard checks the dependency rule every cycle);
// - a wake input routed by a secure domain's PD_WAKE_MASK wakes that domain in dynamic mode,
//   while the non-secure world cannot change the routing;
// - the thermal emergency (TH_TRIG from the secure world) turns off the non-secure domains in
//   TH_EMG_MASK, a secure domain outside the mask stays ON, thermtrip_o rises; a non-secure
//   TH_TRIG write before it is a violation with no effect.
// The rounds' random accesses reach ranges 10 and 11 too. After the rounds, the wake-up timer's
// registers after time has passed: the test bench's jump moves the timestamp to a random high
// word and the last comparator runs a catch-up of five late periodic matches (interval 2^24
// cycles, none later in the test); then four timer rounds, each: a random comparator matches
// once, one-shot, from a value in the past, SEC_WKUP_NS is drawn at random, 24 random reads and
// writes of the words of ranges 10 and 11 from random worlds (write values as the rounds'), then
// the interrupt banks, both lines and the violation record. The register model predicts every
// read of ranges 10 and 11 at its execute cycle; the matches' WKUP pending bits are told to the
// interrupt model. (The timer rounds come after the power rounds, so that these draw the same
// values and run at the same cycles as without them.)
class arp_test_sec_random extends arp_test_sec_base;
  localparam int unsigned WkIval = 32'h0100_0000;
  int unsigned        rounds;
  logic        [31:0] dyn_mask;

  function new(arp_env env);
    super.new(env, "sec_random");
    rounds = 12;
  endfunction

  // Comparator j programmed from the secure world (disabled first) and enabled; then n matches in
  // all are waited for (the timer model's count, compared with the design's pulses every cycle)
  // and its WKUP pending bit is set.
  task wk_match(int unsigned j, logic [63:0] v, bit periodic, int unsigned n, string what);
    phase(what, acc_cycles(5) + 200);
    env.wr(wk_cmp_reg(j, WK_CTRL), 32'h0);
    env.wr(wk_cmp_reg(j, WK_VAL_LO), v[31:0]);
    env.wr(wk_cmp_reg(j, WK_VAL_HI), v[63:32]);
    env.wr(wk_cmp_reg(j, WK_IVAL), WkIval);
    env.wr(wk_cmp_reg(j, WK_CTRL), {30'd0, periodic, 1'b1});
    `ARP_WAIT_UNTIL(env.model.wk.n_match[j] >= n, 100, what)
    env.wait_cycles(4);
    env.sec.irqm.event_inst(IRQ_WKUP, j);
  endtask

  // The timer rounds (header): the words of ranges 10 and 11 read and written from random worlds
  // after the comparators' matches.
  task timer_rounds(int unsigned n);
    logic [15:0] q[$];
    foreach (map_addr[i]) begin
      if (map_addr[i] >= WKUP_BASE && map_addr[i] < DBG_BASE + UNIT_RANGE) q.push_back(map_addr[i]);
    end
    timer_setup();
    for (int r = 0; r < n; r++) begin
      int unsigned j;
      j = $urandom_range(NUM_WKUP_CMP - 1, 0);
      wk_match(j, env.model.wk.T - 64'($urandom_range(5000, 1)), 1'b0, env.model.wk.n_match[j] + 1,
               $sformatf("timer round %0d: a one-shot match of comparator %0d", r, j));
      env.wr(sec_reg(SEC_WKUP_NS), $urandom());
      env.rd(sec_reg(SEC_WKUP_NS));
      phase($sformatf("timer round %0d: 24 random accesses", r), acc_cycles(24));
      for (int i = 0; i < 24; i++) begin
        logic [15:0] a;
        bit          w;
        a = q[$urandom_range(q.size()-1, 0)];
        w = $urandom_range(1, 0);
        if ($urandom_range(1, 0) == 0) env.rd(a, w);
        else env.wr(a, probe_value(a, w), 4'hF, w);
      end
      irq_regs();
      lines($sformatf("timer round %0d", r));
      check_viol($sformatf("timer round %0d", r));
    end
  endtask

  // The timestamp jump to a random high word, then the last comparator's catch-up run.
  task timer_setup();
    int unsigned j;
    j = NUM_WKUP_CMP - 1;
    phase("the timestamp jump", 100);
    env.pmu_vif.wk_jump_to  = {32'($urandom_range(32'h7FFF_FFFF, 1)), $urandom()};
    env.pmu_vif.wk_jump_req = 1'b1;
    env.wait_cycles(3);
    env.pmu_vif.wk_jump_req = 1'b0;
    env.wait_cycles(1);
    check(env.model.wk.T[63:32] != 0, "the timestamp jump did not reach the timer model");
    wk_match(j, env.model.wk.T - 64'(4 * 64'(WkIval)) - 64'd100, 1'b1, env.model.wk.n_match[j] + 5,
             "the catch-up run of the last comparator");
  endtask

  task round(int r);
    int unsigned n;
    if ($urandom_range(2, 0) != 0) random_attrs();
    err_en($urandom_range(1, 0));
    for (int d = 0; d < NUM_PD; d++) begin
      int k;
      k = $urandom_range(QDEPTH - 1, 0);
      for (int q = 0; q < k; q++) begin
        env.wr(env.regs.pd_addr(d, PD_REQ), 32'($urandom_range(3, 0)), 4'hF, $urandom_range(1, 0));
      end
    end
    n = 20 + $urandom_range(40, 0);
    phase($sformatf("round %0d: %0d random accesses", r, n), acc_cycles(n));
    for (int i = 0; i < n; i++) begin
      logic                 [15:0] a;
      arp_reg_model::kind_e        k;
      int unsigned                 x;
      bit                          w;
      a = map_addr[$urandom_range(map_addr.size()-1, 0)];
      k = kind_of(a, x);
      w = $urandom_range(1, 0);
      if ($urandom_range(
              1, 0
          ) == 0 || k inside {arp_reg_model::K_SEC_LOCK, arp_reg_model::K_SEC_PD_NS,
                              arp_reg_model::K_SEC_DVFS_NS, arp_reg_model::K_SEC_PLL_NS,
                              arp_reg_model::K_PD_REQ, arp_reg_model::K_PD_DEP,
                              arp_reg_model::K_SEC_CTRL}) begin
        env.rd(a, w);
      end else begin
        env.wr(a, probe_value(a, w), 4'hF, w);
      end
    end
    settle($sformatf("round %0d", r));
    env.check_status();
    irq_regs();
    lines($sformatf("round %0d", r));
    check_viol($sformatf("round %0d", r));
    if ($urandom_range(3, 0) == 0) clear_viol();
  endtask

  task sec_body();
    int unsigned        c;
    int unsigned        p;
    bit                 err;
    logic        [31:0] m;
    void'($value$plusargs("ROUNDS=%d", rounds));
    setup_default();
    env.drv.set_dev_behaviour(10, 0, 8);
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_EN, 32'hFFFF_FFFF);
    for (int r = 0; r < rounds; r++) round(r);
    timer_rounds(4);
    env.drv.set_dev_behaviour(0, 0, 3);
    for (int d = 0; d < NUM_PD; d++) req(d, 0);
    settle("every domain OFF");
    // A non-secure child raises its secure parent
    c = NUM_PD - 1;
    p = 0;
    set_attrs(32'h1 << c, 32'h0, 32'h0);
    dep(c, 32'h1 << p, err);
    check(!err, "dependency row refused");
    env.wr(env.regs.pd_addr(c, PD_REQ), 32'd3, 4'hF, 1'b1);
    settle("non-secure child ON");
    check(env.mon.settled[p] == 3, "the secure parent was not raised by the non-secure child");
    env.wr(env.regs.pd_addr(c, PD_REQ), 32'd0, 4'hF, 1'b1);
    settle("non-secure child OFF, the parent follows its own target");
    check(env.mon.settled[p] == 0, "the secure parent stayed ON");
    dep(c, 32'h0, err);
    env.check_status();
    // A wake input routed to a secure domain in dynamic mode wakes it; the non-secure world cannot
    // change the routing or the mode
    dyn_mask = 32'h1;
    env.wr(env.regs.pd_addr(p, PD_WAKE_MASK), dyn_mask);
    env.wr(env.regs.pd_addr(p, PD_WAKE_MASK), 32'h0, 4'hF, 1'b1);
    env.wr(env.regs.pd_addr(p, PD_CTRL), 32'h0, 4'hF, 1'b1);
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[p][s].active_rand = 1'b0;
      env.drv.qdev[p][s].active_val  = 1'b0;
      env.drv.pdev[p][s].active_rand = 1'b0;
      env.drv.pdev[p][s].active_val  = 4'b0001;
    end
    for (int b = 0; b < NUM_BRIDGE; b++) begin
      if (bridge_pd(b) [p]) begin
        env.drv.brg[b].active_rand = 1'b0;
        env.drv.brg[b].active_val  = 1'b0;
      end
    end
    env.wr(env.regs.pd_addr(p, PD_CTRL), 32'h0010_0001);
    env.wait_cycles(100);
    check(env.mon.settled[p] == 0, "the dynamic-mode domain left OFF without a wake");
    env.pmu_vif.wake[0] = 1'b1;
    settle("woken");
    check(env.mon.settled[p] == 3, "a wake routed to the secure domain did not wake it");
    env.pmu_vif.wake[0] = 1'b0;
    env.wait_cycles(200);
    settle("wake fell");
    env.wr(env.regs.pd_addr(p, PD_CTRL), 32'h0);
    env.wr(REG_PD_WAKE, 32'hFFFF_FFFF);
    // The rise of wake input 0 is a WAKE event of every domain whose PD_WAKE_MASK has bit 0 set
    // (register section: WAKE, instance the power domain; PD_WAKE, "an enabled wake input of
    // domain d rose"), not only of p: the rounds' writes left random masks in other domains
    for (int d = 0; d < NUM_PD; d++) begin
      bit ns;
      if (!env.regs.get_rw(env.regs.pd_addr(d, PD_WAKE_MASK)) [0]) continue;
      ns = env.regs.pd_ns(d);
      env.sec.irqm.event_inst(IRQ_WAKE, d);
      $display("%t wake input 0 rose: WAKE event of PD%0d (non-secure %0b)", $realtime, d, ns);
    end
    env.check_status();
    irq_regs();
    // The emergency turns off the non-secure domains of the mask; a secure one outside it stays
    m = '0;
    for (int d = 1; d < NUM_PD; d += 2) m[d] = 1'b1;
    set_attrs(m, 32'h0, 32'h0);
    for (int d = 0; d < NUM_PD; d++) req(d, 3);
    settle("every domain ON before the emergency");
    env.wr(env.regs.th_addr(TH_EMG_MASK), m);
    env.wr(env.regs.th_addr(TH_EMG_MASK), 32'hFFFF_FFFF, 4'hF, 1'b1);
    env.wr(env.regs.th_addr(TH_TRIG), TH_TRIG_KEY, 4'hF, 1'b1);
    env.wait_cycles(200);
    check(env.pmu_vif.thermtrip === 1'b0, "a non-secure TH_TRIG started the emergency");
    for (int d = 0; d < NUM_PD; d++) begin
      check(env.mon.settled[d] == 3, $sformatf("PD%0d left ON after a non-secure TH_TRIG", d));
    end
    check_viol("non-secure TH_TRIG");
    // The trip holds every reset domain in reset (the thermal cause): from its rise on the
    // scoreboard takes the resets as a system reset
    fork
      begin
        @(posedge env.pmu_vif.thermtrip);
        env.sb.sys_rst_active = 1'b1;
      end
    join_none
    env.wr(env.regs.th_addr(TH_TRIG), TH_TRIG_KEY);
    env.model.emergency_off(m);
    phase("thermtrip_o after the secure TH_TRIG", 42000);
    begin
      int unsigned n;
      n = 0;
      while (env.pmu_vif.thermtrip !== 1'b1 && n < 40000) begin
        env.wait_cycles(1);
        n++;
      end
    end
    check(env.pmu_vif.thermtrip === 1'b1, "thermtrip_o did not rise");
    env.wait_cycles(50);
    for (int d = 0; d < NUM_PD; d++) begin
      check(env.mon.settled[d] == (m[d] ? 0 : 3), $sformatf(
            "after the emergency PD%0d (%s) is %s",
            d,
            m[d] ? "non-secure, masked" : "secure",
            arp_dom_record::mode_name(
                env.mon.settled[d]
            )
            ));
    end
    // Power-on reset ends the trip
    env.por(5);
    env.rd(REG_RST_REASON);
    $display("REGISTER MODEL %s: %s", name, env.regs.live_text());
  endtask
endclass
