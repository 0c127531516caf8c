// The thermal trip freeze around bridges and idle auto-gated clocks (specification: thermal
// manager, emergency sequence, after the trip: from the cycle the trip flop is high no policy
// unit starts a transition, for any target; at the pins no switch, isolation, retention, clock
// channel or device channel request of a new transition begins later than the cycle after
// thermtrip_o rises; a transition in progress at the trip runs to its end):
// - every domain a bridge joins is ON; one of them (B) goes OFF through a bridge that answers
//   slowly, and the trip (TH_TRIG, no masked domain) comes while that bridge's handshake is open.
//   B is in progress at the trip and completes OFF; the other domains of the bridge are not in
//   progress (the freeze check watches their own pins); a queue write OFF to each of them after
//   the trip is dropped;
// - a domain C with no device slot present and every clock on idle auto-gating (hysteresis 20),
//   its clock devices busy (QACTIVE high) and denying every stop: after the trip a queue write
//   OFF to C is dropped, so no clock QREQn moves (a new transition of C would show only there: a
//   domain stop request denied by the clocks); then QACTIVE low for 200 cycles and high again on
//   every clock of C, with the denies off: idle gating and its return take place after the trip,
//   and the freeze check accepts them as such (it counts them).
// The freeze check runs in every cycle after the trip (arp_pdt_freeze); the power model and the
// scoreboard check the transitions and the settled state.
class arp_test_emerg_freeze extends arp_pdt_base;
  localparam int unsigned BRG = 1;
  localparam int unsigned SLOW = 400;
  localparam int unsigned HYST = 20;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned        joined[$];
    int unsigned        b_dom;
    int                 c_dom;
    int unsigned        n;
    int unsigned        idle0;
    int unsigned        n_clk;
    logic        [31:0] v;
    // Domains of the bridge, the last goes OFF; C: the highest domain outside it
    for (int d = 0; d < NUM_PD; d++) if (bridge_pd(BRG) [d]) joined.push_back(d);
    check(joined.size() >= 2, "the bridge joins fewer than two domains (test error)");
    b_dom = joined[joined.size()-1];
    c_dom = -1;
    for (int d = NUM_PD - 1; d >= 0 && c_dom < 0; d--) if (!bridge_pd(BRG) [d]) c_dom = d;
    check(c_dom >= 0, "no domain outside the bridge (test error)");
    // C: no device slot, every clock auto-gated and busy, its clock devices denying stops
    env.wr(env.regs.pd_addr(c_dom, PD_SLOT), 32'h0);
    n_clk = 0;
    for (int c = 0; c < NUM_CLK; c++) begin
      if (clk_pd(c) != c_dom) continue;
      env.wr(env.regs.clk_addr(c, CLK_CFG), {8'd0, 8'(HYST), 7'd0, 1'b1, 8'd0});
      n_clk++;
    end
    check(n_clk > 0, $sformatf("PD%0d has no clock (test error)", c_dom));
    foreach (joined[i]) req(joined[i], 3);
    req(c_dom, 3);
    settle("bridge domains and C ON");
    for (int c = 0; c < NUM_CLK; c++) if (clk_pd(c) == c_dom) env.drv.cdev[c].deny_pct = 100;
    // B OFF with the bridge answering slowly; the trip while its handshake is open
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_MASK), 32'h0);
    env.drv.brg[BRG].lat_min = SLOW;
    env.drv.brg[BRG].lat_max = SLOW;
    req(b_dom, 0);
    n = 0;
    while (!(env.pmu_vif.brg_qreqn[BRG] === 1'b0 && env.pmu_vif.brg_qacceptn[BRG] === 1'b1) &&
           n < 2000) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.pmu_vif.brg_qreqn[BRG] === 1'b0, $sformatf(
          "bridge %0d: no quiescence request for PD%0d's transition (test error)", BRG, b_dom));
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_TRIG), arp_pdt_regs::TH_TRIG_KEY);
    chk.therm.start_emergency(1'b1);
    n = 0;
    while (env.pmu_vif.thermtrip !== 1'b1 && n < 2000) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.pmu_vif.thermtrip === 1'b1, "thermtrip_o did not rise");
    check(env.pmu_vif.brg_qacceptn[BRG] === 1'b1, $sformatf(
          "bridge %0d answered before the trip (test error)", BRG));
    env.wait_cycles(3);
    check(chk.frz.at_trip[b_dom], $sformatf("PD%0d not in progress at the trip", b_dom));
    foreach (joined[i]) begin
      if (joined[i] == b_dom) continue;
      check(!chk.frz.at_trip[joined[i]], $sformatf(
            "PD%0d counted in progress at the trip: it only shares bridge %0d with PD%0d",
            joined[i],
            BRG,
            b_dom
            ));
    end
    check(!chk.frz.at_trip[c_dom], $sformatf("PD%0d counted in progress at the trip", c_dom));
    // Queue writes OFF to the other domains of the bridge and to C: dropped
    foreach (joined[i]) begin
      if (joined[i] == b_dom) continue;
      trip_queue_write(joined[i], 0, "domain sharing the bridge requested OFF after the trip");
    end
    trip_queue_write(c_dom, 0, "auto-gated domain requested OFF after the trip");
    // B's transition completes OFF
    n = 0;
    while (chk.frz.t_settled[b_dom] < 0 && n < 4 * SLOW) begin
      env.wait_cycles(1);
      n++;
    end
    check(chk.frz.t_settled[b_dom] >= 0, $sformatf(
          "PD%0d: the transition in progress at the trip did not complete", b_dom));
    check(env.mon.settled[b_dom] == 0, $sformatf("PD%0d not OFF after its transition", b_dom));
    // Idle gating after the trip: QACTIVE low for 200 cycles, then high, the denies off
    idle0 = chk.frz.n_idle_moves;
    for (int c = 0; c < NUM_CLK; c++) begin
      if (clk_pd(c) != c_dom) continue;
      env.drv.cdev[c].deny_pct   = 0;
      env.drv.cdev[c].active_val = 1'b0;
    end
    env.wait_cycles(200);
    for (int c = 0; c < NUM_CLK; c++) begin
      if (clk_pd(c) != c_dom) continue;
      check(env.pmu_vif.clk_qreqn[c] === 1'b0, $sformatf(
            "clock %0d of PD%0d not idle-gated after 200 cycles of QACTIVE low", c, c_dom));
      env.drv.cdev[c].active_val = 1'b1;
    end
    env.wait_cycles(300);
    for (int c = 0; c < NUM_CLK; c++) begin
      if (clk_pd(c) != c_dom) continue;
      check(env.pmu_vif.clk_qreqn[c] === 1'b1, $sformatf(
            "clock %0d of PD%0d not back from idle gating", c, c_dom));
    end
    check(chk.frz.n_idle_moves - idle0 >= 2 * n_clk, $sformatf(
          "%0d idle-gating moves accepted after the trip, expected %0d",
          chk.frz.n_idle_moves - idle0,
          2 * n_clk
          ));
    env.read(env.regs.pd_addr(c_dom, PD_STATUS), v, 1'b0);
    check(v[PD_ST_CUR_LSB+:2] == 2'd3 && !v[PD_ST_BUSY], $sformatf(
          "PD%0d PD_STATUS 0x%08h: expected ON and idle", c_dom, v));
    settle("after the trip");
    chk.check_regs("end", 1'b0);
    $display("PDT FREEZE %s: %0d cycles checked after the trip, in progress at the trip:%s, %0d %s",
             name, chk.frz.n_checked, chk.frz.at_trip_text(), chk.frz.n_idle_moves,
             "idle-gating moves accepted");
  endtask
endclass
