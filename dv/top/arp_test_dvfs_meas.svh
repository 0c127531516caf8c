// DVFS frequency-change measurement (specification: PLL manager, DVFS controller and thermal
// manager, DVFS frequency-change measurement; requirements target: 16 aon_clk cycles): a table of
// NUM_OPP points with one voltage code and one PLL setting and ratios 1 to NUM_OPP, the domain's
// clocks running on its PLL (625 MHz on Phone domain 0), the regulator answering with no added
// delay and no settle time. For every ordered pair of points (a, b): from the aon_clk edge at
// which the DVFS controller raises its divider command to the later of the first edge at which
// its status shows the target point with busy low and, for every clock of the domain, the end of
// its first full period at the new ratio. Fails on any pair above 16 cycles and prints the worst.
// +AVS_GOV: the same figure with AVS and the governor enabled (the specification's figure holds
// with both): the AVS loop runs its rounds (every monitor inside the band of every point, so no
// AVS step is due), and every request of the measurement is the governor's (selected, every busy
// input high, one-window hysteresis, GOV_PTS minimum, maximum and up point all the target), on
// the path DVFS_REQ takes; the AVS and governor reference models check both units throughout.
// Since the governor makes one request per window, the pairs are taken in the order of an
// Eulerian circuit of the complete directed graph on the points (each pair's target is the
// next pair's start point), so every one of the NUM_OPP x (NUM_OPP - 1) ordered pairs is
// measured with one governor request instead of two; before each measured request the domain
// has been settled at the start point for at least 20 cycles, as in the default order.
class arp_test_dvfs_meas extends arp_pdt_base;
  localparam real LIMIT_CYCLES = 16.0;

  realtime    rises               [NUM_CLK][$];
  bit         rec_on;
  arp_avs_ctl avsgov;  // +AVS_GOV

  function new(arp_env env, string name);
    super.new(env, name);
    rec_on = 1'b0;
    avsgov = null;
  endfunction

  // AVS on domain k (every point at code 0x60: target 16 x 0x60, band 24, monitors counting 16
  // per code, period 4 x 16 cycles) and the governor selected with 256-cycle windows
  task avs_gov_on(int unsigned k);
    avsgov = new(env, chk);
    avsgov.start();
    for (int m = 0; m < NUM_ROSC; m++) begin
      env.avs.rosc[k][m].gain = 16;
      env.avs.rosc[k][m].skew = 4 * m;
    end
    for (int i = 0; i < NUM_OPP; i++) begin
      avsgov.avs_wr(k, 8'(arp_avs_ref::AVS_TGT0 + 4 * i), {16'd24, 16'(16 * 8'h60)});
      avsgov.avs_wr(k, 8'(arp_avs_ref::AVS_VLIM0 + 4 * i), {16'd0, 8'h70, 8'h50});
    end
    avsgov.avs_wr(k, arp_avs_ref::AVS_TIMING, {16'd300, 16'd4});
    avsgov.avs_wr(k, arp_avs_ref::AVS_CTRL, 32'h0000_FF01);
    env.avs.busy[k].set_all(100);
    avsgov.gov_wr(k, arp_gov_ref::GOV_HYST, 32'h0000_0101);
    avsgov.gov_wr(k, arp_gov_ref::GOV_PTS, {
                  12'd0, 4'(chk.dvfs.req[k]), 4'd0, 4'(chk.dvfs.req[k]), 4'd0, 4'(chk.dvfs.req[k])
                  });
    avsgov.gov_wr(k, arp_gov_ref::GOV_CTRL, 32'h0000_0003);
  endtask

  // Request point i of domain k: a DVFS_REQ write, or with +AVS_GOV the governor's request
  task meas_req(int unsigned k, int unsigned i);
    int unsigned n;
    if (avsgov == null) begin
      dvfs_req(k, i);
      return;
    end
    avsgov.gov_wr(k, arp_gov_ref::GOV_PTS, {12'd0, 4'(i), 4'd0, 4'(i), 4'd0, 4'(i)});
    // The request comes at the end of the next window (256 cycles)
    n = 0;
    env.drv.wait_begin("the governor's request");
    while (chk.dvfs.req[k] != int'(i) && n < 3 * 256 + 50) begin
      env.wait_cycles(1);
      n++;
    end
    env.drv.wait_end("the governor's request");
    if (chk.dvfs.req[k] != int'(i)) begin
      wait_expired($sformatf("the governor's request of point %0d", i), 3 * 256 + 50, $sformatf(
                   "requested index %0d (%s)", chk.dvfs.req[k], env.avs.gov.log_str(k)));
    end
  endtask

  // Ordered pairs of points: the default order (every a, then every b), or (chain) the steps of
  // an Eulerian circuit from point 0 of the complete directed graph on the NUM_OPP points
  // (Hierholzer's construction: each vertex's out-edges taken in increasing order), in which
  // each pair starts at the previous pair's target
  function void pair_order(bit chain, ref int pa[$], ref int pb[$]);
    int nxt [NUM_OPP];
    int stk [      $];
    int circ[      $];
    pa.delete();
    pb.delete();
    if (!chain) begin
      for (int a = 0; a < NUM_OPP; a++) begin
        for (int b = 0; b < NUM_OPP; b++) begin
          if (a == b) continue;
          pa.push_back(a);
          pb.push_back(b);
        end
      end
      return;
    end
    foreach (nxt[v]) nxt[v] = 0;
    stk.push_back(0);
    while (stk.size() > 0) begin
      int v;
      v = stk[$];
      if (nxt[v] == v) nxt[v]++;
      if (nxt[v] < NUM_OPP) begin
        stk.push_back(nxt[v]);
        nxt[v]++;
      end else begin
        circ.push_front(v);
        void'(stk.pop_back());
      end
    end
    for (int i = 0; i + 1 < circ.size(); i++) begin
      pa.push_back(circ[i]);
      pb.push_back(circ[i+1]);
    end
  endfunction

  task watch(int unsigned c);
    forever begin
      @(posedge env.pmu_vif.gclk[c]);
      if (rec_on) rises[c].push_back($realtime);
    end
  endtask

  // DVFS controller probe id of domain k: the one whose divider command rose at the edge the
  // clock controller saw it
  function int probe_id(int unsigned k);
    for (int i = 0; i < arp_pdt_probe_pkg::n_dvfs_probe && i < arp_pdt_probe_pkg::MAXK; i++) begin
      realtime d;
      d = arp_pdt_probe_pkg::dv_div_rise_t[i] - arp_pdt_probe_pkg::div_req_rise_t[k];
      if (arp_pdt_probe_pkg::dv_div_rise_t[i] >= 0.0 && d > -1.0 && d < 1.0) return i;
    end
    return -1;
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned cs      [      $];
    int          id;
    real         worst;
    int          worst_a;
    int          worst_b;
    int unsigned n_pairs;
    int unsigned n_miss;
    int          pa      [      $];
    int          pb      [      $];
    bit          seen    [NUM_OPP] [NUM_OPP];
    bit          chain;
    k                   = 0;
    worst               = 0.0;
    worst_a             = -1;
    worst_b             = -1;
    n_pairs             = 0;
    n_miss              = 0;
    env.watchdog_cycles = 2000000;
    dvfs_setup(k, 8'h10, 0, 400, 0, 0);
    for (int i = 0; i < NUM_OPP; i++) opp(k, i, 8'h60, 8'h10, NUM_OPP - 1 - i);
    for (int unsigned c = 0; c < NUM_CLK; c++) begin
      if (clk_dvfs(c) == k) begin
        automatic int unsigned cc = c;
        cs.push_back(c);
        fork
          watch(cc);
        join_none
      end
    end
    // A first step takes the ratio of the domain's clocks from CLK_CFG
    dvfs_go(k, 1, "first point");
    if ($test$plusargs("AVS_GOV")) avs_gov_on(k);
    id = probe_id(k);
    check(id >= 0, "no DVFS controller probe matches the divider command of domain 0");
    if (id < 0) return;
    chain = avsgov != null;
    pair_order(chain, pa, pb);
    foreach (seen[a, b]) seen[a][b] = 1'b0;
    foreach (pa[i]) begin
      seen[pa[i]][pb[i]] = 1'b1;
      check(pa[i] != pb[i] && (i == 0 || !chain || pa[i] == pb[i-1]), $sformatf(
            "test error: pair %0d (%0d -> %0d) of the order", i, pa[i], pb[i]));
    end
    foreach (seen[a, b]) begin
      if (a != b)
        check(seen[a][b], $sformatf("test error: pair %0d -> %0d not in the order", a, b));
    end
    foreach (pa[p]) begin
      int a;
      int b;
      a = pa[p];
      b = pb[p];
      begin
        realtime t_req;
        realtime t0;
        realtime t_end;
        real     cyc;
        realtime per_b;
        // In the chain the domain is at a already: settled at the previous pair's end
        if (!chain || p == 0) begin
          meas_req(k, a);
          wait_dvfs(k, 4000, $sformatf("to point %0d", a));
        end
        env.wait_cycles(20);
        foreach (cs[i]) rises[cs[i]].delete();
        rec_on = 1'b1;
        t_req  = $realtime;
        meas_req(k, b);
        wait_dvfs(k, 4000, $sformatf("pair %0d -> %0d", a, b));
        env.wait_cycles(40);
        rec_on = 1'b0;
        t0     = arp_pdt_probe_pkg::dv_div_rise_t[id];
        t_end  = arp_pdt_probe_pkg::dv_at_tgt_t[id];
        if (t0 < t_req || t_end < t0) begin
          check(1'b0, $sformatf("pair %0d -> %0d: no divider command or end event seen", a, b));
          continue;
        end
        per_b = src_period_ps(1 + dvfs_pll(k)) * (NUM_OPP - b) / 1000.0;
        foreach (cs[i]) begin
          bit found;
          found = 1'b0;
          for (int j = 0; j + 1 < rises[cs[i]].size(); j++) begin
            realtime d;
            if (rises[cs[i]][j] < t0) continue;
            d = rises[cs[i]][j+1] - rises[cs[i]][j];
            if (d > per_b - TOL_NS && d < per_b + TOL_NS) begin
              found = 1'b1;
              if (rises[cs[i]][j+1] > t_end) t_end = rises[cs[i]][j+1];
              break;
            end
          end
          check(found, $sformatf(
                "pair %0d -> %0d: clock %0d never ran a full period at %.3f ns", a, b, cs[i], per_b
                ));
        end
        cyc = (t_end - t0) / (AON_PERIOD_PS / 1000.0);
        n_pairs++;
        if (cyc > LIMIT_CYCLES) n_miss++;
        if (cyc > worst) begin
          worst   = cyc;
          worst_a = a;
          worst_b = b;
        end
      end
    end
    if (avsgov != null) begin
      $display("DVFS FREQUENCY CHANGE %s with AVS and the governor: %0d AVS rounds, %0d %s", name,
               env.avs.avs.n_rounds[k], env.avs.gov.n_req[k], "governor requests");
      check(env.avs.gov.n_req[k] >= n_pairs, $sformatf(
            "%0d governor requests for %0d pairs", env.avs.gov.n_req[k], n_pairs));
      check(env.avs.avs.n_rounds[k] > 0, "no AVS round during the measurement");
      check(env.avs.avs.n_steps[k] == 0, "an AVS step during the measurement (none is due)");
      n_local_errors += env.avs.total_errors();
    end
    $display("DVFS FREQUENCY CHANGE %s: worst %.2f aon_clk cycles (ratio %0d -> %0d), %s",
             CFG_NAME, worst, NUM_OPP - worst_a, NUM_OPP - worst_b,
             $sformatf("limit %.0f, %0d ordered pairs, %0d above the limit", LIMIT_CYCLES, n_pairs,
                       n_miss));
    check(n_pairs == NUM_OPP * (NUM_OPP - 1), $sformatf(
          "%0d pairs measured, expected %0d", n_pairs, NUM_OPP * (NUM_OPP - 1)));
    check(n_miss == 0, $sformatf(
          "%0d pairs above %.0f cycles, worst %.2f", n_miss, LIMIT_CYCLES, worst));
  endtask
endclass
