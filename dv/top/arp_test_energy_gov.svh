// Budget throttling with the DVFS governor driving the requested point (specification: energy
// counters and budget throttling, rule 5 with R the controller's requested index; DVFS governor,
// decisions and request path): the busy inputs are tied low, so every governor window is below
// the down threshold and the governor requests R - 1, bounded by GOV_PTS's minimum (a minimum
// above R makes it request the minimum). GOV_CTRL select hands the requested index to the
// governor, which takes every DVFS domain down to the middle point; the throttle's first window
// over the budget then takes the cap to the requested index minus one, and each further window one
// point lower, to the floor (0). With the governor's minimum raised to the top, the requested index
// rises above the cap: lowerings go on from the cap. Released, the cap climbs back and the domain
// returns to the governor's point. Every change of the requested index is checked against the
// governor's rule; the DVFS model follows it.
class arp_test_energy_gov extends arp_test_energy_base;
  localparam int unsigned WIN = 9;  // 512-cycle throttle windows
  localparam int unsigned GOV_W = 0;  // 256-cycle governor windows
  int gmin[NUM_DVFS];

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  function logic [15:0] gov_addr(int unsigned k, logic [7:0] off);
    return GOV_BASE + 16'(256 * k) + 16'(off);
  endfunction

  // Every change of a requested index is a governor request: R - 1 at or above the minimum, or
  // the minimum when R is below it (busy inputs low: down decisions only); the DVFS model takes
  // it from the cycle it is seen
  task req_follow();
    int r_q[NUM_DVFS];
    for (int k = 0; k < NUM_DVFS; k++) r_q[k] = en.req_in[k];
    forever begin
      @(negedge env.pmu_vif.aon_clk);
      for (int k = 0; k < NUM_DVFS; k++) begin
        int r;
        int e;
        r = en.req_in[k];
        if (r == r_q[k]) continue;
        e = (r_q[k] > 0) ? r_q[k] - 1 : 0;
        if (e < gmin[k]) e = gmin[k];
        if (e > NUM_OPP - 1) e = NUM_OPP - 1;
        check(r == e, $sformatf(
              "DVFS %0d: governor request %0d after %0d, expected %0d (minimum %0d)",
              k,
              r,
              r_q[k],
              e,
              gmin[k]
              ));
        chk.dvfs.set_req(k, r);
        r_q[k] = r;
      end
    end
  endtask

  task gov_pts(int unsigned k, int unsigned mn);
    gmin[k] = mn;
    env.wr(gov_addr(k, GOV_PTS), {12'd0, 4'(NUM_OPP - 1), 4'd0, 4'(NUM_OPP - 1), 4'd0, 4'(mn)});
  endtask

  task wait_req(int unsigned k, int r, string what);
    int unsigned n;
    int unsigned lim;
    lim = (NUM_OPP + 2) * (256 << GOV_W) + 100;
    n   = 0;
    while (en.req_in[k] != r && n < lim) begin
      env.wait_cycles(1);
      n++;
    end
    check(en.req_in[k] == r, $sformatf(
          "%s: DVFS %0d requested index %0d after %0d cycles, expected %0d",
          what,
          k,
          en.req_in[k],
          lim,
          r
          ));
  endtask

  task en_body();
    int exp [NUM_DVFS];
    int mid;
    mid = NUM_OPP / 2;
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10);
    for (int d = 0; d < NUM_PD; d++) set_weights(d, 16'(600 + 3 * d), 16'(80), 16'(30), 16'(10), 0);
    for (int k = 0; k < NUM_DVFS; k++) begin
      dvfs_req(k, NUM_OPP - 1);
      gmin[k] = 0;
    end
    for (int k = 0; k < NUM_DVFS; k++) expect_point(k, NUM_OPP - 1, 8000, "top point requested");
    fork
      req_follow();
    join_none
    // The governor selected, one down window per decision, down to the middle point
    for (int k = 0; k < NUM_DVFS; k++) begin
      env.wr(gov_addr(k, GOV_HYST), 32'h0000_0101);
      gov_pts(k, mid);
      env.wr(gov_addr(k, GOV_CTRL), {24'd0, 4'(GOV_W), 4'b0011});
    end
    for (int k = 0; k < NUM_DVFS; k++) wait_req(k, mid, "governor down to the middle point");
    for (int k = 0; k < NUM_DVFS; k++) expect_point(k, mid, 8000, "governor at the middle point");
    // First window over the budget: the cap to the requested index minus one (the domains'
    // throttles run side by side: each domain's decisions are counted from one mark and checked
    // by their number)
    dec_mark();
    for (int k = 0; k < NUM_DVFS; k++) begin
      env.wr(eb_addr(k, EB_BUDGET), 32'd1);
      eb_ctrl(k, 1'b1, WIN, 0, 1);
    end
    wait_dec_all(2, "two windows over the budget under the governor");
    for (int k = 0; k < NUM_DVFS; k++) begin
      check_dec(k, 1, arp_en_thr::DEC_LOWERED, mid - 1, "first lowering below the requested index");
      check_dec(k, 2, arp_en_thr::DEC_LOWERED, mid - 2, "second lowering");
      rd_eb(k);
    end
    // The governor's minimum at the top: it requests the top point, above the cap
    for (int k = 0; k < NUM_DVFS; k++) gov_pts(k, NUM_OPP - 1);
    for (int k = 0; k < NUM_DVFS; k++) wait_req(k, NUM_OPP - 1, "governor to the top point");
    dec_mark();
    wait_dec_all(NUM_OPP, "lowerings with the requested index above the cap");
    for (int k = 0; k < NUM_DVFS; k++) begin
      check_last_dec(k, arp_en_thr::DEC_FLOOR, 0, "at the floor with the governor at the top");
      exp[k] = 0;
    end
    for (int k = 0; k < NUM_DVFS; k++)
      expect_point(k, exp[k], 8000, "throttled under the governor");
    // Released: the cap climbs back to the top, the domain to the governor's point
    for (int k = 0; k < NUM_DVFS; k++) begin
      env.wr(eb_addr(k, EB_BUDGET), 32'hFFFF_FFFF);
      env.wr(eb_addr(k, EB_RELEASE), 32'hFFFF_FFFF);
    end
    dec_mark();
    wait_dec_all(NUM_OPP, "release under the governor");
    for (int k = 0; k < NUM_DVFS; k++) begin
      check(en.thr[k].T == NUM_OPP - 1, $sformatf(
            "DVFS %0d: cap %0d after the release", k, en.thr[k].T));
      rd_eb(k);
    end
    for (int k = 0; k < NUM_DVFS; k++)
      expect_point(k, NUM_OPP - 1, 8000, "released under the governor");
    // Software takes the requests back; the requested index stays
    for (int k = 0; k < NUM_DVFS; k++) env.wr(gov_addr(k, GOV_CTRL), 32'h0);
    env.wait_cycles(50);
    rd_all("end of test");
  endtask
endclass
