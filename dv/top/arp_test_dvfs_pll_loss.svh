// A lock loss of a DVFS domain's PLL during a DVFS relock (specification: PLL manager, LOCKED,
// FB_EXIT and the monitoring from FB_EXIT on; DVFS controller, frequency step): DVFS domain 0
// moves between point 0 (setting A, the larger ratio) and point 1 (setting B), each move a relock
// (relock then divider going up, divider then relock going down). In each move the PLL model's
// lock is dropped at an offset from the relock's lock rise at the pin:
// - before the lock rises (a longer lock wait): no loss, one enable;
// - 0 to 60 cycles after it, for the filter length: covering the clocks' move back onto the PLL
//   (FB_EXIT, where a loss is held and taken at the first LOCKED cycle) and LOCKED: the relock
//   is answered (the DVFS step completes at its target), then the loss: fallback, a second
//   enable at the same (new) setting, relock, the loss counted once;
// - one cycle shorter than the filter: no loss.
// Then a loss taken while the DVFS step's divider goes first (before its relock request): the
// loss relock at the old setting comes first, then the DVFS relock at the new one. Each move ends
// with the domain settled at its target on the PLL at the target's setting, every clock of the
// domain at the point's ratio (the clock check), and the status, loss count and events against
// the models.
class arp_test_dvfs_pll_loss extends arp_pdt_base;
  localparam logic [7:0] SET_A = 8'h10;
  localparam logic [7:0] SET_B = 8'h20;
  localparam int unsigned FILTER = 3;
  localparam int unsigned LOCK_T = 40;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  // One move of domain k to point i with the lock dropped for len cycles at offset off from the
  // relock's lock rise (negative: before it, from the enable's rise); exp_loss: the
  // specification's outcome
  task move(int unsigned k, int unsigned i, int off, int unsigned len, bit exp_loss, string what);
    int unsigned p;
    int unsigned n_en0;
    int unsigned l0;
    int unsigned n;
    p     = dvfs_pll(k);
    n_en0 = env.drv.pll[p].n_enable;
    l0    = chk.pll.n_loss[p];
    dvfs_req(k, i);
    // The relock's enable rise
    n = 0;
    while (env.drv.pll[p].n_enable == n_en0 && n < 4000) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.drv.pll[p].n_enable > n_en0, $sformatf("%s: no relock", what));
    if (off < 0) begin
      // Dropped before the lock comes: the lock rises len cycles late
      env.wait_cycles(LOCK_T + off);
      env.drv.pll[p].lose_lock(len);
    end else begin
      n = 0;
      while (env.pmu_vif.pll_lock[p] !== 1'b1 && n < 1000) begin
        env.wait_cycles(1);
        n++;
      end
      check(env.pmu_vif.pll_lock[p] === 1'b1, $sformatf("%s: no lock in the relock", what));
      if (off > 0) env.wait_cycles(off);
      env.drv.pll[p].lose_lock(len);
    end
    wait_dvfs(k, 8000, what);
    wait_pll(p, arp_pll_ref::P_LOCKED, 4000, what);
    check(chk.dvfs.at_target(k) && chk.dvfs.freq[k] == i, $sformatf(
          "%s: domain not at point %0d (model)", what, i));
    check(env.drv.pll[p].n_enable - n_en0 == (exp_loss ? 2 : 1), $sformatf(
          "%s: %0d enables, expected %0d", what, env.drv.pll[p].n_enable - n_en0, exp_loss ? 2 : 1
          ));
    check(chk.pll.n_loss[p] - l0 == (exp_loss ? 1 : 0), $sformatf(
          "%s: model counts %0d losses, expected %0d (test error)",
          what,
          chk.pll.n_loss[p] - l0,
          exp_loss ? 1 : 0
          ));
    check(env.pmu_vif.pll_cfg[p] == ((i % 2 == 1) ? SET_B : SET_A), $sformatf(
          "%s: PLL setting 0x%02h on the pins", what, env.pmu_vif.pll_cfg[p]));
    wait_dvfs_clocks(k, i, what);
    chk.check_regs(what);
  endtask

  task pdt_body();
    int unsigned k;
    int unsigned p;
    int unsigned i;
    int unsigned n_en0;
    int unsigned l0;
    int unsigned n;
    int          offs  [$];
    k = 0;
    p = dvfs_pll(k);
    env.wr(REG_ACK_TIMEOUT, 32'd400);
    pll_timing(1024, 4, 2, FILTER);
    env.drv.pll[p].lock_min = LOCK_T;
    env.drv.pll[p].lock_max = LOCK_T;
    dvfs_setup(k, SET_A);
    for (int j = 0; j < NUM_OPP; j++) begin
      opp(k, j, 8'(8'h40 + 8 * j), (j % 2 == 1) ? SET_B : SET_A, NUM_OPP - 1 - j);
    end
    dvfs_go(k, 0, "point 0");
    void'(steps(k));
    // A loss before the lock comes is no loss
    i = 1;
    move(k, i, -5, 10, 1'b0, "drop in the lock wait");
    // Losses of the filter length from the lock's rise on
    offs = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 15, 20, 25, 30, 40, 60};
    foreach (offs[j]) begin
      i = 1 - i;
      move(k, i, offs[j], FILTER, 1'b1, $sformatf(
           "to point %0d, loss %0d cycles after the relock's lock", i, offs[j]));
    end
    // A pulse one cycle shorter than the filter
    i = 1 - i;
    move(k, i, 5, FILTER - 1, 1'b0, "short pulse after the relock's lock");
    // A loss taken while the divider goes first: the loss relock (old setting) is served before
    // the DVFS relock (new setting)
    if (i != 1) begin
      i = 1;
      dvfs_go(k, i, "to point 1");
    end
    i     = 0;
    n_en0 = env.drv.pll[p].n_enable;
    l0    = chk.pll.n_loss[p];
    n     = arp_pdt_probe_pkg::n_div_req[k];
    dvfs_req(k, i);
    while (arp_pdt_probe_pkg::n_div_req[k] == n && env.drv.pll[p].n_enable == n_en0) begin
      env.wait_cycles(1);
    end
    check(env.drv.pll[p].n_enable == n_en0, "the relock came before the divider (test error)");
    env.drv.pll[p].lose_lock(FILTER);
    wait_dvfs(k, 8000, "loss during the divider");
    wait_pll(p, arp_pll_ref::P_LOCKED, 4000, "loss during the divider");
    check(env.drv.pll[p].n_enable - n_en0 == 2, $sformatf(
          "loss during the divider: %0d enables, expected 2 (the loss relock, then the DVFS's)",
          env.drv.pll[p].n_enable - n_en0
          ));
    check(chk.pll.n_loss[p] - l0 == 1,
          "loss during the divider: model counts no loss (test error)");
    check(env.pmu_vif.pll_cfg[p] == SET_A, $sformatf(
          "loss during the divider: PLL setting 0x%02h on the pins", env.pmu_vif.pll_cfg[p]));
    wait_dvfs_clocks(k, i, "loss during the divider");
    chk.check_regs("loss during the divider");
    $display("PDT PLL LOSS %s: %0d losses of PLL %0d during DVFS relocks", name, chk.pll.n_loss[p],
             p);
    pll_cmd_clear_loss(p);
    pll_evt_clear(32'h00FF_FFFF);
    dvfs_evt_clear(k, 2'b11);
  endtask
endclass
