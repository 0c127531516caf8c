// PLL power-up and lock (specification: PLL manager; integration, PLL): every PLL starts OFF with
// its clocks on the reference clock; a software enable drives the setting, raises the enable
// after the minimum off time and locks after a random lock time; the clocks that select the PLL
// move from the reference clock to the PLL; a software disable returns them to the reference
// clock and the PLL to OFF. Every clock outside the DVFS domains selects a PLL and is checked at
// each step by the clock check. The PLL model checks the pins, status and events come from the
// model.
class arp_test_pll_lock extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned fc[      $];
    int unsigned pc[NUM_PLL];
    free_clocks(fc);
    pll_timing(1024, 8, 2, 4);
    // Every clock outside the DVFS domains on a PLL (PLL i mod NUM_PLL for the i-th), at ratio 2,
    // its domain ON; pc[p] is the first clock on PLL p
    check(fc.size() >= NUM_PLL, $sformatf(
          "%0d clocks outside the DVFS domains for %0d PLLs (test error)", fc.size(), NUM_PLL));
    for (int p = 0; p < NUM_PLL; p++) pc[p] = fc[p%fc.size()];
    foreach (fc[i]) begin
      clk_set(fc[i], 1 + i % NUM_PLL, 1);
      if (env.model.last_target(clk_pd(fc[i])) != 3) req(clk_pd(fc[i]), 3);
    end
    settle("clock domains ON");
    for (int p = 0; p < NUM_PLL; p++) begin
      // Before the PLL runs, a clock that selects it runs on the reference clock
      if (fc.size() >= NUM_PLL || p < fc.size()) begin
        check_period(pc[p], 2 * REF_PERIOD_PS / 1000.0, 3, $sformatf("PLL %0d off", p));
      end
    end
    foreach (fc[i]) wait_clk_checked(fc[i], 2 * REF_PERIOD_PS / 1000.0, 2, 400, "PLLs off");
    chk.check_regs("after reset");
    for (int p = 0; p < NUM_PLL; p++) begin
      env.drv.pll[p].lock_min = 5 + 10 * p;
      env.drv.pll[p].lock_max = 60 + 20 * p;
      pll_ctrl(p, 1'b1, 8'(8'h21 + 8'h11 * p));
    end
    for (int p = 0; p < NUM_PLL; p++) begin
      wait_pll(p, arp_pll_ref::P_LOCKED, 4000, "power-up");
    end
    for (int p = 0; p < NUM_PLL; p++) begin
      if (fc.size() >= NUM_PLL || p < fc.size()) begin
        wait_period(pc[p], 2 * src_period_ps(1 + p) / 1000.0, 400, $sformatf("PLL %0d locked", p));
      end
    end
    foreach (fc[i]) begin
      wait_clk_checked(fc[i], 2 * src_period_ps(1 + i % NUM_PLL) / 1000.0, 2, 400,
                       "every PLL locked");
    end
    chk.check_regs("every PLL locked");
    // The same setting again while locked: completed at once, no relock
    pll_ctrl(0, 1'b1, 8'h21);
    env.wait_cycles(200);
    check(env.drv.pll[0].n_enable == 1, "a write of the setting in use restarted PLL 0");
    // Disable every other PLL: clocks back on the reference clock, PLL OFF
    for (int p = 0; p < NUM_PLL; p += 2) pll_ctrl(p, 1'b0, 8'h00);
    for (int p = 0; p < NUM_PLL; p += 2) wait_pll(p, arp_pll_ref::P_OFF, 4000, "disable");
    for (int p = 0; p < NUM_PLL; p += 2) begin
      if (fc.size() >= NUM_PLL || p < fc.size()) begin
        wait_period(pc[p], 2 * REF_PERIOD_PS / 1000.0, 400, $sformatf("PLL %0d disabled", p));
      end
    end
    foreach (fc[i]) begin
      wait_clk_checked(fc[i], 2 * ((i % NUM_PLL) % 2 == 0 ? REF_PERIOD_PS : src_period_ps(
                       1 + i % NUM_PLL)) / 1000.0, 2, 400, "every other PLL disabled");
    end
    pll_evt_clear(32'h00FF_FFFF);
    chk.check_regs("after disable");
  endtask
endclass
