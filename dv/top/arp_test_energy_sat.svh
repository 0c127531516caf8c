// Energy counter saturation (specification: energy counters and budget throttling, cycle
// behaviour of the counters, rules 6 to 8, and of the budget throttle, rule 3). 2^48 - 1 is some
// 2^24 cycles from a clear at the largest present weight, beyond a simulation, so the test bench
// deposits a counter value a few counts below it (a bench write of the accumulator's state,
// u_dut.u_top.u_energy.u_acc.cnt_q, through arp_en_probe_pkg's deposit request; the energy model
// takes the same value for the same cycle) and the domains count on at their weights from there.
// Three domains in DVFS domain 0's budget group: PD0 and PD1 (power factor 0xFFFF on every point:
// present weights 0xFFFF and 0xFFFE00, the largest, so PD1's high half takes a carry in almost
// every cycle) and the first domain outside every DVFS domain (weight 29). Over a sweep of deposit
// points a LO / HI pair of PD1 and of that domain is read right after each deposit: the LO read's
// strobe falls before the saturation, in its cycle or after it, and each pair is checked against
// an independent closed form (E(t) = min(V + w (t - t_dep), 2^48 - 1), S(t) = V + w (t - t_dep) >
// 2^48 - 1, the HI word from the LO read's snapshot); saturated counters hold, a clear clears the
// counter and flag (the clear's cycle not counted, the snapshot kept) and counting restarts. The
// throttle (budget one below the group's weight per cycle) decides over the budget in every
// window throughout, and EB_LAST shows 2^w times the group's weight: saturation and deposits do
// not touch the window energy. Last, the saturating cycle coinciding with a present-weight
// write-back (rule 6): a deposit of 2^48 - 1 - 28 in the cycle the weight goes from 29 to 0 (no
// saturation: the cycle's weight is the new one) and from 0 to 29 (saturation in that cycle).
// Every read is also compared by the energy model. Cycle budget: about 150 cycles per deposit.
class arp_test_energy_sat extends arp_test_energy_base;
  localparam longint EMAX = (longint'(1) << 48) - 1;
  localparam int unsigned WIN = 8;  // 256-cycle windows
  localparam int unsigned NSWEEP = 24;  // deposit points of the sweep
  localparam longint W_B = 29;  // ON_RUN weight of the domain outside the DVFS domains
  localparam logic [15:0] PF_ALL = 16'hFFFF;  // DVFS domain 0's power factor on every point

  int unsigned db;  // the domain outside every DVFS domain
  longint pw_exp[NUM_PD];  // present weights by the scaled-weight definition
  longint g_sum;  // the group's present weight per cycle
  // Expected state of the last LO read's snapshot of each domain
  logic [31:0] h_exp[NUM_PD];
  // Pair counts
  int unsigned c_before;  // LO read before the saturation
  int unsigned c_exact;  // LO read in a cycle at 2^48 - 1 not yet saturated
  int unsigned c_after;  // LO read with the flag set
  int unsigned c_across;  // LO read before the flag, its HI read after it (HI: the snapshot)
  int unsigned n_pairs;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  static function longint scaled_w(longint w, longint f);
    return (w * f) >> 8;
  endfunction

  // Counter and flag of rule 7 in cycle t, counting at weight w from value v in cycle t0
  static function longint cnt_at(longint v, longint w, longint t0, longint t);
    longint u;
    u = v + w * (t - t0);
    return (u > EMAX) ? EMAX : u;
  endfunction

  static function bit sat_at(longint v, longint w, longint t0, longint t);
    return v + w * (t - t0) > EMAX;
  endfunction

  // The bench's deposit of domains da (value va) and, when db_i >= 0, db_i (value vb) in one
  // cycle; returns once the model has taken it (a few cycles)
  task deposit(int unsigned da, longint va, int db_i, longint vb, string what);
    int unsigned n0;
    n0                             = en.n_dep;
    arp_en_probe_pkg::dep_mask     = '0;
    arp_en_probe_pkg::dep_mask[da] = 1'b1;
    arp_en_probe_pkg::dep_val[da]  = 48'(va);
    if (db_i >= 0) begin
      arp_en_probe_pkg::dep_mask[db_i] = 1'b1;
      arp_en_probe_pkg::dep_val[db_i]  = 48'(vb);
    end
    arp_en_probe_pkg::dep_req = 1'b1;
    `ARP_WAIT_UNTIL(en.n_dep >= n0 + ((db_i >= 0) ? 2 : 1), 4, {what, ": the bench's deposit"})
    if (db_i >= 0) begin
      check(en.dep_t[da] == en.dep_t[db_i], $sformatf(
            "%s: PD%0d deposited in cycle %0d, PD%0d in cycle %0d (bench timing)",
            what,
            da,
            en.dep_t[da],
            db_i,
            en.dep_t[db_i]
            ));
    end
  endtask

  // A LO / HI pair of domain d, checked against counting at weight w from value v in cycle t0
  // (the value and flag of the LO read's cycle, the HI word from that snapshot)
  task pair(int unsigned d, longint v, longint w, longint t0, string what);
    logic   [31:0] lo;
    logic   [31:0] hi;
    longint        tl;
    longint        th;
    longint        e;
    bit            s;
    en_rd(en_addr(d, EN_CNT_LO), lo);
    tl = en.last_rd_t;
    en_rd(en_addr(d, EN_CNT_HI), hi);
    th       = en.last_rd_t;
    e        = cnt_at(v, w, t0, tl);
    s        = sat_at(v, w, t0, tl);
    h_exp[d] = {s, 15'd0, 16'(e >> 32)};
    check(lo == e[31:0] && hi == h_exp[d], $sformatf(
          "%s: PD%0d pair 0x%08h_%08h (LO in cycle %0d, HI in %0d), expected 0x%08h_%08h %s",
          what,
          d,
          hi,
          lo,
          tl,
          th,
          h_exp[d],
          e[31:0],
          "(rules 7 and 8)"
          ));
    n_pairs++;
    if (s) c_after++;
    else if (e == EMAX) c_exact++;
    else c_before++;
    if (!s && sat_at(v, w, t0, th)) c_across++;
  endtask

  // Waits until domain d has no recompute pending or in the pipeline and checks its present
  // weight (the write strobes follow their APB transfers by a few cycles)
  task wait_pw(int unsigned d, string what);
    env.wait_cycles(40);
    `ARP_WAIT_UNTIL(!en.pending_shown(d), 2 * NUM_PD + 8, $sformatf("%s: PD%0d recompute", what, d))
    check(en.pw[d] == pw_exp[d], $sformatf(
          "%s: PD%0d present weight 0x%06h, expected 0x%06h", what, d, en.pw[d], pw_exp[d]));
    en_rd_chk(en_addr(d, EN_PW));
  endtask

  // EB_LAST of DVFS domain 0: 2^w times the group's present weight per cycle (rule 3, every
  // weight constant over the window)
  task check_last(string what);
    logic   [31:0] lo;
    logic   [31:0] hi;
    longint        ew;
    ew = g_sum << WIN;
    en_rd(eb_addr(0, EB_LAST_LO), lo);
    en_rd(eb_addr(0, EB_LAST_HI), hi);
    check(lo == ew[31:0] && hi == 32'(ew >> 32), $sformatf(
          "%s: EB_LAST 0x%08h_%08h, expected 2^%0d x %0d = 0x%08h_%08h (rule 3)",
          what,
          hi,
          lo,
          WIN,
          g_sum,
          32'(ew >> 32),
          ew[31:0]
          ));
  endtask

  // Every decision since the mark over the budget (the window energy unchanged by deposits,
  // saturations and clears): requested point 1, floor 0, so the first lowers the cap from the
  // top to max(0, min(T, R) - 1) = 0 and every later one is at the floor (rule 5)
  task check_over(int unsigned n_min, string what);
    int unsigned n;
    n = en.thr[0].dec_log_t.size() - dec0[0];
    check(n >= n_min, $sformatf("%s: %0d budget decisions, expected %0d or more", what, n, n_min));
    for (int unsigned i = 1; i <= n; i++) begin
      check_dec(0, i, (i == 1) ? arp_en_thr::DEC_LOWERED : arp_en_thr::DEC_FLOOR, 0, what);
    end
  endtask

  // Deposit v into domain d in the cycle in which its present weight becomes pw_new (the
  // write-back of the recompute of a weight write): the request made in cycle c lands in c + 1,
  // so it is made once the model, having taken cycle c - 1, holds the write-back of pw(c + 1)
  task deposit_at_wb(int unsigned d, longint v, longint pw_new, string what);
    int unsigned n;
    int unsigned n0;
    bit          hit;
    longint      tw;
    n   = 0;
    hit = 1'b0;
    env.drv.wait_begin(what);
    while (n < 200 + 2 * NUM_PD) begin
      @(negedge env.pmu_vif.aon_clk);
      #1ps;
      if (en.pipe_v[1] && en.pipe_d[1] == int'(d) && en.pipe_w[1] == pw_new) begin
        hit = 1'b1;
        break;
      end
      n++;
    end
    env.drv.wait_end(what);
    if (!hit) wait_expired({what, ": the write-back of the new present weight"}, n);
    tw                            = en.t + 1;
    n0                            = en.n_dep;
    arp_en_probe_pkg::dep_mask    = '0;
    arp_en_probe_pkg::dep_mask[d] = 1'b1;
    arp_en_probe_pkg::dep_val[d]  = 48'(v);
    arp_en_probe_pkg::dep_req     = 1'b1;
    `ARP_WAIT_UNTIL(en.n_dep > n0, 4, {what, ": the bench's deposit"})
    check(en.dep_t[d] == tw && en.pw[d] == pw_new, $sformatf(
          "%s: deposit in cycle %0d with present weight %0d, expected cycle %0d and weight %0d %s",
          what,
          en.dep_t[d],
          en.pw[d],
          tw,
          pw_new,
          "(bench timing)"
          ));
  endtask

  task en_body();
    longint             v1;
    longint             vb;
    longint             t0;
    int unsigned        nsat0;
    int unsigned        nd;
    longint             tc;
    logic        [31:0] hv;
    env.watchdog_cycles = 60000 + NSWEEP * 400;
    db                  = NUM_PD;
    for (int d = NUM_PD - 1; d >= 0; d--) if (en.dvfs_of[d] < 0) db = d;
    check(db < NUM_PD && en.dvfs_of[0] == 0 && en.dvfs_of[1] == 0,
          "topology: PD0 and PD1 in DVFS domain 0 and a domain outside every DVFS domain");
    if (db >= NUM_PD) return;
    // DVFS domain 0 (PD0, PD1 ON) and the other domain ON; weights, factors, group, throttle
    dvfs_setup(0, 8'h10);
    dvfs_go(0, 1, "DVFS domain 0 at point 1");
    req(db, 3);
    settle("PD0, PD1 and the domain outside the DVFS domains ON");
    set_weights(0, 16'h0100, 16'h0100, 16'd3, 16'd2, 16'd1);
    set_weights(1, 16'hFFFF, 16'hFFFF, 16'd3, 16'd2, 16'd1);
    set_weights(db, 16'(W_B), 16'(W_B), 16'd3, 16'd2, 16'd1);
    for (int i = 0; i < NUM_OPP; i++) set_pf(0, i, PF_ALL);
    pw_exp[0]  = scaled_w(16'h0100, PF_ALL);
    pw_exp[1]  = scaled_w(16'hFFFF, PF_ALL);
    pw_exp[db] = W_B;
    g_sum      = pw_exp[0] + pw_exp[1] + pw_exp[db];
    wait_pw(0, "weights written");
    wait_pw(1, "weights written");
    wait_pw(db, "weights written");
    check(en.C[0] == 3 && en.C[1] == 3 && en.C[db] == 3,
          "PD0, PD1 and the other domain not ON_RUN");
    dec_mark();
    env.wr(eb_addr(0, EB_GROUP), 32'(3) | (32'd1 << db));
    env.wr(eb_addr(0, EB_BUDGET), 32'(g_sum - 1));
    env.wr(eb_addr(0, EB_RELEASE), 32'd0);
    eb_ctrl(0, 1'b1, WIN, 0, 1);
    env.wait_cycles((1 << WIN) * 2 + 16);
    check_last("before the deposits");
    rd_eb(0);
    // Sweep: PD1 (0xFFFE00 per cycle) and the other domain (29) deposited together, 2 to 25
    // cycles below the saturation (from 29 x 2 = 58 to 29 x 25 + 28 = 753 counts for the other
    // domain), an exact landing on 2^48 - 1 at every third point
    nsat0 = en.n_sat;
    for (int j = 0; j < NSWEEP; j++) begin
      longint t1;
      longint rb;
      longint r1;
      rb = (j % 3 == 0) ? 0 : ((j % 3 == 1) ? 1 : W_B - 1);
      r1 = (j % 3 == 0) ? 0 : longint'(32'h0012_3457) * (j % 3);
      vb = EMAX - (W_B * (2 + j) + rb);
      v1 = EMAX - (pw_exp[1] * (2 + (j * 7) % NSWEEP) + r1);
      deposit(db, vb, 1, v1, $sformatf("sweep point %0d", j));
      t0 = en.dep_t[db];
      t1 = en.dep_t[1];
      for (int p = 0; p < 3; p++) begin
        pair(db, vb, W_B, t0, $sformatf("sweep point %0d, pair %0d", j, p));
        pair(1, v1, pw_exp[1], t1, $sformatf("sweep point %0d, pair %0d", j, p));
      end
      if (j % 6 == 5) rd_cnt(0);
      // Both saturated before the next point (at most 26 cycles from the deposit)
      `ARP_WAIT_UNTIL(en.S[db] && en.S[1], 40, $sformatf("sweep point %0d: both saturated", j))
      if (j == NSWEEP - 1) begin
        // Saturated counters hold
        env.wait_cycles(300);
        pair(db, vb, W_B, t0, "held saturated");
        pair(1, v1, pw_exp[1], t1, "held saturated");
      end
    end
    check(en.n_sat - nsat0 == 2 * NSWEEP, $sformatf(
          "%0d saturations in the model over the sweep, expected %0d", en.n_sat - nsat0, 2 * NSWEEP
          ));
    check(c_before > 0 && c_after > 0 && c_across > 0, $sformatf(
          "pairs: %0d LO reads before the saturation, %0d after, %0d pairs across it %s",
          c_before,
          c_after,
          c_across,
          "(each expected at least once)"
          ));
    check_last("after the saturations");
    rd_cnt(0);
    // Clear of PD1: the HI word keeps its snapshot, counter and flag cleared, the clear's cycle
    // not counted, counting again from 0
    tc = en.clr_t[1];
    clear_cnt(1);
    `ARP_WAIT_UNTIL(en.clr_t[1] != tc, 40, "the clear strobe of PD1")
    en_rd(en_addr(1, EN_CNT_HI), hv);
    check(hv == h_exp[1] && hv == {1'b1, 15'd0, 16'hFFFF}, $sformatf(
          "HI word of PD1 after its clear without a LO read 0x%08h, expected the snapshot %s",
          hv,
          "0x8000ffff (rule 8)"
          ));
    pair(1, 0, pw_exp[1], en.clr_t[1] + 1, "after the clear");
    env.wait_cycles(50);
    pair(1, 0, pw_exp[1], en.clr_t[1] + 1, "counting again after the clear");
    // The other domain: a clear and a deposit close below the top again
    tc = en.clr_t[db];
    clear_cnt(db);
    `ARP_WAIT_UNTIL(en.clr_t[db] != tc, 40, "the clear strobe of the other domain")
    pair(db, 0, W_B, en.clr_t[db] + 1, "after the clear");
    deposit(db, EMAX - 200, -1, 0, "after the clear");
    t0 = en.dep_t[db];
    pair(db, EMAX - 200, W_B, t0, "deposit after the clear");
    env.wait_cycles(20);
    pair(db, EMAX - 200, W_B, t0, "deposit after the clear, saturated");
    pair(1, 0, pw_exp[1], en.clr_t[1] + 1, "counting on");
    env.wait_cycles((1 << WIN) + 16);
    check_last("after the clears");
    rd_eb(0);
    nd = en.thr[0].dec_log_t.size() - dec0[0];
    check_over(4, "deposits, saturations and clears");
    // Weight write-back in the saturating cycle: the weight added in cycle t is pw(t)
    clear_cnt(db);
    env.wr(en_addr(db, EN_W_ON), {16'(W_B), 16'd0});
    deposit_at_wb(db, EMAX - (W_B - 1), 0, "weight 29 to 0 in the deposit's cycle");
    t0 = en.dep_t[db];
    env.wait_cycles(10);
    pair(db, EMAX - (W_B - 1), 0, t0, "weight 0 from the cycle at 2^48 - 1 - 28: no saturation");
    env.wr(en_addr(db, EN_W_ON), {16'(W_B), 16'(W_B)});
    deposit_at_wb(db, EMAX - (W_B - 1), W_B, "weight 0 to 29 in the deposit's cycle");
    t0 = en.dep_t[db];
    env.wait_cycles(10);
    pair(db, EMAX - (W_B - 1), W_B, t0, "weight 29 from the cycle at 2^48 - 1 - 28: saturated");
    rd_cnt(0);
    rd_cnt(1);
    $display(
        "ENERGY SAT %s: %0d deposits, %0d pairs (LO before %0d, at 2^48 - 1 unsaturated %0d, %s",
        name, en.n_dep, n_pairs, c_before, c_exact,
        $sformatf("after %0d, across %0d), %0d decisions over the budget", c_after, c_across, nd));
  endtask
endclass
