// Sensor timeout (specification: thermal manager, sampling; caps): a sensor that does not answer
// within the timeout is marked failed (event, status) and counts as hot for the caps of its
// DVFS domains; its request is held, never withdrawn, and a late sample is used, but the failed
// flag stays until software disables the sensor, which clears it.
class arp_test_therm_timeout extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned s;
    int unsigned n;
    s = NUM_SENSOR - 1;
    dvfs_setup(0, 8'h10);
    therm_setup(8'h00, 0, 50, 120, 300);
    th_map(32'(1 << (4 * s)));
    th_cap(0, NUM_OPP - 2, 1);
    th_ctrl(8'(1 << s), 0);
    dvfs_go(0, NUM_OPP - 1, "top point");
    // The sensor stops answering
    env.drv.ts[s].never_ack = 1'b1;
    n                       = 0;
    while (!chk.therm.failed[s] && n < 2000) begin
      env.wait_cycles(1);
      n++;
    end
    check(chk.therm.failed[s], "model did not mark the sensor failed (test error)");
    env.wait_cycles(20);
    check(env.pmu_vif.ts_req[s] === 1'b1, "request withdrawn after the timeout");
    wait_dvfs(0, 8000, "failed sensor caps as hot");
    check(chk.dvfs.freq[0] == 1, $sformatf(
          "failed sensor: DVFS 0 at point %0d, expected the hot cap 1", chk.dvfs.freq[0]));
    chk.check_regs("sensor failed");
    // A late answer: the sample is used, the flag stays
    env.drv.ts[s].recover();
    wait_avgs(s, 2, 1000, "late samples");
    env.wait_cycles(10);
    check_ts(s, "after the late sample");
    chk.check_regs("late sample");
    // Disabled: failed, level and average clear; the cap goes
    th_ctrl(8'h00, 0);
    env.wait_cycles(100);
    check_ts(s, "disabled");
    wait_dvfs(0, 8000, "cap released");
    check(chk.dvfs.freq[0] == NUM_OPP - 1, "cap not released after the disable");
    chk.check_regs("disabled");
  endtask
endclass
