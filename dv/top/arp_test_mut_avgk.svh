// Change of the averaging k with a partial accumulation (specification: thermal manager,
// averaging: "a write that changes k restarts the accumulation"): with k = 3 the TH_CTRL write
// that sets k = 1 lands between two samples while the accumulation already holds some; the
// partial sum and count are dropped, so the next average is that of the next two samples. Every
// sensor's TS_STATUS is compared with the thermal reference model after the first averages of
// the new k, and again after a change from k = 1 to k = 0 with one sample held.
class arp_test_mut_avgk extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    // Period 60: the write, about 1.5 periods after an average, falls between two samples
    therm_setup(8'h00, 0, 60, 400, 400);
    foreach (env.drv.ts[s]) begin
      env.drv.ts[s].noise = 10 + 3 * s;
      env.drv.ts[s].set_temp(320 + 41 * s);
    end
    th_ctrl(all_sensors(), 3);
    wait_avgs(0, 1, 70 * 8 + 200, "k=3");
    env.wait_cycles(85);
    th_ctrl(all_sensors(), 1);
    wait_avgs(0, 2, 2000, "k=1 after a change with a partial accumulation");
    env.wait_cycles(8);
    for (int s = 0; s < NUM_SENSOR; s++) check_ts(s, "k=1 after a change with samples held");
    // k = 1 to k = 0 with one sample of the pair held
    wait_avgs(0, 1, 2000, "k=1");
    env.wait_cycles(85);
    th_ctrl(all_sensors(), 0);
    wait_avgs(0, 3, 2000, "k=0 after a change with a partial accumulation");
    env.wait_cycles(8);
    for (int s = 0; s < NUM_SENSOR; s++) check_ts(s, "k=0 after a change with a sample held");
    th_ctrl(8'h00, 0);
    env.wait_cycles(100);
    chk.check_regs("disabled");
  endtask
endclass
