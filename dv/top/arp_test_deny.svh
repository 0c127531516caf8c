// Deny test: in expander and in sequencer distributor mode, a deny at each chain position (each
// device slot, and the bridge slot) on an ON -> OFF request, with the other devices accepting
// first: the request completes DENIED, the accepted slots are backed out (in reverse order in
// sequencer mode), nothing is switched, PD_DENY and the DENIED interrupt are set and irq_o rises.
// After each deny the same request without a deny completes normally.
class arp_test_deny extends arp_test_base;
  function new(arp_env env);
    super.new(env, "deny");
  endfunction

  // Devices of d: the slot at pos denies after a longer latency, the others accept quickly.
  task arm_deny(int unsigned d, int pos);
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[d][s].force_next = (s == pos) ? 1 : 0;
      env.drv.pdev[d][s].force_next = (s == pos) ? 1 : 0;
      env.drv.qdev[d][s].lat_min    = (s == pos) ? 6 : 0;
      env.drv.qdev[d][s].lat_max    = (s == pos) ? 6 : 1;
      env.drv.pdev[d][s].lat_min    = (s == pos) ? 6 : 0;
      env.drv.pdev[d][s].lat_max    = (s == pos) ? 6 : 1;
    end
  endtask

  task clear_events();
    env.wr(REG_PD_DENY, 32'hFFFF_FFFF);
    env.wr(REG_PD_DONE, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, IRQ_ALL);
  endtask

  task one_deny(int unsigned d, int pos, bit bridge);
    int n0;
    n0 = env.sb.n_deny_records;
    if (bridge) begin
      env.drv.brg[env.mon.dom_brgs[d][0]].force_next = 1;
      env.drv.brg[env.mon.dom_brgs[d][0]].lat_min    = 6;
      env.drv.brg[env.mon.dom_brgs[d][0]].lat_max    = 6;
    end else begin
      arm_deny(d, pos);
    end
    req(d, 0);
    settle($sformatf("PD%0d deny at position %0d", d, pos));
    check(env.sb.n_deny_records == n0 + 1, $sformatf(
          "PD%0d: no denied transition seen (position %0d)", d, pos));
    check(env.pmu_vif.irq === 1'b1, $sformatf("PD%0d: irq_o low after a deny", d));
    env.check_status();
    clear_events();
    env.wait_cycles(10);
    check(env.pmu_vif.irq === 1'b0, "irq_o still high after clearing IRQ_RAW");
    env.drv.set_dev_behaviour(0, 0, 3);
    env.drv.set_brg_behaviour(0, 0, 2);
    foreach (env.drv.brg[b]) env.drv.brg[b].force_next = -1;
    // The same request without a deny, then back ON
    req(d, 0);
    settle($sformatf("PD%0d OFF after the deny", d));
    req(d, 3);
    settle($sformatf("PD%0d ON again", d));
  endtask

  task body();
    int doms[$];
    setup_default();
    env.wr(REG_IRQ_EN, 32'h0000_0002);  // DENIED interrupt enabled
    if (NUM_PD > 4) doms = {0, 9, 17, 23};
    else for (int d = 0; d < NUM_PD; d++) doms.push_back(d);
    for (int dm = 0; dm < 2; dm++) begin
      for (int d = 0; d < NUM_PD; d++) env.wr(env.regs.pd_addr(d, PD_CTRL), 32'(dm << 1));
      for (int d = 0; d < NUM_PD; d++) req(d, 3);
      settle("all ON");
      foreach (doms[i]) begin
        for (int pos = 0; pos < NUM_SLOT; pos++) one_deny(doms[i], pos, 1'b0);
        if (env.mon.dom_brgs[doms[i]].size() > 0) one_deny(doms[i], NUM_SLOT, 1'b1);
      end
    end
    for (int dm = 0; dm < 2; dm++) begin
      for (int p = 0; p < NUM_SLOT; p++) begin
        check(env.cov.deny_hits[dm][p] > 0, $sformatf(
              "no deny at position %0d in %s mode", p, dm ? "sequencer" : "expander"));
      end
    end
  endtask
endclass
