// Base of the clock frequency monitor tests (specification: clock frequency monitors; PLL
// manager): the PLL, DVFS and thermal tests' base with the clock monitor model (arp_cm_model) fed
// by the clock monitor probe from power-on reset on, a driver that puts each PLL model's
// frequency error and stop on the test bench's PLL clocks, register access to range 14 with
// the expected response and effect of every access (the register map, the security rules), the
// interrupt bit of source 24 against the model, and waits on the model's windows and decisions.
// Every test ends with the model's figures and its error count; the trace buffer model's errors
// are counted apart (it takes any clock monitor fault pulse as an error).
class arp_test_clkmon_base extends arp_pdt_base;
  arp_cm_model cm;
  int unsigned n_trace_err0;

  function new(arp_env env, string name);
    super.new(env, name);
    cm                  = new(chk.pll, env.sec.irqm);
    env.watchdog_cycles = 600000;
  endfunction

  virtual task cm_body();
  endtask

  task pdt_body();
    cm_start();
    cm_body();
    env.wait_cycles(20);
    for (int m = 0; m <= NUM_PLL; m++) begin
      if (cm.n_dec[m] != 0) $display("CM MONITOR %s %0d: %s", name, m, cm.summary(m));
    end
    n_local_errors += cm.n_errors;
    $display("CM SUMMARY %s: clock monitor model %0d errors; trace buffer model %0d errors", name,
             cm.n_errors, env.tr.n_errors);
  endtask

  // The probe and the model run from here on; the PLL clocks follow their models
  task cm_start();
    arp_cm_probe_pkg::q.delete();
    arp_cm_probe_pkg::on = 1'b1;
    cm.active            = 1'b1;
    fork
      cm_loop();
      clk_driver();
    join_none
    env.wait_cycles(2);
  endtask

  // The model steps each cycle just after the rising edge that ends it (every edge of the
  // monitored clocks up to that edge is then known)
  task cm_loop();
    forever begin
      @(posedge env.pmu_vif.aon_clk);
      #(1ps);
      cm.tick();
    end
  endtask

  // Each PLL model's stop and frequency error on the test bench's PLL clock
  task clk_driver();
    forever begin
      @(negedge env.pmu_vif.aon_clk);
      #(1ps);
      for (int p = 0; p < NUM_PLL; p++) begin
        env.pmu_vif.pll_stop[p]    = env.drv.pll[p].stop;
        env.pmu_vif.pll_half_ps[p] = env.drv.pll[p].err_ps / 2;
      end
    end
  endtask

  // ---- Clocks -----------------------------------------------------------------------------
  // Period (ps) of monitored clock m now
  function int unsigned mon_ps(int unsigned m);
    if (m == NUM_PLL) begin
      return (env.pmu_vif.ref_half_ps != 0) ? 2 * env.pmu_vif.ref_half_ps : REF_PERIOD_PS;
    end
    return env.drv.pll[m].out_period_ps(pll_period_ps(m));
  endfunction

  // Nominal period (ps) of monitored clock m
  function int unsigned nom_ps(int unsigned m);
    return (m == NUM_PLL) ? REF_PERIOD_PS : pll_period_ps(m);
  endfunction

  // Expected count x = W T_aon / T_mon of a window of w cycles at period ps
  function real x_of(int unsigned w, int unsigned ps);
    return real'(w) * AON_PERIOD_PS / ps;
  endfunction

  // An even period (ps) f times the nominal period of monitored clock m
  function int unsigned err_period(int unsigned m, real f);
    int unsigned ps;
    ps = int'(nom_ps(m) * f);
    return ps + (ps % 2);
  endfunction

  // PLL p's output at period ps (0: its own) with the lock unchanged
  function void pll_freq_err(int unsigned p, int unsigned ps);
    env.drv.pll[p].run_at(ps);
  endfunction

  // The reference clock at period ps (0: the test bench's) or stopped
  function void ref_period(int unsigned ps);
    env.pmu_vif.ref_half_ps = ps / 2;
  endfunction

  // ---- Range 14 ---------------------------------------------------------------------------
  function logic [15:0] cm_addr(int unsigned m, logic [4:0] off);
    return arp_cm_model::addr_of(m, off);
  endfunction

  // Monitor m's block is non-secure (PLL p's follows SEC_PLL_NS bit p; the reference clock's is
  // secure only)
  function bit cm_ns(int unsigned m);
    return m < NUM_PLL && env.regs.pll_ns(m);
  endfunction

  // A write to addr in range 14 from either world: PSLVERR for an unmapped offset or the
  // read-only CM_STATUS (decided before any attribute check), a violation with no effect for a
  // non-secure write to a secure block, else the write reaches the register file (announced to
  // the model)
  task cm_wr_addr(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF, bit nonsec = 1'b0);
    arp_apb_txn       t;
    logic       [4:0] off;
    int               m;
    bit               derr;
    bit               viol;
    m    = arp_cm_model::mon_of(addr[9:0], off);
    derr = m < 0 || off == arp_cm_model::O_STATUS || addr[1:0] != 2'b00;
    viol = !derr && nonsec && !cm_ns(m);
    if (!derr && !viol) cm.announce_write(m, off, data, strb);
    t         = new(1'b1, addr, data, strb);
    t.nonsec  = nonsec;
    t.exp_err = derr;
    if (nonsec) env.regs.ns_seen = 1'b1;
    if (viol) env.regs.violation(addr, 1'b1);
    env.apb.xfer(t, !derr);
  endtask

  task cm_wr(int unsigned m, logic [4:0] off, logic [31:0] data, logic [3:0] strb = 4'hF,
             bit nonsec = 1'b0);
    cm_wr_addr(cm_addr(m, off), data, strb, nonsec);
  endtask

  // A read of addr in range 14: PSLVERR for an unmapped offset; from the non-secure world a
  // secure block reads zero and is a violation (PSLVERR with SEC_CTRL.ERR_EN); else the value of
  // its strobe, compared by the model
  task cm_rd_addr(logic [15:0] addr, output logic [31:0] v, input bit nonsec = 1'b0,
                  input string what = "");
    arp_apb_txn       t;
    logic       [4:0] off;
    int               m;
    bit               derr;
    bit               viol;
    m         = arp_cm_model::mon_of(addr[9:0], off);
    derr      = m < 0;
    viol      = !derr && nonsec && !cm_ns(m);
    t         = new(1'b0, addr);
    t.nonsec  = nonsec;
    t.exp_err = derr || (viol && env.regs.err_en());
    if (nonsec) env.regs.ns_seen = 1'b1;
    if (viol) env.regs.violation(addr, 1'b0);
    env.apb.xfer(t, 1'b0);
    v = t.rdata;
    if (derr) return;
    if (viol) begin
      check(t.rdata == 32'h0, $sformatf(
            "%s: non-secure read of secure 0x%04h returned 0x%08h, expected 0", what, addr, v));
      return;
    end
    void'(cm.check_read(m, off, t.rdata, what));
  endtask

  task cm_rd(int unsigned m, logic [4:0] off, output logic [31:0] v, input bit nonsec = 1'b0,
             input string what = "");
    cm_rd_addr(cm_addr(m, off), v, nonsec, what);
  endtask

  task cm_check(int unsigned m, logic [4:0] off, string what, bit nonsec = 1'b0);
    logic [31:0] v;
    cm_rd(m, off, v, nonsec, what);
  endtask

  // Window, limits, run and fallback enable, then the enable (the driver's order)
  task cm_setup(int unsigned m, int unsigned w, int unsigned lo, int unsigned hi,
                int unsigned run = 1, bit fb = 1'b0);
    cm_wr(m, arp_cm_model::O_WIN, 32'(w));
    cm_wr(m, arp_cm_model::O_LOW, 32'(lo));
    cm_wr(m, arp_cm_model::O_HIGH, 32'(hi));
    cm_wr(m, arp_cm_model::O_CTRL, cm_ctrl(1'b1, fb, run));
  endtask

  static function logic [31:0] cm_ctrl(bit en, bit fb, int unsigned run);
    return {24'd0, 4'(run), 2'b00, fb, en};
  endfunction

  // Limits of the specification's example for a tolerated error m_cnt in counts around the
  // expected count of window w at the nominal period of monitored clock m
  task cm_nominal(int unsigned m, int unsigned w, int unsigned run = 1, bit fb = 1'b0,
                  int unsigned m_cnt = 2);
    real x;
    x = x_of(w, nom_ps(m));
    cm_setup(m, w, $floor(x) - 2 - m_cnt, $ceil(x) + 2 + m_cnt, run, fb);
  endtask

  task cm_disable(int unsigned m);
    cm_wr(m, arp_cm_model::O_CTRL, '0);
  endtask

  // ---- Waits on the model -------------------------------------------------------------------
  task wait_dec(int unsigned m, int unsigned n, string what);
    int unsigned n0;
    longint      max;
    string       w;
    n0  = cm.n_dec[m];
    max = longint'(n + 2) * (cm.w_eff(m) + 4) + 200;
    w   = $sformatf("%s: %0d decisions of monitor %0d", what, n, m);
    `ARP_WAIT_UNTIL(cm.n_dec[m] >= n0 + n, max, w)
  endtask

  // Waits for a fault of monitor m (range: no_edge 0, no edge: 1) within n windows
  task wait_fault(int unsigned m, bit no_edge, int unsigned n, string what);
    int unsigned n0;
    longint      max;
    string       w;
    n0  = no_edge ? cm.n_noedge[m] : cm.n_range[m];
    max = longint'(n + 2) * (cm.w_eff(m) + 4) + 200;
    w   = $sformatf("%s: a %s fault of monitor %0d", what, no_edge ? "no-edge" : "range", m);
    `ARP_WAIT_UNTIL((no_edge ? cm.n_noedge[m] : cm.n_range[m]) > n0, max, w)
  endtask

  // Waits until a new window of monitor m has started (at most one window)
  task wait_window_start(int unsigned m, string what);
    int    k0;
    string w;
    k0 = cm.kidx[m];
    w  = $sformatf("%s: a window start of monitor %0d", what, m);
    `ARP_WAIT_UNTIL(cm.kidx[m] != k0, cm.w_eff(m) + 8, w)
  endtask

  // ---- Interrupt source 24 ------------------------------------------------------------------
  // Expected IRQ_RAW bit 24 of a bank: the model's pending bits of the instances of that world
  function bit cm_irq_exp(bit nonsec);
    bit b;
    b = 1'b0;
    for (int m = 0; m <= NUM_PLL; m++) if (cm.pend[m] && cm_ns(m) == nonsec) b = 1'b1;
    return b;
  endfunction

  // Reads IRQ_RAW of a bank (checked by the environment's models) and compares bit 24
  task check_irq(string what, bit nonsec = 1'b0);
    logic [31:0] v;
    env.read(REG_IRQ_RAW, v, 1'b1, nonsec);
    check(v[IRQ_CLKMON] == cm_irq_exp(nonsec), $sformatf(
          "%s: IRQ_RAW bit 24 of the %s bank %0b, expected %0b",
          what,
          nonsec ? "non-secure" : "secure",
          v[IRQ_CLKMON],
          cm_irq_exp(
              nonsec
          )
          ));
  endtask

  // Clears IRQ_RAW bit 24 in a bank
  task clear_irq(bit nonsec = 1'b0);
    logic [arp_cm_model::NM-1:0] nsm;
    for (int m = 0; m <= NUM_PLL; m++) nsm[m] = cm_ns(m);
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_CLKMON, 4'hF, nonsec);
    cm.clear_pending(nonsec, nsm);
  endtask

  // Run window of clock c on a PLL whose clock may stop under it with its lock shown: the
  // monitor's detection (two windows of w cycles), the forced release (two acknowledge timeouts)
  // and the relock, plus margin
  function void halt_win(int unsigned c, int unsigned w, int unsigned ack_timeout,
                         int unsigned lock_max);
    env.mon.run_win[c] = (2 * w + 2 * ack_timeout + 2 * lock_max + 400) * AON_PERIOD_PS / 1000.0;
  endfunction

  // Every clock in cs at period per_ns: found on two of them, checked on each by the clock check
  task clocks_at(int unsigned cs[$], realtime per_ns, string what, int unsigned timeout = 3000);
    foreach (cs[i]) begin
      if (i < 2) wait_period(cs[i], per_ns, timeout, $sformatf("%s, clock %0d", what, cs[i]));
      wait_clk_checked(cs[i], per_ns, 2, timeout, $sformatf("%s, clock %0d", what, cs[i]));
    end
  endtask
endclass
