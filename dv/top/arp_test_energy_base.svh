// Base of the energy unit's tests (specification: energy counters and budget throttling): the
// PLL, DVFS and thermal set-up and checker of the unit tests of those units, the energy model's
// throttle cap given to the DVFS reference model (the controller takes the lower of the thermal
// and throttle caps), register helpers for both energy ranges, the class and decision checks the
// tests need, and the final report. Every read of an energy register is compared by the energy
// model (arp_en_model) with the value of its read strobe, at the unit and on APB.
class arp_test_energy_base extends arp_pdt_base;

  arp_en_model en;
  bit cls_seen[NUM_PD][5];  // classes each domain was seen in by the model
  int unsigned n_reads0;
  int unsigned dec0[NUM_DVFS];  // decisions of each DVFS domain at the last dec_mark

  function new(arp_env env, string name);
    super.new(env, name);
    en = env.en;
  endfunction

  virtual task en_body();
  endtask

  task pdt_body();
    fork
      cap_follow();
      cls_watch();
    join_none
    n_reads0 = en.n_reads_port;
    en_body();
    env.wait_cycles(20);
    en_report();
  endtask

  // The DVFS reference model takes the throttle cap of the energy model's state
  task cap_follow();
    forever begin
      @(negedge env.pmu_vif.aon_clk);
      for (int k = 0; k < NUM_DVFS; k++) begin
        if (chk.dvfs.thr_cap[k] != en.thr[k].T) chk.dvfs.set_thr_cap(k, en.thr[k].T);
      end
    end
  endtask

  task cls_watch();
    forever begin
      @(negedge env.pmu_vif.aon_clk);
      for (int d = 0; d < NUM_PD; d++) cls_seen[d][en.C[d]] = 1'b1;
    end
  endtask

  // ---- Addresses ---------------------------------------------------------------------------
  function logic [15:0] en_addr(int unsigned d, logic [4:0] off);
    return ENERGY_BASE + 16'(32 * d) + 16'(off);
  endfunction

  function logic [15:0] eb_addr(int unsigned k, logic [6:0] off);
    return ENERGY2_BASE + 16'(128 * k) + 16'(off);
  endfunction

  function logic [15:0] pf_addr(int unsigned k, int unsigned j);
    return eb_addr(k, EB_PF0) + 16'(4 * j);
  endfunction

  // ---- Register access (checked by the register model and the energy model) ----------------
  task en_rd(logic [15:0] addr, output logic [31:0] v);
    env.read(addr, v);
  endtask

  task en_rd_chk(logic [15:0] addr);
    logic [31:0] v;
    env.read(addr, v);
  endtask

  // Weights of domain d: ON_RUN, ON_IDLE, MEM_RET, FULL_RET, OFF
  task set_weights(int unsigned d, logic [15:0] run, logic [15:0] idle, logic [15:0] mret,
                   logic [15:0] fret, logic [15:0] off);
    env.wr(en_addr(d, EN_W_ON), {idle, run});
    env.wr(en_addr(d, EN_W_RET), {fret, mret});
    env.wr(en_addr(d, EN_W_OFF), {16'd0, off});
  endtask

  task set_pf(int unsigned k, int unsigned i, logic [15:0] f);
    if (i % 2 == 0) env.wr(pf_addr(k, i / 2), {16'd0, f}, 4'b0011);
    else env.wr(pf_addr(k, i / 2), {f, 16'd0}, 4'b1100);
  endtask

  // Both words of domain d's counter (low word first: the snapshot)
  task rd_cnt(int unsigned d);
    en_rd_chk(en_addr(d, EN_CNT_LO));
    en_rd_chk(en_addr(d, EN_CNT_HI));
  endtask

  // Every register of the energy ranges that the model predicts
  task rd_all(string what);
    for (int d = 0; d < NUM_PD; d++) begin
      rd_cnt(d);
      en_rd_chk(en_addr(d, EN_PW));
      en_rd_chk(en_addr(d, EN_W_ON));
      en_rd_chk(en_addr(d, EN_W_RET));
      en_rd_chk(en_addr(d, EN_W_OFF));
    end
    for (int k = 0; k < NUM_DVFS; k++) begin
      for (int o = 0; o < 32; o += 4) en_rd_chk(eb_addr(k, 7'(o)));
      for (int j = 0; j < (NUM_OPP + 1) / 2; j++) en_rd_chk(pf_addr(k, j));
    end
  endtask

  // The registers of DVFS domain k's block but the power factors
  task rd_eb(int unsigned k);
    for (int o = 0; o < 32; o += 4) en_rd_chk(eb_addr(k, 7'(o)));
  endtask

  task clear_cnt(int unsigned d);
    env.wr(en_addr(d, EN_CMD), 32'h1);
  endtask

  // EB_CTRL of DVFS domain k
  task eb_ctrl(int unsigned k, bit en_b, int unsigned win, int unsigned floor_pt,
               int unsigned nrel);
    env.wr(eb_addr(k, EB_CTRL), {4'd0, 4'(nrel), 4'd0, 4'(floor_pt), 3'd0, 5'(win), 7'd0, en_b});
  endtask

  // Domain d's clocks idle-gated (idle true: QACTIVE low with idle auto-gating on) or running
  // (QACTIVE high; idle auto-gating is turned off once every clock of the domain is back in RUN,
  // or the domain is not ON, within 200 cycles)
  task dom_idle(int unsigned d, bit idle);
    for (int c = 0; c < NUM_CLK; c++) if (clk_pd(c) == d) env.drv.cdev[c].active_val = !idle;
    if (!idle) begin
      for (int n = 0; n < 200; n++) begin
        bit run;
        run = 1'b1;
        for (int c = 0; c < NUM_CLK; c++) begin
          if (clk_pd(c) == d && !(env.mon.c_cqreqn[c] && env.mon.c_cqacc[c])) run = 1'b0;
        end
        if (run || env.mon.settled[d] != 3) break;
        env.wait_cycles(1);
      end
      env.wait_cycles(4);
    end
    for (int c = 0; c < NUM_CLK; c++) begin
      logic [31:0] v;
      if (clk_pd(c) != d) continue;
      v                      = env.regs.get_rw(env.regs.clk_addr(c, CLK_CFG));
      v[CLK_CFG_AUTOGATE]    = idle;
      v[CLK_CFG_HYST_LSB+:8] = 8'd4;
      env.wr(env.regs.clk_addr(c, CLK_CFG), v);
    end
  endtask

  // Waits until the model's registered class of domain d is c
  task wait_cls(int unsigned d, int c, int unsigned timeout, string what);
    int unsigned n;
    n = 0;
    while (en.C[d] != c && n < timeout) begin
      env.wait_cycles(1);
      n++;
    end
    check(en.C[d] == c, $sformatf(
          "%s: PD%0d in class %s after %0d cycles, expected %s",
          what,
          d,
          arp_en_model::cls_name(
              en.C[d]
          ),
          timeout,
          arp_en_model::cls_name(
              c
          )
          ));
  endtask

  // Waits for n more decisions of DVFS domain k (window of 2^w cycles: bounded by n + 2 windows)
  task wait_decisions(int unsigned k, int unsigned n, string what);
    int unsigned n0;
    longint      lim;
    longint      i;
    n0  = en.thr[k].dec_log_t.size();
    lim = longint'(n + 2) * (longint'(1) << en.thr[k].win_exp()) + 64;
    i   = 0;
    while (en.thr[k].dec_log_t.size() < n0 + n && i < lim) begin
      env.wait_cycles(1);
      i++;
    end
    check(en.thr[k].dec_log_t.size() >= n0 + n, $sformatf(
          "%s: DVFS %0d made %0d budget decisions in %0d cycles, expected %0d",
          what,
          k,
          en.thr[k].dec_log_t.size() - n0,
          lim,
          n
          ));
  endtask

  // Marks every DVFS domain's decision count at once: the throttles run side by side, so a test
  // that waits for one domain's decisions and then another's must count each domain's from the
  // same cycle (and check each by its number), not from the end of the previous domain's wait
  function void dec_mark();
    for (int k = 0; k < NUM_DVFS; k++) dec0[k] = en.thr[k].dec_log_t.size();
  endfunction

  // Waits until every DVFS domain has made n decisions since the mark (bounded by n + 2 of the
  // longest window, from now, and the writes that enable the throttles)
  task wait_dec_all(int unsigned n, string what);
    longint lim;
    longint i;
    bit     ok;
    lim = 64 + 100 * NUM_DVFS;
    for (int k = 0; k < NUM_DVFS; k++) begin
      longint l;
      l = longint'(n + 2) * (longint'(1) << en.thr[k].win_exp()) + 64 + 100 * NUM_DVFS;
      if (l > lim) lim = l;
    end
    i = 0;
    env.drv.wait_begin(what);
    forever begin
      ok = 1'b1;
      for (int k = 0; k < NUM_DVFS; k++) if (en.thr[k].dec_log_t.size() < dec0[k] + n) ok = 1'b0;
      if (ok || i >= lim) break;
      env.wait_cycles(1);
      i++;
    end
    env.drv.wait_end(what);
    if (!ok) begin
      string s;
      s = "";
      for (int k = 0; k < NUM_DVFS; k++)
      s = {s, $sformatf(" DVFS %0d: %0d", k, en.thr[k].dec_log_t.size() - dec0[k])};
      wait_expired($sformatf("%s (%0d budget decisions of every DVFS domain)", what, n), lim, {
                   "decisions since the mark:", s});
    end
  endtask

  // Decision number n (1: the first) since the mark of DVFS domain k was of kind dk with cap
  // cap_exp
  function void check_dec(int unsigned k, int unsigned n, int dk, int cap_exp, string what);
    int i;
    i = int'(dec0[k] + n) - 1;
    if (n == 0 || i >= en.thr[k].dec_log_t.size()) begin
      check(1'b0, $sformatf("%s: DVFS %0d made no decision number %0d", what, k, n));
      return;
    end
    check(en.thr[k].dec_log_kind[i] == dk && en.thr[k].dec_log_cap[i] == cap_exp, $sformatf(
          "%s: DVFS %0d decision %0d (cycle %0d) %s with cap %0d, expected %s with cap %0d",
          what,
          k,
          n,
          en.thr[k].dec_log_t[i],
          arp_en_thr::dec_name(
              en.thr[k].dec_log_kind[i]
          ),
          en.thr[k].dec_log_cap[i],
          arp_en_thr::dec_name(
              dk
          ),
          cap_exp
          ));
  endfunction

  // The last decision of DVFS domain k was of kind dk with cap cap_exp
  function void check_last_dec(int unsigned k, int dk, int cap_exp, string what);
    int n;
    n = en.thr[k].dec_log_t.size();
    if (n == 0) begin
      check(1'b0, $sformatf("%s: DVFS %0d made no decision", what, k));
      return;
    end
    check(en.thr[k].dec_log_kind[n-1] == dk && en.thr[k].dec_log_cap[n-1] == cap_exp, $sformatf(
          "%s: DVFS %0d decision %s with cap %0d, expected %s with cap %0d (rule 5)",
          what,
          k,
          arp_en_thr::dec_name(
              en.thr[k].dec_log_kind[n-1]
          ),
          en.thr[k].dec_log_cap[n-1],
          arp_en_thr::dec_name(
              dk
          ),
          cap_exp
          ));
  endfunction

  // Waits until the DVFS model has domain k settled at point i
  task expect_point(int unsigned k, int unsigned i, int unsigned timeout, string what);
    wait_dvfs(k, timeout, what);
    check(chk.dvfs.freq[k] == i && chk.dvfs.volt[k] == i, $sformatf(
          "%s: DVFS %0d at point %0d/%0d, expected %0d",
          what,
          k,
          chk.dvfs.volt[k],
          chk.dvfs.freq[k],
          i
          ));
  endtask

  task en_report();
    string s;
    $display("ENERGY %s: %s", name, en.summary());
    $display("COVERAGE %s energy %s", name, en.cov.text());
    check(en.n_reads_port > n_reads0, "no energy register read was compared");
    check(en.exp_rd.size() == 0, $sformatf(
          "%0d energy register reads at the unit never completed on APB", en.exp_rd.size()));
  endtask
endclass
