// Base of the PLL manager, DVFS controller and thermal manager tests: starts the unit checker
// after power-on reset, checks that the unit ranges answer (a range that returns PSLVERR means
// the unit is not integrated: the test fails), and gives register helpers that keep the
// reference models informed, power-up of the DVFS domains' power domains with their clocks on
// the domain's PLL, waits on the models' settled states, and the final comparison of every
// status and event register. Expected values come from the reference models.
class arp_pdt_base extends arp_test_base;

  arp_pdt_checker chk;
  bit             units_ok;

  function new(arp_env env, string name);
    super.new(env, name);
    chk      = new(env);
    units_ok = 1'b0;
  endfunction

  virtual task pdt_body();
  endtask

  task body();
    pdt_setup();
    probe_units();
    if (units_ok) begin
      chk.start();
      pdt_body();
      env.wait_cycles(50);
      chk.check_regs("end of test");
      $display("PDT READS %s: %0d thermal register reads repeated (value changing at the read)",
               name, chk.n_th_reread);
      $display("PDT CLOCKS %s: %0d clock intervals checked for source and ratio, %0d against %s",
               name, chk.clk.n_checked, chk.n_volt_checked, "the rail");
    end
    n_local_errors += chk.total_errors();
  endtask

  // The common set-up of the top-level tests (devices answering within a few cycles, every clock
  // device busy, switches acknowledging after a few cycles, every clock on the reference clock at
  // ratio 1), without a PLL bring-up: these tests start the PLLs themselves, with the models
  // following every request
  task pdt_setup();
    env.rd(16'h0000);
    env.drv.set_dev_behaviour(0, 0, 3);
    env.drv.set_brg_behaviour(0, 0, 2);
    env.drv.set_clk_behaviour(0, 0, 2, 1'b0);
    env.drv.set_seg_behaviour(2, 6, 1, 4);
    for (int c = 0; c < NUM_CLK; c++) env.wr(env.regs.clk_addr(c, 0), 32'h0000_0000);
  endtask

  // A read of each unit range: PSLVERR means the range is unmapped (unit not integrated)
  task probe_units();
    arp_apb_txn        t;
    logic       [15:0] a [3];
    string             nm[3];
    a = '{
        chk.regs.pll_glb_addr(arp_pdt_regs::PLL_TIMING),
        chk.regs.dvfs_addr(0, arp_pdt_regs::DVFS_TIMING),
        chk.regs.th_addr(arp_pdt_regs::TH_CTRL)
    };
    nm = '{"PLL manager", "DVFS controller", "thermal manager"};
    units_ok = 1'b1;
    foreach (a[i]) begin
      t         = new(1'b0, a[i]);
      t.chk_err = 1'b0;
      env.apb.xfer(t, 1'b0);
      if (t.err) begin
        units_ok = 1'b0;
        check(1'b0, $sformatf("%s range 0x%04h answers PSLVERR: unit not integrated", nm[i], a[i]));
      end
    end
  endtask

  // ---- PLL --------------------------------------------------------------------------------
  task pll_timing(int unsigned lock_timeout, int unsigned min_off, int unsigned retries,
                  int unsigned filter);
    chk.uwr(chk.regs.pll_glb_addr(arp_pdt_regs::PLL_TIMING), {
            4'(filter), 4'(retries), 8'(min_off), 16'(lock_timeout)});
  endtask

  task pll_ctrl(int unsigned p, bit enable, logic [7:0] cfg);
    chk.uwr(chk.regs.pll_addr(p, arp_pdt_regs::PLL_CTRL), {16'd0, cfg, 7'd0, enable});
    chk.pll.sw_write(p, enable, cfg);
  endtask

  task pll_evt_clear(logic [31:0] bits);
    chk.uwr(chk.regs.pll_glb_addr(arp_pdt_regs::PLL_EVT), bits);
    chk.pll.clear_evt(bits);
  endtask

  task pll_cmd_clear_loss(int unsigned p);
    chk.uwr(chk.regs.pll_addr(p, arp_pdt_regs::PLL_CMD), 32'h1);
    chk.pll.clear_loss_cnt(p);
  endtask

  // Waits until the model has PLL p settled in state s (P_OFF, P_LOCKED or P_ERROR)
  task wait_pll(int unsigned p, arp_pll_ref::st_e s, int unsigned timeout, string what);
    string w;
    w = $sformatf("%s: PLL %0d settled in %s", what, p, s.name());
    `ARP_WAIT_UNTIL(chk.pll.st[p] == s && chk.pll.settled(p), timeout, w)
  endtask

  task pll_start(int unsigned p, logic [7:0] cfg, string what);
    pll_ctrl(p, 1'b1, cfg);
    wait_pll(p, arp_pll_ref::P_LOCKED, 4000, what);
  endtask

  // ---- DVFS -------------------------------------------------------------------------------
  task opp(int unsigned k, int unsigned i, logic [7:0] vcode, logic [7:0] pcfg,
           int unsigned div_m1);
    chk.uwr(chk.regs.opp_addr(k, i), {12'd0, 4'(div_m1), pcfg, vcode});
  endtask

  task dvfs_timing(int unsigned k, int unsigned settle, int unsigned timeout);
    chk.uwr(chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_TIMING), {16'(timeout), 16'(settle)});
  endtask

  task dvfs_req(int unsigned k, int unsigned i);
    chk.uwr(chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_REQ), 32'(i));
    chk.dvfs.set_req(k, i);
  endtask

  task dvfs_clear_fault(int unsigned k);
    chk.uwr(chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_CMD), 32'h1);
    chk.dvfs.fault_clear(k);
  endtask

  task dvfs_evt_clear(int unsigned k, logic [1:0] bits);
    chk.uwr(chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_EVT), 32'(bits));
    chk.dvfs.evt[k] &= ~bits;
  endtask

  task wait_dvfs(int unsigned k, int unsigned timeout, string what);
    string w;
    w = $sformatf("%s: DVFS %0d settled", what, k);
    env.drv.wait_begin(w);
    for (int unsigned n = 0; n < timeout && !chk.dvfs.settled(k); n++) env.wait_cycles(1);
    env.drv.wait_end(w);
    if (!chk.dvfs.settled(k)) begin
      wait_expired(w, timeout, $sformatf(
                   "model volt %0d freq %0d target %0d, %s",
                   chk.dvfs.volt[k],
                   chk.dvfs.freq[k],
                   chk.dvfs.eff(
                       k
                   ),
                   chk.dvfs.st[k].name()
                   ));
    end
  endtask

  // The power domains of DVFS domain k ON, its clocks on the domain's PLL at ratio div_m1, and
  // the clock monitors' limits set for every point of the table and the reference clock.
  task dvfs_power_up(int unsigned k, int unsigned div_m1 = 15);
    for (int c = 0; c < NUM_CLK; c++) begin
      if (clk_dvfs(c) != k) continue;
      env.wr(env.regs.clk_addr(c, 0), {24'd0, 4'(div_m1), 4'(1 + dvfs_pll(k))});
    end
    clk_limits(k);
    for (int d = 0; d < NUM_PD; d++) if (d / 2 == k) req(d, 3);
    settle($sformatf("DVFS %0d power domains ON", k));
  endtask

  // Clock monitor limits of the clocks of DVFS domain k: the shortest phase of any ratio on
  // the PLL or the reference clock, and a run window for ratio 16 on the reference clock
  function void clk_limits(int unsigned k);
    real ph;
    ph = src_period_ps(1 + dvfs_pll(k)) / 2000.0;
    if (REF_PERIOD_PS / 2000.0 < ph) ph = REF_PERIOD_PS / 2000.0;
    for (int c = 0; c < NUM_CLK; c++) begin
      if (clk_dvfs(c) != k) continue;
      if (ph < env.pmu_vif.gclk_min_phase[c]) env.pmu_vif.gclk_min_phase[c] = ph;
      env.mon.set_clk_period(c, 16 * REF_PERIOD_PS);
    end
  endfunction

  // ---- Thermal ----------------------------------------------------------------------------
  task th_ctrl(logic [7:0] en, int unsigned k);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_CTRL), {21'd0, 3'(k), en});
    chk.therm.ctrl_written();
  endtask

  task th_period(int unsigned period, int unsigned timeout);
    chk.therm.period_written(chk.therm.period());
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_PERIOD), {16'(timeout), 16'(period)});
  endtask

  task ts_thr(int unsigned s, int unsigned warm, int unsigned hot, int unsigned crit);
    chk.uwr(chk.regs.ts_addr(s, arp_pdt_regs::TS_THR), {6'd0, 10'(hot), 6'd0, 10'(warm)});
    chk.uwr(chk.regs.ts_addr(s, arp_pdt_regs::TS_CRIT), 32'(crit));
  endtask

  task ts_hyst(int unsigned s, int unsigned wb, int unsigned hb, int unsigned cb);
    chk.uwr(chk.regs.ts_addr(s, arp_pdt_regs::TS_HYST), {8'd0, 8'(cb), 8'(hb), 8'(wb)});
  endtask

  task th_map(logic [31:0] m);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_MAP), m);
    chk.therm.update_caps();
  endtask

  task th_cap(int unsigned k, int unsigned warm, int unsigned hot);
    logic [31:0] v;
    v         = chk.regs.get_rw(chk.regs.th_addr(arp_pdt_regs::TH_CAP));
    v[8*k+:8] = {4'(hot), 4'(warm)};
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_CAP), v);
    chk.therm.update_caps();
  endtask

  task th_evt_clear(logic [31:0] e0, logic [31:0] e1);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EVT0), e0);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EVT1), e1);
    chk.therm.evt0 &= ~e0;
    chk.therm.evt1 &= ~e1;
  endtask

  // Waits until sensor s has produced n more averages (the model's count)
  task wait_avgs(int unsigned s, int unsigned n, int unsigned timeout, string what);
    int unsigned n0;
    int unsigned i;
    string       w;
    n0 = chk.therm.n_avg[s];
    w  = $sformatf("%s: %0d averages of sensor %0d", what, n, s);
    env.drv.wait_begin(w);
    for (i = 0; i < timeout && chk.therm.n_avg[s] < n0 + n; i++) env.wait_cycles(1);
    env.drv.wait_end(w);
    if (chk.therm.n_avg[s] < n0 + n) begin
      wait_expired(w, timeout, $sformatf("%0d averages", chk.therm.n_avg[s] - n0));
    end
  endtask

  // Compares TS_STATUS of sensor s with the model's value in effect at the read (the checker's
  // th_read: repeated while the value in effect at the read's sampling is not defined)
  task check_ts(int unsigned s, string what);
    logic [31:0] r;
    logic [31:0] e;
    logic [31:0] m;
    bit          ok;
    chk.th_read(s, chk.regs.ts_addr(s, arp_pdt_regs::TS_STATUS), r, ok);
    chk.therm.ts_status(s, e, m);
    if (ok) begin
      check(((r ^ e) & m) == 0, $sformatf(
            "%s: TS_STATUS[%0d] 0x%08h, expected 0x%08h", what, s, r, e));
    end
  endtask

  // ---- Clocks -----------------------------------------------------------------------------
  // The acknowledge timeout register (specification: registers, global registers)
  localparam logic [15:0] REG_ACK_TIMEOUT = 16'h004C;
  localparam realtime TOL_NS = 0.002;

  // Clocks outside every DVFS domain, used to watch PLLs that no DVFS domain uses
  function void free_clocks(ref int unsigned q[$]);
    q.delete();
    for (int unsigned c = 0; c < NUM_CLK; c++) if (clk_dvfs(c) < 0) q.push_back(c);
  endfunction

  // Clock c on source src (0 reference, 1 + p PLL p) at ratio div_m1 + 1; the run window allows
  // for the reference clock, on which a clock of a PLL runs until the PLL is locked
  task clk_set(int unsigned c, int unsigned src, int unsigned div_m1);
    env.wr(env.regs.clk_addr(c, 0), {24'd0, 4'(div_m1), 4'(src)});
    env.mon.set_clk_period(c, REF_PERIOD_PS * (div_m1 + 1));
  endtask

  // Measures n periods of clock c; each must be exp_ns. Fails after a time-out without edges.
  task check_period(int unsigned c, realtime exp_ns, int unsigned n, string what);
    realtime t0;
    realtime t1;
    bit      to;
    string   w;
    w  = $sformatf("%s: %0d periods of clock %0d", what, n, c);
    to = 1'b0;
    env.drv.wait_begin(w);
    fork
      begin : isolate
        fork
          begin
            @(posedge env.pmu_vif.gclk[c]);
            t0 = $realtime;
            for (int unsigned i = 0; i < n; i++) begin
              @(posedge env.pmu_vif.gclk[c]);
              t1 = $realtime;
              check(t1 - t0 > exp_ns - TOL_NS && t1 - t0 < exp_ns + TOL_NS, $sformatf(
                    "%s: clock %0d period %.3f ns, expected %.3f ns", what, c, t1 - t0, exp_ns));
              t0 = t1;
            end
          end
          begin
            #((n + 2) * exp_ns * 1ns + 100ns);
            to = 1'b1;
          end
        join_any
        disable fork;
      end
    join
    env.drv.wait_end(w);
    check(!to, $sformatf("%s: clock %0d does not toggle (expected period %.3f ns)", what, c, exp_ns
          ));
  endtask

  // Waits (up to timeout aon_clk cycles) until clock c runs at period exp_ns, then checks it
  task wait_period(int unsigned c, realtime exp_ns, int unsigned timeout, string what);
    bit      found;
    realtime last;
    realtime per;
    string   w;
    w     = $sformatf("%s: clock %0d at period %.3f ns", what, c, exp_ns);
    found = 1'b0;
    last  = -1.0;
    per   = 0.0;
    env.drv.wait_begin(w);
    fork
      begin : isolate
        fork
          begin
            forever begin
              @(posedge env.pmu_vif.gclk[c]);
              if (last >= 0.0) per = $realtime - last;
              last = $realtime;
              if (per > exp_ns - TOL_NS && per < exp_ns + TOL_NS) begin
                found = 1'b1;
                break;
              end
            end
          end
          begin
            repeat (timeout) @(posedge env.pmu_vif.aon_clk);
          end
        join_any
        disable fork;
      end
    join
    env.drv.wait_end(w);
    check(found, $sformatf(
          "%s: clock %0d not at period %.3f ns after %0d cycles (last %.3f)",
          what,
          c,
          exp_ns,
          timeout,
          per
          ));
    if (found) check_period(c, exp_ns, 3, what);
  endtask

  // ---- PLL clock stop ---------------------------------------------------------------------
  bit stop_drv_on[NUM_PLL];

  // From now on PLL p's output clock holds while its model says so (stop_unlocked)
  task start_stop_driver(int unsigned p);
    stop_drv_on[p] = 1'b1;
    fork
      begin
        while (stop_drv_on[p]) begin
          @(negedge env.pmu_vif.aon_clk);
          #(1ps);
          env.pmu_vif.pll_stop[p] = env.drv.pll[p].stop;
        end
        env.pmu_vif.pll_stop[p] = 1'b0;
      end
    join_none
  endtask

  // Run window of clock c for a PLL that may stop under it: until the forced release (two
  // acknowledge timeouts) or the relock, whichever is later, plus margin
  function void stop_win(int unsigned c, int unsigned ack_timeout, int unsigned lock_max);
    env.mon.run_win[c] = (2 * ack_timeout + 2 * lock_max + 200) * AON_PERIOD_PS / 1000.0;
  endfunction

  task end_stop_driver(int unsigned p);
    stop_drv_on[p] = 1'b0;
    env.wait_cycles(2);
  endtask

  // ---- DVFS set-up ------------------------------------------------------------------------
  // DVFS domain k ready: its PLL locked at setting pcfg, the table at its reset values with
  // setting pcfg in every point (voltage code rising and ratio falling with the index), settle
  // and timeout, regulator model delays, power domains ON with the clocks on the PLL.
  task dvfs_setup(int unsigned k, logic [7:0] pcfg, int unsigned settle_c = 8,
                  int unsigned timeout_c = 400, int unsigned ack_min = 2,
                  int unsigned ack_max = 12);
    pll_start(dvfs_pll(k), pcfg, $sformatf("DVFS %0d PLL", k));
    for (int i = 0; i < NUM_OPP; i++) opp(k, i, 8'(8'h40 + 8 * i), pcfg, NUM_OPP - 1 - i);
    dvfs_timing(k, settle_c, timeout_c);
    env.drv.vreg[k].ack_min = ack_min;
    env.drv.vreg[k].ack_max = ack_max;
    env.drv.vreg[k].rel_min = 1;
    env.drv.vreg[k].rel_max = ack_max / 2 + 1;
    dvfs_power_up(k);
  endtask

  // Requests point i of domain k and waits until the model has the domain settled there;
  // the representative clock then runs at the point's ratio on the PLL
  task dvfs_go(int unsigned k, int unsigned i, string what, int unsigned timeout = 6000);
    dvfs_req(k, i);
    wait_dvfs(k, timeout, what);
    if (chk.rep_clk[k] >= 0 && chk.dvfs.at_target(k) && chk.dvfs.owned[k]) begin
      wait_period(chk.rep_clk[k], src_period_ps(1 + dvfs_pll(k)) * (chk.dvfs.div_m1(
                  k, chk.dvfs.eff(k)) + 1) / 1000.0, 400, what);
      wait_dvfs_clocks(k, chk.dvfs.eff(k), what);
    end
  endtask

  // Waits until the clock check has compared n intervals of clock c at the period exp_ns (the
  // expected value of the test, from the specification; the check's own, from the models, must
  // agree); fails after timeout cycles
  task wait_clk_checked(int unsigned c, realtime exp_ns, int unsigned n, int unsigned timeout,
                        string what);
    int unsigned i;
    string       w;
    w = $sformatf("%s: clock %0d checked %0d times at period %.3f ns", what, c, n, exp_ns);
    env.drv.wait_begin(w);
    for (
        i = 0;
        i < timeout && !(chk.clk.exp_ns[c] > exp_ns - TOL_NS &&
         chk.clk.exp_ns[c] < exp_ns + TOL_NS && chk.clk.n_ok[c] >= n);
        i++
    ) begin
      env.wait_cycles(1);
    end
    env.drv.wait_end(w);
    if (i >= timeout) begin
      wait_expired(
          w, timeout, $sformatf(
          "the check's expectation %.3f ns and count %0d", chk.clk.exp_ns[c], chk.clk.n_ok[c]));
    end
  endtask

  // Every clock of DVFS domain k whose power domain is ON: checked at the point's ratio on the
  // domain's PLL
  task wait_dvfs_clocks(int unsigned k, int unsigned i, string what);
    for (int unsigned c = 0; c < NUM_CLK; c++) begin
      if (clk_dvfs(c) != k || env.mon.settled[clk_pd(c)] != 3) continue;
      wait_clk_checked(c, src_period_ps(1 + dvfs_pll(k)) * (chk.dvfs.div_m1(k, i) + 1) / 1000.0, 3,
                       400, what);
    end
  endtask

  // The steps the model followed since the last call, as "V3 F3"
  function string steps(int unsigned k);
    string s;
    s = chk.dvfs.log_str(k);
    chk.dvfs.log[k].delete();
    return s;
  endfunction

  // ---- Thermal set-up ---------------------------------------------------------------------
  // Sampling period and timeout, sensor models answering after 2 to 6 cycles at temperature
  // temp, thresholds warm / hot / crit with bands of 16, every sensor enabled with 2^k samples
  task therm_setup(logic [7:0] en, int unsigned k, int unsigned period, int unsigned timeout,
                   int temp, int unsigned warm = 500, int unsigned hot = 600,
                   int unsigned crit = 1000);
    th_period(period, timeout);
    for (int s = 0; s < NUM_SENSOR; s++) begin
      env.drv.ts[s].ack_min = 2;
      env.drv.ts[s].ack_max = 6;
      env.drv.ts[s].set_temp(temp);
      ts_thr(s, warm, hot, crit);
      ts_hyst(s, 16, 16, 16);
    end
    th_ctrl(en, k);
  endtask

  // ---- After the thermal trip -------------------------------------------------------------
  // A queue write to domain d while frozen (specification: thermal manager, emergency sequence,
  // after the trip) is accepted and dropped: 300 cycles later PD_STATUS shows the same mode, an
  // empty queue and no transition (the checker fails on any request of one at the pins)
  task trip_queue_write(int unsigned d, int m, string what);
    logic [31:0] v0;
    logic [31:0] v;
    env.read(env.regs.pd_addr(d, PD_STATUS), v0, 1'b0);
    req(d, m);
    env.wait_cycles(300);
    env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
    check(
        v[PD_ST_CUR_LSB+:2] == v0[PD_ST_CUR_LSB+:2] && v[PD_ST_QLEVEL_LSB+:4] == 0 &&
              !v[PD_ST_BUSY],
        $sformatf(
        "%s: PD_STATUS[%0d] 0x%08h (before the write 0x%08h): %s",
        what,
        d,
        v,
        v0,
        "expected the same mode, an empty queue, not busy"
        ));
  endtask

  function logic [7:0] all_sensors();
    return 8'((1 << NUM_SENSOR) - 1);
  endfunction
endclass
