// Timeout path of the emergency's step 3 and the freeze after the trip (specification: thermal
// manager, emergency sequence, timeout and after the trip): started by a TH_TRIG write of the key
// (a wrong key is refused with PSLVERR); a masked domain whose devices deny every OFF attempt is
// retried after a short interval and never settles OFF. Once it has been denied and retried, its
// devices answer slowly, and at the start of its next attempt the trip timeout (read live) is
// programmed so that thermtrip_o rises while that attempt waits for its deny: the trip comes 16 x
// the timeout after the start, TH_STATUS records it by timeout and the start by TH_TRIG. The
// attempt in progress completes, its device exit requests coming while every reset domain is
// held by the thermal cause; the domain then stays ON and is never retried; a queue write after
// the trip is accepted and dropped. The checker fails on any request of a new transition after
// the trip.
class arp_test_emerg_timeout extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  function int unsigned n_deny(int unsigned d);
    int unsigned n;
    n = 0;
    for (int s = 0; s < NUM_SLOT; s++) n += env.drv.qdev[d][s].n_deny + env.drv.pdev[d][s].n_deny;
    return n;
  endfunction

  // Device exit requests after monitor cycle t in the closed record of domain d that was open at
  // that cycle
  function int unsigned exits_after(int unsigned d, longint t);
    int unsigned n;
    n = 0;
    foreach (env.mon.closed_q[i]) begin
      arp_dom_record r;
      r = env.mon.closed_q[i];
      if (r.d != d || r.t_open > t + 1 || r.t_close <= t) continue;
      foreach (r.backout_t[j]) if (r.backout_t[j] > t) n++;
    end
    return n;
  endfunction

  // An entry request of domain d at the pins in this cycle (QREQn falling, or PREQ rising with a
  // PSTATE below ON)
  function bit entry_now(int unsigned d);
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (env.mon.slot_entry_ev(d, s)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task pdt_body();
    int unsigned        d;
    int unsigned        n;
    int unsigned        to;
    int unsigned        rival;
    int unsigned        slow;
    int unsigned        deny_trip;
    int unsigned        deny_done;
    longint             t_entry;
    longint             t_trip;
    bit                 rst_held;
    logic        [31:0] v;
    d     = 2 * NUM_DVFS < NUM_PD ? 2 * NUM_DVFS : NUM_PD - 1;
    rival = 4;
    slow  = 300;
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10);
    req(d, 3);
    settle("masked domain ON");
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_MASK), 32'(1 << d));
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_TIMING), {16'(rival), 16'd0});
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[d][s].deny_pct = 100;
      env.drv.pdev[d][s].deny_pct = 100;
    end
    // A wrong key: PSLVERR, no emergency
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_TRIG), 32'h5AFE_0001, 1'b1);
    env.wait_cycles(100);
    check(env.pmu_vif.thermtrip === 1'b0, "wrong TH_TRIG key started the emergency");
    chk.urd(chk.regs.th_addr(arp_pdt_regs::TH_STATUS), v);
    check(v[9:8] == 2'd0, $sformatf("TH_STATUS 0x%08h after a wrong key", v));
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_TRIG), arp_pdt_regs::TH_TRIG_KEY);
    chk.therm.start_emergency(1'b1);
    // Denied and retried (no trip timeout yet)
    n = 0;
    while (n_deny(
        d
    ) < 3 && n < 4000) begin
      env.wait_cycles(1);
      n++;
    end
    check(n_deny(d) >= 3, $sformatf("PD%0d: %0d denied attempts in the emergency", d, n_deny(d)));
    // Slow devices, then the next attempt's entry: the trip timeout is set to end about 40 cycles
    // later, while that attempt waits for its deny
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[d][s].lat_min = slow;
      env.drv.qdev[d][s].lat_max = slow;
      env.drv.pdev[d][s].lat_min = slow;
      env.drv.pdev[d][s].lat_max = slow;
    end
    // (An entry in these two cycles may have been answered at the old latency)
    env.wait_cycles(2);
    n = 0;
    while (!entry_now(
        d
    ) && n < 4 * slow) begin
      env.wait_cycles(1);
      n++;
    end
    check(entry_now(d), $sformatf("PD%0d: no new attempt within %0d cycles", d, 4 * slow));
    t_entry = chk.t;
    to      = int'((t_entry - chk.therm.t_start + 40) / 16) + 1;
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_TIMING), {16'(rival), 16'(to)});
    n = 0;
    while (env.pmu_vif.thermtrip !== 1'b1 && n < 2 * slow) begin
      env.wait_cycles(1);
      n++;
    end
    t_trip    = chk.t;
    deny_trip = n_deny(d);
    check(env.pmu_vif.thermtrip === 1'b1, "thermtrip_o did not rise");
    check(t_trip - chk.therm.t_start >= 16 * to - 20 && t_trip - chk.therm.t_start <= 16 * to + 20,
          $sformatf(
          "trip %0d cycles after the start, expected 16 x %0d = %0d",
          t_trip - chk.therm.t_start,
          to,
          16 * to
          ));
    check(t_trip - t_entry < slow, "the trip came after the deny of the attempt (test error)");
    env.wait_cycles(2);
    check(chk.frz.at_trip[d], $sformatf("no attempt of PD%0d in progress at the trip", d));
    // The attempt in progress completes: deny, then its device exits, every reset domain held
    n        = 0;
    rst_held = 1'b1;
    while (chk.frz.t_settled[d] < 0 && n < 8 * slow) begin
      env.wait_cycles(1);
      n++;
      if (env.pmu_vif.rst_n !== '0) rst_held = 1'b0;
    end
    check(chk.frz.t_settled[d] >= 0, $sformatf(
          "PD%0d: the attempt in progress at the trip did not complete in %0d cycles", d, n));
    check(rst_held, $sformatf("reset domains not all held after the trip: %b", env.pmu_vif.rst_n));
    check(n_deny(d) > deny_trip, $sformatf("PD%0d: the attempt in progress was not denied", d));
    check(exits_after(d, env.sb.trip_t) > 0, $sformatf(
          "PD%0d: no device exit after the trip (the rollback of the attempt in progress)", d));
    check(env.pmu_vif.lgcpwrn[d] === 1'b0 && env.pmu_vif.iso_en[d] === 1'b0, $sformatf(
          "PD%0d: not ON after the attempt in progress at the trip", d));
    // No retry: many retry intervals later the domain has seen no further entry, and stays ON
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[d][s].lat_min = 2;
      env.drv.qdev[d][s].lat_max = 6;
      env.drv.pdev[d][s].lat_min = 2;
      env.drv.pdev[d][s].lat_max = 6;
    end
    deny_done = n_deny(d);
    env.wait_cycles(100 * rival + 400);
    check(n_deny(d) == deny_done, $sformatf(
          "PD%0d: %0d denies after the attempt in progress at the trip (retried while frozen)",
          d,
          n_deny(
              d
          ) - deny_done
          ));
    check(chk.frz.settled(d) && env.pmu_vif.lgcpwrn[d] === 1'b0, $sformatf(
          "PD%0d: the masked domain still ON at the trip by timeout did not stay ON", d));
    check(env.mon.settled[d] == 3 && env.mon.rec[d] == null, $sformatf(
          "PD%0d: the pin monitor does not see it settled ON after the trip", d));
    // A queue write after the trip is accepted and dropped
    trip_queue_write(0, 0, "unmasked domain 0 requested OFF after the trip");
    trip_queue_write(d, 0, "masked domain requested OFF after the trip");
    settle("after the trip");
    chk.check_regs("tripped by timeout", 1'b0);
    $display("PDT FREEZE %s: %0d cycles checked after the trip, in progress at the trip:%s", name,
             chk.frz.n_checked, chk.frz.at_trip_text());
  endtask
endclass
