// Bridge test: every bridge is running only while all the domains it joins are ON, and is
// quiesced before either of its domains leaves ON (the scoreboard checks this every cycle at the
// pins); it stays quiescent while any of its domains is below ON and exits when the last one
// returns to ON.
class arp_test_bridge extends arp_test_base;
  function new(arp_env env);
    super.new(env, "bridge");
  endfunction

  task check_bridges(string when);
    for (int b = 0; b < NUM_BRIDGE; b++) begin
      bit all_on;
      all_on = 1'b1;
      for (int d = 0; d < NUM_PD; d++) if (bridge_pd(b) [d] && !env.mon.pin_on(d)) all_on = 1'b0;
      if (all_on) begin
        check(env.pmu_vif.brg_qreqn[b] === 1'b1 && env.pmu_vif.brg_qacceptn[b] === 1'b1, $sformatf(
              "%s: bridge %0d not running with all its domains ON", when, b));
      end else begin
        check(env.pmu_vif.brg_qreqn[b] === 1'b0 && env.pmu_vif.brg_qacceptn[b] === 1'b0, $sformatf(
              "%s: bridge %0d not quiescent with one of its domains below ON", when, b));
      end
    end
  endtask

  task body();
    setup_default();
    env.drv.set_brg_behaviour(0, 0, 6);
    for (int d = 0; d < NUM_PD; d++) req(d, 3);
    settle("all ON");
    check_bridges("all ON");
    for (int b = 0; b < NUM_BRIDGE; b++) begin
      int ds[$];
      for (int d = 0; d < NUM_PD; d++) if (bridge_pd(b) [d]) ds.push_back(d);
      // Each domain of the bridge in turn leaves ON and comes back
      foreach (ds[i]) begin
        req(ds[i], 0);
        settle($sformatf("bridge %0d: PD%0d OFF", b, ds[i]));
        check_bridges($sformatf("bridge %0d with PD%0d OFF", b, ds[i]));
        req(ds[i], 3);
        settle($sformatf("bridge %0d: PD%0d ON", b, ds[i]));
        check_bridges($sformatf("bridge %0d with PD%0d back ON", b, ds[i]));
      end
      // Both leave together, then return one at a time
      foreach (ds[i]) req(ds[i], 0);
      settle($sformatf("bridge %0d: all its domains OFF", b));
      check_bridges($sformatf("bridge %0d all OFF", b));
      foreach (ds[i]) begin
        req(ds[i], 3);
        settle($sformatf("bridge %0d: PD%0d ON", b, ds[i]));
        check_bridges($sformatf("bridge %0d return of PD%0d", b, ds[i]));
      end
    end
  endtask
endclass
