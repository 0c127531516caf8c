// Clock and reset order around power transitions (specification: power sequences, ordering
// around the steps). Three domains with several clocks each on different sources and ratios,
// nonzero step and isolation delays, go OFF -> ON -> OFF twice. Every edge is timed: aon_clk
// outputs at the rising edge of aon_clk, gclk_o and rst_no exactly.
// Going ON: clocks toggle only after the last logic segment enable rose (they may open while the
// RAM steps run); each clock toggles before its QREQn rises; every reset domain of the domain
// releases after every clock of the domain toggles and after the last segment enable; clock
// QREQn rises after the reset release; isolation falls at least the STEP_ISO delay after the
// last reset release; the devices exit (QREQn / PREQ to ON) after isolation off with every clock
// toggling, in parallel with the clock Q-Channel exit.
// Going OFF: clock QREQn falls only with every device quiesced; every clock QACCEPTn falls and
// every gclk_o stops (its next edge was due and did not come) before isolation rises, and no
// rising edge comes later than four aon_clk cycles after its QACCEPTn fell on a clock whose
// source runs at 200 MHz or faster, whatever the ratio (the gate latency target, on the domain
// stop), nor later than four source cycles on a slower source (the specification's limit); reset
// asserts at least the STEP_ISO delay after isolation; the first segment enable falls after
// isolation, after the reset assertion and after every clock stopped; no gclk_o edge and no
// reset release until the next ON.
class arp_test_clk_order extends arp_clkrst_base;
  localparam int unsigned ISO_DLY = 3;
  localparam int unsigned STEP_DLY = 2;

  bit      armed  [NUM_CLK];
  realtime t_first[NUM_CLK];  // first gclk_o rising edge after arming

  function new(arp_env env, string name);
    super.new(env, name);
    for (int c = 0; c < NUM_CLK; c++) begin
      armed[c]   = 1'b0;
      t_first[c] = -1.0;
    end
  endfunction

  task first_edge_watch(int unsigned c);
    forever begin
      @(posedge env.pmu_vif.gclk[c]);
      if (armed[c] && t_first[c] < 0.0) t_first[c] = $realtime;
    end
  endtask

  function bit dev_exit_now(int unsigned d, int unsigned s, logic qreqn_p, logic preq_p,
                            logic [3:0] pstate_p);
    case (env.mon.slot_type(
        d, s
    ))
      2'd1:
      return env.pmu_vif.dev_pstate[d][s] == 4'h8 &&
          (pstate_p != 4'h8 || (env.pmu_vif.dev_preq[d][s] && !preq_p));
      2'd2: return env.pmu_vif.dev_qreqn[d][s] === 1'b1 && qreqn_p === 1'b0;
      default: return 1'b0;
    endcase
  endfunction

  function bit dev_quiet(int unsigned d);
    for (int s = 0; s < NUM_SLOT; s++) begin
      case (env.mon.slot_type(
          d, s
      ))
        2'd1:
        if (env.pmu_vif.dev_pstate[d][s] == 4'h8 || env.pmu_vif.dev_preq[d][s] !== 1'b0 ||
            env.pmu_vif.dev_paccept[d][s] !== 1'b0)
          return 1'b0;
        2'd2:
        if (env.pmu_vif.dev_qreqn[d][s] !== 1'b0 || env.pmu_vif.dev_qacceptn[d][s] !== 1'b0)
          return 1'b0;
        default: ;
      endcase
    end
    return 1'b1;
  endfunction

  task go_on(int unsigned d, int unsigned rep);
    int unsigned cl          [      $];
    int unsigned rl          [      $];
    realtime     per         [NUM_CLK];
    realtime     t_cq_rise   [NUM_CLK];
    realtime     t_ca_rise   [NUM_CLK];
    realtime     t_seg_last;
    realtime     t_lgc_last;
    realtime     t_iso_fall;
    realtime     t_dev_exit;
    realtime     max_first;
    realtime     max_rst;
    realtime     max_ca;
    bit          run_at_exit;
    logic [NUM_CLK-1:0] cq_p, ca_p;
    logic [NUM_LGC_SEG-1:0] le_p;
    logic [NUM_RAM_SEG-1:0] re_p;
    logic                   iso_p;
    logic [NUM_SLOT-1:0] qr_p, pr_p;
    logic        [NUM_SLOT-1:0][3:0] ps_p;
    int unsigned                     n;
    string                           what;
    what = $sformatf("PD%0d OFF->ON #%0d", d, rep);
    dom_clocks(d, cl);
    dom_resets(d, rl);
    foreach (cl[i]) begin
      logic [31:0] v;
      v                = env.regs.get_rw(env.regs.clk_addr(cl[i], CLK_CFG));
      per[cl[i]]       = period_ps(v[3:0], v[7:4]) / 1000.0;
      t_cq_rise[cl[i]] = -1.0;
      t_ca_rise[cl[i]] = -1.0;
      t_first[cl[i]]   = -1.0;
      armed[cl[i]]     = 1'b1;
    end
    t_seg_last  = -1.0;
    t_lgc_last  = -1.0;
    t_iso_fall  = -1.0;
    t_dev_exit  = -1.0;
    run_at_exit = 1'b0;
    clear_rst_rec();
    tick();
    cq_p  = env.pmu_vif.clk_qreqn;
    ca_p  = env.pmu_vif.clk_qacceptn;
    le_p  = env.pmu_vif.lgc_seg_en[d];
    re_p  = env.pmu_vif.ram_seg_en[d];
    iso_p = env.pmu_vif.iso_en[d];
    qr_p  = env.pmu_vif.dev_qreqn[d];
    pr_p  = env.pmu_vif.dev_preq[d];
    ps_p  = env.pmu_vif.dev_pstate[d];
    fork
      req(d, 3);
    join_none
    n = 0;
    do begin
      tick();
      n++;
      if ((env.pmu_vif.lgc_seg_en[d] & ~le_p) != '0 || (env.pmu_vif.ram_seg_en[d] & ~re_p) != '0)
        t_seg_last = edge_t();
      if ((env.pmu_vif.lgc_seg_en[d] & ~le_p) != '0) t_lgc_last = edge_t();
      if (!env.pmu_vif.iso_en[d] && iso_p && t_iso_fall < 0.0) t_iso_fall = edge_t();
      foreach (cl[i]) begin
        int unsigned c;
        c = cl[i];
        if (env.pmu_vif.clk_qreqn[c] && !cq_p[c] && t_cq_rise[c] < 0.0) t_cq_rise[c] = edge_t();
        // QACCEPTn is driven by the model at the falling edge before this sample
        if (env.pmu_vif.clk_qacceptn[c] && !ca_p[c] && t_ca_rise[c] < 0.0)
          t_ca_rise[c] = $realtime - 1.0 - AON_NS / 2.0;
      end
      if (t_dev_exit < 0.0) begin
        for (int s = 0; s < NUM_SLOT; s++) begin
          if (dev_exit_now(d, s, qr_p[s], pr_p[s], ps_p[s]) && t_dev_exit < 0.0) begin
            t_dev_exit  = edge_t();
            run_at_exit = 1'b1;
            foreach (cl[i]) if (!running(cl[i], per[cl[i]])) run_at_exit = 1'b0;
          end
        end
      end
      cq_p  = env.pmu_vif.clk_qreqn;
      ca_p  = env.pmu_vif.clk_qacceptn;
      le_p  = env.pmu_vif.lgc_seg_en[d];
      re_p  = env.pmu_vif.ram_seg_en[d];
      iso_p = env.pmu_vif.iso_en[d];
      qr_p  = env.pmu_vif.dev_qreqn[d];
      pr_p  = env.pmu_vif.dev_preq[d];
      ps_p  = env.pmu_vif.dev_pstate[d];
    end while (!(n > 20 && env.mon.settled[d] == 3 && env.mon.rec[d] == null) && n < 4000);
    check(env.mon.settled[d] == 3, $sformatf("%s: the domain did not reach ON", what));
    settle(what);
    foreach (cl[i]) armed[cl[i]] = 1'b0;
    // Order checks
    max_first = -1.0;
    max_ca    = -1.0;
    foreach (cl[i]) begin
      int unsigned c;
      c = cl[i];
      check(t_first[c] >= 0.0, $sformatf("%s: clock %0d never toggled", what, c));
      check(t_first[c] > t_lgc_last, $sformatf(
            "%s: clock %0d toggled at %.3f ns before the last logic segment enable (%.3f ns)",
            what,
            c,
            t_first[c],
            t_lgc_last
            ));
      check(t_cq_rise[c] > t_first[c], $sformatf(
            "%s: clock %0d QREQn rose at %.3f ns, the clock first toggled at %.3f ns",
            what,
            c,
            t_cq_rise[c],
            t_first[c]
            ));
      if (t_first[c] > max_first) max_first = t_first[c];
      if (t_ca_rise[c] > max_ca) max_ca = t_ca_rise[c];
      check(t_ca_rise[c] >= 0.0, $sformatf("%s: clock %0d QACCEPTn never rose", what, c));
    end
    max_rst = -1.0;
    foreach (rl[i]) begin
      int unsigned r;
      r = rl[i];
      check(rst_n_rise[r] == 1, $sformatf(
            "%s: reset domain %0d released %0d times", what, r, rst_n_rise[r]));
      check(rst_rise_t[r] > max_first, $sformatf(
            {
              "%s: reset domain %0d released at %.3f ns, before every ",
              "clock toggled (last first edge %.3f ns)"
            },
            what,
            r,
            rst_rise_t[r],
            max_first
            ));
      check(rst_rise_t[r] > t_seg_last, $sformatf(
            "%s: reset domain %0d released at %.3f ns, before the last segment enable (%.3f ns)",
            what,
            r,
            rst_rise_t[r],
            t_seg_last
            ));
      if (rst_rise_t[r] > max_rst) max_rst = rst_rise_t[r];
    end
    foreach (cl[i]) begin
      check(t_cq_rise[cl[i]] > max_rst, $sformatf(
            "%s: clock %0d QREQn rose at %.3f ns, before the reset release (%.3f ns)",
            what,
            cl[i],
            t_cq_rise[cl[i]],
            max_rst
            ));
    end
    check(t_iso_fall >= 0.0 && t_iso_fall >= max_rst + ISO_DLY * AON_NS - TOL_NS, $sformatf(
          "%s: isolation off at %.3f ns, reset released at %.3f ns, STEP_ISO delay %0d cycles",
          what,
          t_iso_fall,
          max_rst,
          ISO_DLY
          ));
    check(t_dev_exit > t_iso_fall, $sformatf(
          "%s: device exit at %.3f ns, isolation off at %.3f ns", what, t_dev_exit, t_iso_fall));
    check(run_at_exit, $sformatf("%s: a clock of the domain not toggling at the device exit", what
          ));
    $display("%s", $sformatf(
                       {"ORDER %s: last segment on %.1f, clocks toggle by %.1f, reset released by ",
                        "%.1f, clock QREQn high, isolation off %.1f, device exit %.1f ns"}, what,
                         t_seg_last, max_first, max_rst, t_iso_fall, t_dev_exit));
  endtask

  task go_off(int unsigned d, int unsigned rep);
    int unsigned cl         [      $];
    int unsigned rl         [      $];
    realtime     per        [NUM_CLK];
    realtime     src_per    [NUM_CLK];
    realtime     t_cq_fall  [NUM_CLK];
    realtime     t_ca_fall  [NUM_CLK];
    realtime     t_iso_rise;
    realtime     t_seg_fall;
    realtime     t_end;
    realtime     max_rst;
    logic [NUM_CLK-1:0] cq_p, ca_p;
    logic        [NUM_LGC_SEG-1:0] le_p;
    logic        [NUM_RAM_SEG-1:0] re_p;
    logic                          iso_p;
    int unsigned                   n;
    string                         what;
    what = $sformatf("PD%0d ON->OFF #%0d", d, rep);
    dom_clocks(d, cl);
    dom_resets(d, rl);
    foreach (cl[i]) begin
      logic [31:0] v;
      v                = env.regs.get_rw(env.regs.clk_addr(cl[i], CLK_CFG));
      per[cl[i]]       = period_ps(v[3:0], v[7:4]) / 1000.0;
      src_per[cl[i]]   = src_period_ps(src_eff(v[3:0])) / 1000.0;
      t_cq_fall[cl[i]] = -1.0;
      t_ca_fall[cl[i]] = -1.0;
    end
    t_iso_rise = -1.0;
    t_seg_fall = -1.0;
    clear_rst_rec();
    tick();
    cq_p  = env.pmu_vif.clk_qreqn;
    ca_p  = env.pmu_vif.clk_qacceptn;
    le_p  = env.pmu_vif.lgc_seg_en[d];
    re_p  = env.pmu_vif.ram_seg_en[d];
    iso_p = env.pmu_vif.iso_en[d];
    fork
      req(d, 0);
    join_none
    n = 0;
    do begin
      tick();
      n++;
      foreach (cl[i]) begin
        int unsigned c;
        c = cl[i];
        if (!env.pmu_vif.clk_qreqn[c] && cq_p[c] && t_cq_fall[c] < 0.0) begin
          t_cq_fall[c] = edge_t();
          check(dev_quiet(d), $sformatf(
                "%s: clock %0d QREQn fell with a device not quiescent", what, c));
        end
        if (!env.pmu_vif.clk_qacceptn[c] && ca_p[c] && t_ca_fall[c] < 0.0)
          t_ca_fall[c] = $realtime - 1.0 - AON_NS / 2.0;
      end
      if (env.pmu_vif.iso_en[d] && !iso_p && t_iso_rise < 0.0) t_iso_rise = edge_t();
      if (((~env.pmu_vif.lgc_seg_en[d] & le_p) != '0 || (~env.pmu_vif.ram_seg_en[d] & re_p) != '0)
          && t_seg_fall < 0.0)
        t_seg_fall = edge_t();
      cq_p  = env.pmu_vif.clk_qreqn;
      ca_p  = env.pmu_vif.clk_qacceptn;
      le_p  = env.pmu_vif.lgc_seg_en[d];
      re_p  = env.pmu_vif.ram_seg_en[d];
      iso_p = env.pmu_vif.iso_en[d];
    end while (!(n > 20 && env.mon.settled[d] == 0 && env.mon.rec[d] == null) && n < 4000);
    check(env.mon.settled[d] == 0, $sformatf("%s: the domain did not reach OFF", what));
    settle(what);
    t_end = $realtime;
    check(t_iso_rise >= 0.0, $sformatf("%s: isolation never rose", what));
    check(t_seg_fall >= 0.0, $sformatf("%s: no segment enable fell", what));
    foreach (cl[i]) begin
      int unsigned c;
      realtime     last;
      c    = cl[i];
      last = env.pmu_vif.gclk_rise_t[c];
      check(t_cq_fall[c] >= 0.0 && t_ca_fall[c] >= 0.0 && t_ca_fall[c] < t_iso_rise, $sformatf(
            "%s: clock %0d QREQn fall %.3f ns, QACCEPTn fall %.3f ns, isolation on %.3f ns",
            what,
            c,
            t_cq_fall[c],
            t_ca_fall[c],
            t_iso_rise
            ));
      check(last + per[c] <= t_iso_rise + TOL_NS, $sformatf(
            {
              "%s: clock %0d still toggling at isolation on (%.3f ",
              "ns; last edge %.3f ns, period %.3f ns)"
            },
            what,
            c,
            t_iso_rise,
            last,
            per[c]
            ));
      check(last < t_seg_fall, $sformatf(
            "%s: clock %0d toggled at %.3f ns, after the first segment enable fell (%.3f ns)",
            what,
            c,
            last,
            t_seg_fall
            ));
      // Gate latency of the domain stop: no rising edge later than four aon_clk periods after
      // QACCEPTn fell on a source of 200 MHz or faster (any ratio), four source periods on a
      // slower source
      if (t_ca_fall[c] >= 0.0) begin
        realtime lim;
        lim = (src_per[c] <= AON_NS + TOL_NS) ? 4.0 * AON_NS : 4.0 * src_per[c];
        check(last - t_ca_fall[c] <= lim + TOL_NS, $sformatf(
              "%s: clock %0d: rising edge %.3f ns after QACCEPTn fell, limit %.3f ns",
              what,
              c,
              last - t_ca_fall[c],
              lim
              ));
        $display("%s", $sformatf(
                           {"GATE LATENCY %s: clock %0d period %.3f ns: last rising edge %.3f ns ",
                            "= %.2f aon_clk cycles after QACCEPTn fell (limit %.2f)"}, what, c,
                             per[c], last - t_ca_fall[c], (last - t_ca_fall[c]) / AON_NS,
                             lim / AON_NS));
      end
    end
    max_rst = -1.0;
    foreach (rl[i]) begin
      int unsigned r;
      r = rl[i];
      check(rst_n_fall[r] == 1 && rst_n_rise[r] == 0, $sformatf(
            "%s: reset domain %0d: %0d assertions, %0d releases",
            what,
            r,
            rst_n_fall[r],
            rst_n_rise[r]
            ));
      check(rst_fall_t[r] >= t_iso_rise + ISO_DLY * AON_NS - TOL_NS, $sformatf(
            {
              "%s: reset domain %0d asserted at %.3f ns, isolation on ",
              "at %.3f ns, STEP_ISO delay %0d cycles"
            },
            what,
            r,
            rst_fall_t[r],
            t_iso_rise,
            ISO_DLY
            ));
      if (rst_fall_t[r] > max_rst) max_rst = rst_fall_t[r];
    end
    check(t_seg_fall > t_iso_rise && t_seg_fall > max_rst, $sformatf(
          "%s: first segment enable fell at %.3f ns, isolation on %.3f ns, reset asserted %.3f ns",
          what,
          t_seg_fall,
          t_iso_rise,
          max_rst
          ));
    $display("%s", $sformatf({"ORDER %s: clocks stopped, isolation on %.1f, reset ",
                              "asserted by %.1f, first segment off %.1f ns"}, what, t_iso_rise,
                               max_rst, t_seg_fall));
  endtask

  task body();
    int unsigned doms[$];
    env.watchdog_cycles = 80000;
    setup_default();
    env.drv.set_clk_behaviour(0, 1, 3, 1'b0);
    start_rst_recorder();
    if (NUM_PD > 8) doms = '{0, 13, 20};
    else doms = '{0, 1, 2};
    foreach (doms[i]) begin
      int unsigned d;
      int unsigned cl[$];
      d = doms[i];
      // Every step delay STEP_DLY ticks, STEP_ISO ISO_DLY
      env.wr(env.regs.pd_addr(d, PD_DLY0), {4{8'(STEP_DLY)}});
      env.wr(env.regs.pd_addr(d, PD_DLY1), {4{8'(STEP_DLY)}});
      env.wr(env.regs.pd_addr(d, PD_DLY2), {4{8'(STEP_DLY)}});
      env.wr(env.regs.pd_addr(d, PD_DLY3), {8'(ISO_DLY), {3{8'(STEP_DLY)}}});
      dom_clocks(d, cl);
      foreach (cl[k]) begin
        int unsigned s;
        int unsigned m;
        bit          ok;
        s = (k + d) % (NUM_PLL + 1);
        m = (k + i) % 3;
        set_clk(cl[k], s, m, 1'b0, 0);
        wait_clk_cfg(cl[k], s, m, ok);
        begin
          automatic int unsigned cc = cl[k];
          fork
            first_edge_watch(cc);
          join_none
        end
      end
    end
    for (int rep = 0; rep < 2; rep++) begin
      foreach (doms[i]) begin
        go_on(doms[i], rep);
        go_off(doms[i], rep);
      end
    end
  endtask
endclass
