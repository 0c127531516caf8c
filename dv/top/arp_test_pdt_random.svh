// Random DVFS requests, PLL events, temperature traces and power traffic together on a fixed
// seed, against the reference models (specification: PLL manager, DVFS controller, thermal
// manager): DVFS requests on every domain at random times (coalescing included), lock losses of
// random length on the PLLs that no DVFS domain uses (with clocks on them), sensor temperatures
// ramping with noise through warm and hot (caps on the mapped DVFS domains; critical is out of
// reach), and ON / OFF requests of the power domains outside the DVFS domains. Every step, cap,
// relock and event is checked by the models as it happens and the registers at the end.
class arp_test_pdt_random extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned fc            [$];
    int unsigned n_iter;
    int unsigned first_free_pd;
    first_free_pd = 2 * NUM_DVFS;
    free_clocks(fc);
    env.wr(REG_ACK_TIMEOUT, 32'd400);
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10, $urandom_range(12, 0), 3000, 1, 40);
    pll_timing(1024, 4, 2, 3);
    // Clocks outside the DVFS domains on the free PLLs, at ratio 2
    for (int p = NUM_DVFS; p < NUM_PLL; p++) begin
      int unsigned c;
      c = fc[(p-NUM_DVFS)%fc.size()];
      clk_set(c, 1 + p, 1);
      env.drv.pll[p].lock_min = 10;
      env.drv.pll[p].lock_max = 120;
      pll_start(p, 8'(p * 16 + 3), "free PLL");
    end
    therm_setup(all_sensors(), 1, 64, 400, 400, 500, 600, 1000);
    for (int s = 0; s < NUM_SENSOR; s++) env.drv.ts[s].noise = 8;
    n_iter = 60;
    for (int it = 0; it < n_iter; it++) begin
      int unsigned what;
      what = $urandom_range(9, 0);
      if (what < 4) begin
        dvfs_req($urandom_range(NUM_DVFS - 1, 0), $urandom_range(NUM_OPP - 1, 0));
      end else if (what < 6) begin
        int unsigned s;
        s = $urandom_range(NUM_SENSOR - 1, 0);
        env.drv.ts[s].ramp($urandom_range(640, 380), $urandom_range(20, 2));
      end else if (what < 8 && NUM_PLL > NUM_DVFS) begin
        int unsigned p;
        p = $urandom_range(NUM_PLL - 1, NUM_DVFS);
        if (chk.pll.st[p] == arp_pll_ref::P_LOCKED) env.drv.pll[p].lose_lock($urandom_range(8, 1));
      end else if (first_free_pd < NUM_PD) begin
        req($urandom_range(NUM_PD - 1, first_free_pd), $urandom_range(1, 0) ? 3 : 0);
      end
      env.wait_cycles($urandom_range(400, 20));
    end
    // Calm down: temperatures steady, every unit settled
    for (int s = 0; s < NUM_SENSOR; s++) env.drv.ts[s].noise = 0;
    settle("power traffic");
    for (int p = NUM_DVFS; p < NUM_PLL; p++) wait_pll(p, arp_pll_ref::P_LOCKED, 4000, "free PLL");
    for (int k = 0; k < NUM_DVFS; k++) wait_dvfs(k, 10000, "end of traffic");
    th_ctrl(8'h00, 1);
    env.wait_cycles(200);
    for (int k = 0; k < NUM_DVFS; k++) wait_dvfs(k, 10000, "sensors off");
    $display("PDT RANDOM %s: DVFS steps %0d, PLL losses %0d, averages %0d", CFG_NAME,
             chk.dvfs.n_steps[0], chk.pll.n_loss[NUM_PLL-1], chk.therm.n_avg[0]);
  endtask
endclass
