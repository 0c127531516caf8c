// Clock monitor frequency error with and without the fallback (specification: clock frequency
// monitors, interaction with the PLL manager; PLL manager, LOCKED, FB_ENTER): up to six clocks
// outside the DVFS domains on PLL NUM_PLL - 1 at ratio 2, their domains ON, the PLL locked, its
// monitor with window 256 at the nominal limits.
// - FB_EN clear, RUN 2: the PLL 8 % slow with its lock shown: a range fault every second window,
//   reported only: CM_EVT, the pending bit of source 24, no lock loss (the PLL is not restarted,
//   its loss count stays 0), the clocks run on at the PLL's wrong period (the clock check's
//   expectation is the PLL model's period).
// - FB_EN set, RUN 1, the error again (a relock finds a good clock): the fault is taken as a lock
//   loss: the loss count plus one, PLL_EVT's loss bit and IRQ_PLL, judged low and the fallback
//   requested in the cycle after the pulse (the model), every clock on the reference clock during
//   the relock, the PLL restarted once with its setting, the clocks back on it, and the monitor
//   judging again with no fault.
// - The same error not cured by the relock: a loss at each relock, the count one per loss (three
//   taken), then FB_EN clear: the PLL stays locked at its wrong frequency until the error ends.
// The clock checks and the runt monitors run throughout.
class arp_test_clkmon_fb extends arp_test_clkmon_base;
  localparam int unsigned W = 256;
  localparam int unsigned NCLK = 6;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task cm_body();
    int unsigned fc [$];
    int unsigned cs [$];
    int unsigned p;
    int unsigned ps;
    int unsigned f0;
    int unsigned e0;
    int unsigned l0;
    int unsigned r0;
    p  = NUM_PLL - 1;
    ps = err_period(p, 1.08);
    free_clocks(fc);
    // Clocks of different domains first
    foreach (fc[i]) if (cs.size() < NCLK) cs.push_back(fc[i]);
    env.wr(REG_ACK_TIMEOUT, 32'd400);
    pll_timing(1024, 4, 2, 5);
    env.drv.pll[p].lock_min = 150;
    env.drv.pll[p].lock_max = 200;
    foreach (cs[i]) begin
      clk_set(cs[i], 1 + p, 1);
      if (env.model.last_target(clk_pd(cs[i])) != 3) req(clk_pd(cs[i]), 3);
    end
    settle("clock domains ON");
    pll_start(p, 8'h55, "start");
    clocks_at(cs, 2 * nom_ps(p) / 1000.0, "locked");
    // Fallback disabled: reported only
    cm_nominal(p, W, 2, 1'b0);
    wait_dec(p, 5, "nominal");
    pll_freq_err(p, ps);
    clocks_at(cs, 2 * ps / 1000.0, "frequency error, fallback disabled");
    wait_fault(p, 1'b0, 6, "fallback disabled");
    f0 = cm.n_range[p];
    wait_dec(p, 4, "fallback disabled, four more windows");
    check(cm.n_range[p] - f0 == 2, $sformatf(
          "RUN 2: %0d range faults in four windows out of range, expected 2", cm.n_range[p] - f0));
    check(env.drv.pll[p].n_enable == 1 && cm.n_loss[p] == 0 && chk.pll.n_loss[p] == 0,
          "a lock loss with FB_EN clear");
    cm_check(p, arp_cm_model::O_EVT, "fallback disabled");
    cm_check(p, arp_cm_model::O_STATUS, "fallback disabled");
    check_irq("fallback disabled");
    chk.check_regs("fallback disabled");
    // Fallback enabled: the fault is a lock loss
    pll_freq_err(p, 0);
    clocks_at(cs, 2 * nom_ps(p) / 1000.0, "nominal again");
    wait_dec(p, 3, "nominal again");
    cm_wr(p, arp_cm_model::O_EVT, 32'h3);
    env.drv.pll[p].cure_at_enable = 1'b1;
    cm_wr(p, arp_cm_model::O_CTRL, cm_ctrl(1'b1, 1'b1, 1));
    wait_dec(p, 2, "fallback enabled");
    e0 = env.drv.pll[p].n_enable;
    l0 = chk.pll.n_loss[p];
    f0 = cm.n_range[p];
    pll_freq_err(p, ps);
    wait_fault(p, 1'b0, 4, "fallback enabled");
    check(cm.n_loss[p] == 1, $sformatf("%0d faults taken as a lock loss, expected 1", cm.n_loss[p]
          ));
    clocks_at(cs, 2 * REF_PERIOD_PS / 1000.0, "fallback to the reference clock");
    wait_pll(p, arp_pll_ref::P_LOCKED, 4000, "relock after the monitor's fault");
    clocks_at(cs, 2 * nom_ps(p) / 1000.0, "after the relock");
    check(
        env.drv.pll[p].n_enable == e0 + 1, $sformatf(
        "PLL %0d enabled %0d times after the fault, expected once", p, env.drv.pll[p].n_enable - e0
        ));
    check(chk.pll.n_loss[p] == l0 + 1, "the PLL model did not take the fault as a loss");
    r0 = cm.n_rule[p][4];
    wait_dec(p, 5, "judging after the relock");
    check(cm.n_range[p] == f0 + 1, $sformatf(
          "%0d range faults after the relock onto a good clock", cm.n_range[p] - f0 - 1));
    check(cm.n_rule[p][4] > r0, "no window judged after the relock");
    cm_check(p, arp_cm_model::O_EVT, "after the relock");
    check_irq("after the relock");
    chk.check_regs("after the relock");
    // An error that the relock does not cure: a loss at every relock, the count one per loss
    env.drv.pll[p].cure_at_enable = 1'b0;
    l0                            = chk.pll.loss_cnt[p];
    e0                            = env.drv.pll[p].n_enable;
    r0                            = cm.n_loss[p];
    pll_freq_err(p, ps);
    for (int i = 0; i < 3; i++) begin
      string w;
      w = $sformatf("persistent error, loss %0d", i);
      `ARP_WAIT_UNTIL(cm.n_loss[p] > r0 + i, 8 * (W + 4) + 2000, w)
    end
    cm_wr(p, arp_cm_model::O_CTRL, cm_ctrl(1'b1, 1'b0, 1));
    wait_pll(p, arp_pll_ref::P_LOCKED, 4000, "persistent error, fallback disabled");
    check(chk.pll.loss_cnt[p] == l0 + 3 && env.drv.pll[p].n_enable == e0 + 3, $sformatf(
          "persistent error: loss count +%0d and %0d enables after three faults, expected 3 and 3",
          chk.pll.loss_cnt[p] - l0,
          env.drv.pll[p].n_enable - e0
          ));
    pll_freq_err(p, 0);
    clocks_at(cs, 2 * nom_ps(p) / 1000.0, "persistent error ended");
    wait_dec(p, 4, "persistent error ended");
    chk.check_regs("persistent error ended");
    cm_disable(p);
  endtask
endclass
