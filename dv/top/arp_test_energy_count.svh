// Energy counters against the cycle-exact model (specification: energy counters and budget
// throttling, cycle behaviour of the counters): distinct weights of every class on every domain
// and power factors on every point of every DVFS domain (below, at and above 1.0); each DVFS
// domain walked over every operating point with its domains ON; every domain through ON running,
// ON with every clock idle-gated, MEM_RET, FULL_RET and OFF; weights and power factors written
// while transitions and DVFS steps are in progress; snapshot reads, also across the carry of the
// low word (a present weight near 2^24); reads of the high word alone; clears, one of them while
// the counter grows. Every read is compared with the model; an independent sum (weight times
// cycles between two read strobes, the specification's rule 7) checks the model itself.
class arp_test_energy_count extends arp_test_energy_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  // Counter difference between two low-word reads of domain d against weight x cycles
  task check_rate(int unsigned d, longint w, string what);
    logic   [31:0] v0;
    logic   [31:0] v1;
    longint        t0;
    longint        t1;
    longint        dv;
    en_rd(en_addr(d, EN_CNT_LO), v0);
    t0 = en.last_rd_t;
    env.wait_cycles(37);
    en_rd(en_addr(d, EN_CNT_LO), v1);
    t1 = en.last_rd_t;
    dv = longint'(v1 - v0);
    check(dv == ((w * (t1 - t0)) & 64'hFFFF_FFFF), $sformatf(
          "%s: PD%0d counted %0d in %0d cycles, expected %0d x %0d (rule 7)",
          what,
          d,
          dv,
          t1 - t0,
          w,
          t1 - t0
          ));
  endtask

  task en_body();
    int unsigned nmodes;
    int          seq    [4];
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10);
    for (int d = 0; d < NUM_PD; d++) if (en.dvfs_of[d] < 0) req(d, 3);
    settle("every domain ON");
    rd_all("reset weights");
    // Distinct weights and factors
    for (int d = 0; d < NUM_PD; d++) begin
      set_weights(d, 16'(300 + 17 * d), 16'(120 + 5 * d), 16'(40 + d), 16'(20 + 3 * d), 16'(2 + d));
    end
    for (int k = 0; k < NUM_DVFS; k++) begin
      for (int i = 0; i < NUM_OPP; i++) set_pf(k, i, 16'(16'h0080 + 16'h0031 * i + 7 * k));
    end
    env.wait_cycles(NUM_PD + 8);
    rd_all("weights and factors written");
    // Independent rate of a domain outside every DVFS domain (unscaled) or at factor 1.0
    for (int d = 0; d < NUM_PD; d++) begin
      if (en.dvfs_of[d] < 0) begin
        check_rate(d, 300 + 17 * d, "ON_RUN, no DVFS domain");
        break;
      end
    end
    // Every operating point of every DVFS domain, reading its domains' weights and counters
    for (int k = 0; k < NUM_DVFS; k++) begin
      for (int i = 0; i < NUM_OPP; i++) begin
        dvfs_go(k, (i + 1) % NUM_OPP, $sformatf("DVFS %0d to point %0d", k, (i + 1) % NUM_OPP));
        for (int d = 0; d < NUM_PD; d++) begin
          if (en.dvfs_of[d] != k) continue;
          en_rd_chk(en_addr(d, EN_PW));
          rd_cnt(d);
        end
      end
      for (int d = 0; d < NUM_PD; d++) begin
        if (en.dvfs_of[d] == k) begin
          check_rate(d, en.scaled(d, 3, 0), $sformatf("ON_RUN at point 0 of DVFS %0d", k));
          break;
        end
      end
    end
    // Every class on every domain: idle-gated ON, then MEM_RET, FULL_RET, OFF and ON again, with
    // a weight write and a DVFS request on the way (traffic during the transitions)
    for (int d = 0; d < NUM_PD; d++) begin
      dom_idle(d, 1'b1);
      wait_cls(d, 4, 400, "idle-gated ON");
      en_rd_chk(en_addr(d, EN_PW));
      dom_idle(d, 1'b0);
      wait_cls(d, 3, 400, "clocks running again");
    end
    seq = '{1, 2, 0, 3};
    foreach (seq[i]) begin
      for (int d = 0; d < NUM_PD; d++) req(d, seq[i]);
      for (int d = 0; d < NUM_PD; d += 2) begin
        set_weights(d, 16'(500 + 11 * d + i), 16'(150 + d), 16'(60 + i + d), 16'(30 + d),
                    16'(5 + i));
        rd_cnt(d);
        en_rd_chk(en_addr(d, EN_PW));
      end
      if (NUM_DVFS > 0) dvfs_req(0, (i * 5 + 1) % NUM_OPP);
      for (int k = 0; k < NUM_DVFS; k++) begin
        set_pf(k, (i + k) % NUM_OPP, 16'(16'h00F0 + 16'h0123 * i));
      end
      settle($sformatf("every domain to mode %0d", seq[i]));
      wait_dvfs(0, 6000, "DVFS request with the domains moving");
      for (int d = 0; d < NUM_PD; d++) begin
        rd_cnt(d);
        en_rd_chk(en_addr(d, EN_PW));
      end
    end
    // Snapshots across the carry of the low word: a present weight near 2^24 (weight and factor
    // 0xFFFF) adds 2^32 every 256 cycles; a low-word read then high-word read at every step
    // of a sweep that meets several carries; reads of the high word alone keep the snapshot
    for (int d = 0; d < NUM_PD; d++) begin
      if (en.dvfs_of[d] != 0) continue;
      set_weights(d, 16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF);
    end
    for (int i = 0; i < NUM_OPP; i++) set_pf(0, i, 16'hFFFF);
    env.wait_cycles(NUM_PD + 8);
    for (int r = 0; r < 60; r++) begin
      for (int d = 0; d < 2; d++) begin
        en_rd_chk(en_addr(d, EN_CNT_LO));
        env.wait_cycles(r % 5);
        en_rd_chk(en_addr(d, EN_CNT_HI));
        en_rd_chk(en_addr(d, EN_CNT_HI));
      end
    end
    // Clear: the counter restarts from 0 (the clear cycle's weight not counted); a clear does
    // not change the snapshot
    clear_cnt(0);
    en_rd_chk(en_addr(0, EN_CNT_HI));
    rd_cnt(0);
    clear_cnt(1);
    clear_cnt(0);
    rd_cnt(1);
    rd_cnt(0);
    for (int d = 0; d < NUM_PD; d++) clear_cnt(d);
    rd_all("after clears");
    check(
        en.cov.cls_hits[0] > 0 && en.cov.cls_hits[1] > 0 && en.cov.cls_hits[2] > 0 &&
              en.cov.cls_hits[3] > 0 && en.cov.cls_hits[4] > 0,
        $sformatf("not every class entered: %s", en.cov.text()));
  endtask
endclass
