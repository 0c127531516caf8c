// Random energy and throttling traffic under power traffic (specification: energy counters and
// budget throttling): in each round, random power requests on every domain, random DVFS
// requests, idle gating switched on some domains, random weight and power-factor writes (random
// byte enables), counter clears, budget group changes, throttle settings (enable, window 2^4 to
// 2^10, floor, release windows 0 to 3) with a budget and a release level drawn around the group's
// present energy per cycle, EB_EVT and IRQ_RAW clears, and random reads of every energy register;
// the rounds overlap transitions, DVFS steps and windows. Everything is compared by the model in
// every cycle and at every read. +seed=<n> selects the draw; +EN_ROUNDS=<n> the rounds (40);
// +EN_REQ_TOP keeps every DVFS request at the top point (the requested index then never limits a
// lowering).
class arp_test_energy_random extends arp_test_energy_base;
  int unsigned seed;
  int unsigned rounds;
  bit          req_top;  // +EN_REQ_TOP: every DVFS request is the top point

  function new(arp_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("EN_ROUNDS=%d", rounds)) rounds = 40;
    req_top = $test$plusargs("EN_REQ_TOP");
  endfunction

  function int unsigned rnd(int unsigned n);
    return $urandom_range(n - 1, 0);
  endfunction

  // The group's present energy per cycle of DVFS domain k, in the model
  function longint group_rate(int unsigned k);
    longint g;
    g = 0;
    for (int d = 0; d < NUM_PD; d++) if (en.thr[k].group[d]) g += en.pw[d];
    return g;
  endfunction

  task rd_random();
    int unsigned       d;
    int unsigned       k;
    logic        [4:0] o5;
    d = rnd(NUM_PD);
    k = rnd(NUM_DVFS);
    case (rnd(
        6
    ))
      0: rd_cnt(d);
      1: en_rd_chk(en_addr(d, 5'(4 * rnd(7))));
      2: en_rd_chk(en_addr(d, EN_PW));
      3: rd_eb(k);
      4: en_rd_chk(pf_addr(k, rnd((NUM_OPP + 1) / 2)));
      default: begin
        en_rd_chk(eb_addr(k, EB_LAST_LO));
        en_rd_chk(eb_addr(k, EB_LAST_HI));
      end
    endcase
  endtask

  task en_body();
    process::self().srandom(seed);
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10);
    for (int d = 0; d < NUM_PD; d++) if (en.dvfs_of[d] < 0) req(d, 3);
    settle("every domain ON");
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned n_ops;
      // Power traffic
      for (int d = 0; d < NUM_PD; d++) begin
        if (rnd(3) == 0) req(d, rnd(4));
      end
      if (rnd(3) == 0) dom_idle(rnd(NUM_PD), rnd(2));
      for (int k = 0; k < NUM_DVFS; k++) begin
        if (rnd(2) == 0) dvfs_req(k, req_top ? NUM_OPP - 1 : rnd(NUM_OPP));
      end
      n_ops = 6 + rnd(10);
      for (int i = 0; i < int'(n_ops); i++) begin
        int unsigned d;
        int unsigned k;
        d = rnd(NUM_PD);
        k = rnd(NUM_DVFS);
        case (rnd(
            12
        ))
          0: env.wr(en_addr(d, EN_W_ON), $urandom(), 4'(1 + rnd(15)));
          1: env.wr(en_addr(d, EN_W_RET), $urandom() & 32'h0FFF_0FFF, 4'(1 + rnd(15)));
          2: env.wr(en_addr(d, EN_W_OFF), $urandom() & 32'h0000_00FF);
          3:
          env.wr(pf_addr(k, rnd((NUM_OPP + 1) / 2)), $urandom() & 32'h03FF_03FF, 4'(1 + rnd(15)));
          4: clear_cnt(d);
          5: env.wr(eb_addr(k, EB_GROUP), $urandom());
          6: begin
            longint        g;
            logic   [31:0] b;
            logic   [31:0] l;
            g = group_rate(k);
            b = 32'((g * (50 + rnd(100))) / 100);
            l = 32'((g * (20 + rnd(110))) / 100);
            env.wr(eb_addr(k, EB_BUDGET), b);
            env.wr(eb_addr(k, EB_RELEASE), l);
          end
          7: eb_ctrl(k, rnd(8) != 0, 3 + rnd(8), rnd(NUM_OPP + 1), rnd(4));
          8: env.wr(eb_addr(k, EB_EVT), 32'(rnd(8)));
          9: env.wr(REG_IRQ_RAW, 32'h1 << IRQ_ENERGY);
          default: rd_random();
        endcase
        if (rnd(2) == 0) env.wait_cycles(rnd(40));
      end
      env.wait_cycles(rnd(300));
      for (int j = 0; j < 4; j++) rd_random();
      if (r % 10 == 9) begin
        settle($sformatf("round %0d", r));
        for (int k = 0; k < NUM_DVFS; k++) wait_dvfs(k, 20000, $sformatf("round %0d", r));
        rd_all($sformatf("round %0d", r));
      end
    end
    for (int k = 0; k < NUM_DVFS; k++) eb_ctrl(k, 1'b0, 8, 0, 1);
    settle("end of test");
    for (int k = 0; k < NUM_DVFS; k++) wait_dvfs(k, 20000, "end of test");
    rd_all("end of test");
  endtask
endclass
