// Staged reset release (specification: reset controller; RST_CFG stage). Release stages are
// programmed at random with the stage order unlike the index order, and for the power domain
// that holds two reset domains the higher index gets the lower stage. Checks, on exact rst_no
// edge times: power-up of many domains at once, within every power domain, a reset domain of a
// lower stage releases first; after a software system reset and after a warm reset, no reset
// domain releases before every not-held reset domain of a lower stage has released, and the
// reset domains of OFF domains stay asserted; a reset domain held by its software reset (the
// lowest stage) does not block the others and releases when its software reset is cleared; an
// OFF -> ON transition of the two-reset-domain power domain releases them in stage order, with
// both stage assignments, and touches no other reset domain.
class arp_test_rst_stage extends arp_clkrst_base;
  localparam logic [31:0] SYS_RST_KEY = 32'h5AFE_0001;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  // Within every power domain: reset domains of a lower stage released first (edges since the
  // last clear_rst_rec; all reset domains of the listed domains must have released once).
  function void check_within(int unsigned doms[$], string what);
    foreach (doms[i]) begin
      int unsigned rl[$];
      dom_resets(doms[i], rl);
      foreach (rl[a]) begin
        check(rst_n_rise[rl[a]] == 1, $sformatf(
              "%s: reset domain %0d released %0d times", what, rl[a], rst_n_rise[rl[a]]));
        foreach (rl[b]) begin
          if (stage[rl[b]] < stage[rl[a]]) begin
            check(rst_rise_t[rl[b]] < rst_rise_t[rl[a]], $sformatf(
                  {
                    "%s: reset domain %0d (stage %0d) released at %.3f ns, ",
                    "reset domain %0d (stage %0d) at %.3f ns"
                  },
                  what,
                  rl[a],
                  stage[rl[a]],
                  rst_rise_t[rl[a]],
                  rl[b],
                  stage[rl[b]],
                  rst_rise_t[rl[b]]
                  ));
          end
        end
      end
    end
  endfunction

  task sys_reset(bit warm, string what);
    bit                 may   [NUM_RST];
    logic [NUM_RST-1:0] rst_b;
    released_set(may);
    rst_b                 = env.pmu_vif.rst_n;
    env.sb.sys_rst_active = 1'b1;
    clear_rst_rec();
    tick();
    if (warm) begin
      @(negedge env.pmu_vif.aon_clk);
      env.pmu_vif.warm_rst_n = 1'b0;
      ticks(8);
      env.pmu_vif.warm_rst_n = 1'b1;
    end else begin
      env.wr(REG_SYS_RST, SYS_RST_KEY);
    end
    for (int n = 0; n < 100; n++) begin
      bit all;
      all = 1'b1;
      for (int r = 0; r < NUM_RST; r++) if (rst_b[r] === 1'b1 && rst_n_fall[r] == 0) all = 1'b0;
      if (all) break;
      tick();
    end
    for (int r = 0; r < NUM_RST; r++) begin
      check(rst_b[r] !== 1'b1 || rst_n_fall[r] >= 1, $sformatf(
            "%s: reset domain %0d not asserted", what, r));
    end
    wait_released(may, 3000, what);
    ticks(30);
    check_stage_order(may, what);
    env.sb.sys_rst_active = 1'b0;
    env.rd(REG_RST_STATUS);
  endtask

  // OFF -> ON of power domain d: its reset domains release in stage order; nothing else moves.
  task cycle_domain(int unsigned d, string what);
    int unsigned rl[$];
    int unsigned dl[$];
    dom_resets(d, rl);
    power(d, 0);
    clear_rst_rec();
    power(d, 3);
    dl = '{d};
    check_within(dl, what);
    for (int r = 0; r < NUM_RST; r++) begin
      if (rst_pd(r) == d) continue;
      check(rst_n_rise[r] == 0 && rst_n_fall[r] == 0, $sformatf(
            "%s: reset domain %0d of another power domain changed", what, r));
    end
    $display("%s", $sformatf({"STAGE %s: reset domain %0d (stage %0d) released at %.1f ",
                              "ns, reset domain %0d (stage %0d) at %.1f ns"}, what, rl[0],
                               stage[rl[0]], rst_rise_t[rl[0]], rl[rl.size()-1],
                               stage[rl[rl.size()-1]], rst_rise_t[rl[rl.size()-1]]));
  endtask

  task body();
    int unsigned on_doms  [      $];
    int unsigned pair_pd;
    int unsigned r_lo;
    int unsigned r_hi;
    int unsigned r_held;
    bit          inverted;
    bit          want     [NUM_RST];
    env.watchdog_cycles = 80000;
    setup_default();
    start_rst_recorder();
    // The power domain with two reset domains: r_lo and r_hi = r_lo + NUM_PD
    pair_pd = (NUM_PD > 8) ? 2 : 0;
    r_lo    = pair_pd;
    r_hi    = pair_pd + NUM_PD;
    check(r_hi < NUM_RST && rst_pd(r_hi) == pair_pd,
          "topology: no power domain with two reset domains");
    for (int r = 0; r < NUM_RST; r++) stage[r] = $urandom_range(7, 0);
    stage[r_lo] = 6;
    stage[r_hi] = 1;
    inverted    = 1'b0;
    for (int r = 1; r < NUM_RST; r++) if (stage[r] < stage[r-1]) inverted = 1'b1;
    check(inverted, "stage order equals index order");
    for (int r = 0; r < NUM_RST; r++) set_stage(r, stage[r]);
    for (int r = 0; r < NUM_RST; r++) env.rd(env.regs.rst_addr(r));
    // Domains ON at once, except a few OFF ones (their reset domains stay held)
    for (int d = 0; d < NUM_PD; d++) begin
      if (NUM_PD > 8 ? (d == 5 || d == 17) : (d == 1)) continue;
      on_doms.push_back(d);
    end
    clear_rst_rec();
    foreach (on_doms[i]) req(on_doms[i], 3);
    settle("domains ON");
    check_within(on_doms, "power-up of many domains");
    env.rd(REG_RST_STATUS);
    sys_reset(1'b0, "software system reset");
    sys_reset(1'b1, "warm reset");
    // The reset domain of the lowest stage held by its software reset blocks nobody
    r_held = on_doms[0];
    for (int r = 0; r < NUM_RST; r++) begin
      if (env.mon.settled[rst_pd(r)] == 3 && stage[r] < stage[r_held]) r_held = r;
    end
    env.sb.sys_rst_active = 1'b1;
    set_stage(r_held, stage[r_held], 1'b1);
    ticks(40);
    check(env.pmu_vif.rst_n[r_held] === 1'b0, $sformatf(
          "reset domain %0d: software reset not asserted", r_held));
    env.sb.sys_rst_active = 1'b0;
    sys_reset(1'b1, $sformatf(
              "warm reset with reset domain %0d (stage %0d) held", r_held, stage[r_held]));
    env.sb.sys_rst_active = 1'b1;
    clear_rst_rec();
    set_stage(r_held, stage[r_held], 1'b0);
    for (int r = 0; r < NUM_RST; r++) want[r] = (r == r_held);
    wait_released(want, 200, "software reset cleared");
    ticks(4);
    env.sb.sys_rst_active = 1'b0;
    // Power-domain transitions, both stage assignments of the pair
    cycle_domain(pair_pd, $sformatf(
                 "PD%0d OFF->ON, stage %0d/%0d", pair_pd, stage[r_lo], stage[r_hi]));
    set_stage(r_lo, 0);
    set_stage(r_hi, 7);
    cycle_domain(pair_pd, $sformatf(
                 "PD%0d OFF->ON, stage %0d/%0d", pair_pd, stage[r_lo], stage[r_hi]));
    sys_reset(1'b0, "software system reset, pair swapped");
  endtask
endclass
