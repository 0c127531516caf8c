// DVFS change with a new PLL setting (specification: DVFS controller, frequency step; PLL
// manager, DVFS requests): points with two PLL settings; a frequency step between them relocks
// the domain's PLL (clocks on the reference clock meanwhile, the enable falls only after the
// fallback acknowledge, the new setting on the pins before the enable rises), with the divider
// command before the relock when the ratio grows and after it otherwise; the same setting needs
// a divider step only. Point frequencies are above the reference clock, as the specification
// requires for its frequency bound.
class arp_test_dvfs_pll extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned n0;
    k = 0;
    dvfs_setup(k, 8'hA0);
    // Ratios 2, 2, 1, 1 on settings A0, B0, A0, B0 (PLL 0 at 625 MHz: 312.5 and 625 MHz, both
    // above the 250 MHz reference clock); the remaining points repeat the last one
    for (int i = 0; i < NUM_OPP; i++) begin
      int unsigned j;
      j = (i < 4) ? i : 3;
      opp(k, i, 8'(8'h40 + 8 * i), (j % 2 == 0) ? 8'hA0 : 8'hB0, (j < 2) ? 1 : 0);
    end
    n0 = env.drv.pll[dvfs_pll(k)].n_enable;
    // 0 -> 1: same ratio, new setting: relock only
    dvfs_go(k, 1, "to point 1 (relock)");
    check(env.drv.pll[dvfs_pll(k)].n_enable == n0 + 1, "no relock from point 0 to point 1");
    check(env.pmu_vif.pll_cfg[dvfs_pll(k)] == 8'hB0, "PLL setting of point 1 not in use");
    // 1 -> 2: ratio 2 -> 1 (faster, divider after the relock), setting B0 -> A0
    dvfs_go(k, 2, "to point 2 (relock, then divider)");
    check(env.drv.pll[dvfs_pll(k)].n_enable == n0 + 2, "no relock from point 1 to point 2");
    // 2 -> 0: ratio 1 -> 2 (slower, divider first), same setting A0: divider only
    dvfs_go(k, 0, "to point 0 (divider only)");
    check(env.drv.pll[dvfs_pll(k)].n_enable == n0 + 2, "a relock for the same setting");
    // 0 -> 3 and 3 -> 0: each a relock and a divider change
    dvfs_go(k, 3, "to point 3");
    dvfs_go(k, 0, "back to point 0");
    check(env.drv.pll[dvfs_pll(k)].n_enable == n0 + 4, "relocks for points 3 and 0");
    chk.check_regs("after the relocks");
  endtask
endclass
