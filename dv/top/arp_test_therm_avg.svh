// Thermal averaging against the model for several k (specification: thermal manager, sampling
// and averaging): every enabled sensor is sampled at the period through its handshake; 2^k
// samples with noise are accumulated and shifted right by k; each average in TS_STATUS equals
// the model's, computed from the samples seen on the data pins at each acknowledge. A change of
// k restarts the accumulation; a disabled sensor stops sampling and clears its status.
class arp_test_therm_avg extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned ks[$];
    ks = '{0, 1, 3, 5, 7};
    therm_setup(8'h00, 0, 60, 400, 400);
    foreach (env.drv.ts[s]) begin
      env.drv.ts[s].noise = 12 + 3 * s;
      env.drv.ts[s].set_temp(300 + 37 * s);
    end
    foreach (ks[i]) begin
      // Disabled while k changes, then enabled: averages from a fresh accumulation
      th_ctrl(8'h00, ks[i]);
      env.wait_cycles(100);
      for (int s = 0; s < NUM_SENSOR; s++) check_ts(s, $sformatf("k=%0d disabled", ks[i]));
      th_ctrl(all_sensors(), ks[i]);
      for (int n = 0; n < 3; n++) begin
        wait_avgs(0, 1, 70 * (1 << ks[i]) + 200, $sformatf("k=%0d", ks[i]));
        env.wait_cycles(8);
        for (int s = 0; s < NUM_SENSOR; s++) check_ts(s, $sformatf("k=%0d average %0d", ks[i], n));
      end
    end
    // A change of k while enabled restarts the accumulation (written between two samples)
    th_ctrl(all_sensors(), 2);
    wait_avgs(0, 1, 2000, "k=2");
    env.wait_cycles(20);
    th_ctrl(all_sensors(), 1);
    wait_avgs(0, 2, 2000, "k=1 after a change");
    env.wait_cycles(8);
    for (int s = 0; s < NUM_SENSOR; s++) check_ts(s, "after a change of k");
    // Period 0: back to back
    th_period(0, 400);
    wait_avgs(0, 4, 2000, "period 0");
    th_ctrl(8'h00, 1);
    env.wait_cycles(100);
    chk.check_regs("disabled");
  endtask
endclass
