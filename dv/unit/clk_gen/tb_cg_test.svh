// Test of one arp_clk_gen: aon_clk 200 MHz; the reference clock 100 to 250 MHz, PLL 1 400 to
// 625 MHz, the other PLLs 100 to 625 MHz, all with random start phases. After reset a random
// sequence of operations, each on a running clock:
// - ratio change on the same source, source change (with or without a ratio change), the same
//   setting again; each waits for cfg_ready and then checks 4 output periods at the new rate;
// - source change with the old source stopped (high or low) first: the aon side raises
//   force_rel after the timeout and the change must complete; the old source restarts after;
// - gate sequences: close (gate_arm, then QACCEPTn falls at a random time: clk_o stops within
//   the latency bound, clk_free_o keeps running, gate_open falls), open (gate_arm falls: clk_o
//   resumes, gate_open rises), exit (QACCEPTn rises); a deny (gate_arm with QACCEPTn held
//   high: the clock never stops); QACCEPTn low with gate_arm low (the gate stays open).
// Gate close bound (specification, clock generator gate): the last rising edge of clk_o comes at
// most 4 source cycles after QACCEPTn falls, whatever the ratio, which on a source of 200 MHz or
// faster is the target of 4 aon_clk cycles. Some gate closes run on PLL 1 (400 to 625 MHz) at a
// random ratio; the largest latency seen on sources of 200 MHz and faster is reported. Plusarg
// +mix=all (default), run (no stopped source) or stop (every other operation stops the old source).
// Plusarg +por_stop: the power-on corner: source 0 (the reset selection) is held from before
// power-on reset until the first change, a switch to PLL 1 at a ratio of 2 to 16, has completed
// (forced release allowed), so the switch leaves a source that has not run since power-on reset;
// every phase of it must still be at least the shorter phase of the reset setting and the new
// one.
// Plusarg +stuck=<1|2|3> (with +por_stop): the stopped-source cases of the configuration
// sequencer's bounded waits (clock generator microarchitecture, "Bounded progress" and the
// SW_PARK state) instead of the random mix. The first change leaves source 0, stopped since
// before power-on reset, for source 1 that has stopped before the request with a ratio increase
// (1), with the ratio unchanged (2), or that stops a few aon_clk cycles after the change is taken
// (3). Then, in random order from a running setting: a ratio change on a stopped source; a
// switch from a stopped source onto a stopped one, without and with a ratio increase; a switch
// whose new source stops soon after it, with a ratio decrease; a parked ratio change and a parked
// switch whose source then runs again. Each such change must return cfg_ready within the
// specification's bound of 8 max(T, 1024) plus 64 aon_clk cycles (the bench's forced release
// comes one cycle after the timeout, so 8 max(T + 1, 1024) + 64 with T the bench's timeout, 1024
// covering the stopped-source decision); a parked change
// whose source runs again must resume and reach its setting (every phase checked once steady);
// after each case a change onto a running source completes with its phases checked.
class tb_cg_test;
  string           name;
  virtual tb_cg_if vif;
  int unsigned     num_src;
  int unsigned     n_ops;
  tb_clk_src       src                                                         [16];
  tb_clk_src       aon;
  tb_cg_div_model  model;
  tb_cg_mon        mon;
  tb_cg_aon        drv;
  longint          aon_per;
  int              cur_src;
  int unsigned     cur_div_m1;
  int unsigned     n_fast_close;
  int unsigned     n_close;
  int unsigned     n_stopped;
  int unsigned     n_changes;
  longint          max_fast_latency;
  real             max_src_latency;  // in source cycles, over every gate close
  int unsigned     n_stuck;
  int unsigned     n_resumed;
  int unsigned     max_stuck_cycles;

  function new(string name, virtual tb_cg_if vif, virtual tb_src_clk_if cvif, int unsigned num_src,
               int unsigned n_ops);
    this.name    = name;
    this.vif     = vif;
    this.num_src = num_src;
    this.n_ops   = n_ops;
    aon_per      = 5000;
    model        = new(num_src);
    for (int s = 0; s < num_src; s++) begin
      longint per;
      if (s == 0 && $value$plusargs("src0_ps=%d", per)) per = 2 * (per / 2);  // fixed, even
      else if (s == 0) per = 2 * urand_range(2000, 5000);  // reference 100 to 250 MHz
      else if (s == 1) per = 2 * urand_range(800, 1250);  // PLL 400 to 625 MHz
      else per = 2 * urand_range(800, 5000);  // PLL 100 to 625 MHz
      src[s]       = new(cvif, s, per / 2, per / 2, urand_range(0, 10000));
      model.src[s] = src[s];
      $display("%s: source %0d period %0d ps", name, s, per);
    end
    aon              = new(cvif, 15, aon_per / 2, aon_per / 2, urand_range(0, 5000));
    mon              = new(name, vif, model);
    drv              = new(name, vif, mon);
    cur_src          = 0;
    cur_div_m1       = 0;
    n_fast_close     = 0;
    n_close          = 0;
    n_stopped        = 0;
    n_changes        = 0;
    max_fast_latency = 0;
    max_src_latency  = 0.0;
    n_stuck          = 0;
    n_resumed        = 0;
    max_stuck_cycles = 0;
  endfunction

  function longint out_per();
    return model.period(cur_src, cur_div_m1 + 1);
  endfunction

  // Gate bounds for the current setting. Close: the specification's at most 4 source cycles from
  // the pin to the last passing rising edge (the gate enable's synchronizer and register run on
  // the mux output), any ratio; within the target of 4 aon_clk cycles on a source at or above
  // aon_clk. Open: 6 output periods plus 6 aon_clk cycles (no figure in the specification).
  function void set_gate_bounds();
    mon.close_bound = 4 * model.src[cur_src].period_ps();
    mon.open_bound  = 6 * out_per() + 6 * aon_per;
  endfunction

  task aon_cycles(int unsigned n);
    repeat (n) @(posedge vif.aon_clk);
  endtask

  // Waits until the monitor is in steady state and checks at least 3 rising edges of clk_free_o
  // in 4 output periods (plus one for the period in flight).
  task check_running(string what);
    longint r0;
    longint t0 = now_ps();
    while (mon.state != tb_cg_mon::STEADY) begin
      if (now_ps() - t0 > 4 * model.period(cur_src, 16) + 100000) begin
        check_fail($sformatf("%s: %s: clk_free_o not in steady state", name, what));
        return;
      end
      delay_ps(100);
    end
    r0 = mon.n_free_rise;
    delay_ps(5 * out_per());
    if (mon.n_free_rise - r0 < 3)
      check_fail($sformatf(
                 "%s: %s: %0d rising edges of clk_free_o in 5 output periods",
                 name,
                 what,
                 mon.n_free_rise - r0
                 ));
  endtask

  task change(int s, int unsigned div_m1, string what);
    drv.configure(s, div_m1);
    cur_src    = s;
    cur_div_m1 = div_m1;
    n_changes++;
    check_running(what);
  endtask

  // Source change with the old source stopping at a random level: before the change is
  // requested (the switch must then need force_rel), or up to three of its periods after the
  // change was accepted (mid-switch). The change must complete; the old source restarts after.
  task stopped_change();
    int          a = cur_src;
    int          b = urand_range(0, num_src - 1);
    bit          level = $urandom % 2;
    bit          stop_first = $urandom % 2;
    int unsigned div_m1 = $urandom % 16;
    int unsigned f0 = drv.n_force;
    if (b == a) b = (a + 1) % num_src;
    src[a].stop_level = level;
    drv.force_allowed = 1'b1;
    if (stop_first) begin
      src[a].stop_req = 1'b1;
      wait (src[a].stopped);
      delay_ps(urand_range(0, 3000));
    end else begin
      drv.stop_src   = src[a];
      drv.stop_delay = urand_range(0, 3 * src[a].period_ps());
    end
    $display("%s: [%0d ps] switch from source %0d (stopping %s, %s) to source %0d ratio %0d", name,
             now_ps(), a, level ? "high" : "low", stop_first ? "before the request" : "mid-switch",
             b, div_m1 + 1);
    drv.configure(b, div_m1);
    cur_src    = b;
    cur_div_m1 = div_m1;
    if (stop_first && drv.n_force == f0)
      check_fail($sformatf("%s: switch from stopped source %0d completed without force_rel", name, a
                 ));
    drv.force_allowed = 1'b0;
    drv.stop_src      = null;
    src[a].stop_req   = 1'b0;
    n_stopped++;
    check_running("after a switch from a stopped source");
  endtask

  // Close, open and exit of the gate at the current setting.
  task gate_cycle();
    longint t0;
    longint r0;
    longint slow;
    set_gate_bounds();
    slow = (out_per() > aon_per) ? out_per() : aon_per;
    @(posedge vif.aon_clk);
    vif.ctl.gate_arm <= 1'b1;
    delay_ps(urand_range(aon_per / 2, 20 * aon_per));
    vif.qacceptn                = 1'b0;
    t0                          = now_ps();
    mon.t_cond                  = t0;
    mon.last_o_rise_after_close = -1;
    mon.close_cond              = 1'b1;
    delay_ps(mon.close_bound + 2 * out_per());
    r0 = mon.n_free_rise;
    delay_ps(4 * out_per());
    if (mon.n_free_rise - r0 < 3)
      check_fail($sformatf("%s: clk_free_o stopped with the gate closed", name));
    if (mon.last_o_rise_after_close >= 0 &&
        real'(mon.last_o_rise_after_close - t0) / real'(model.src[cur_src].period_ps()) >
        max_src_latency)
      max_src_latency = real'(mon.last_o_rise_after_close - t0) /
          real'(model.src[cur_src].period_ps());
    // A close on a fast source counts whether or not an edge passed after QACCEPTn fell (on a
    // divided clock the gate may close before the next rising edge)
    if (model.src[cur_src].period_ps() <= aon_per) begin
      n_fast_close++;
      if (mon.last_o_rise_after_close - t0 > max_fast_latency)
        max_fast_latency = mon.last_o_rise_after_close - t0;
    end
    n_close++;
    t0 = now_ps();
    while (vif.sts.gate_open !== 1'b0) begin
      if (now_ps() - t0 > 8 * slow) begin
        check_fail($sformatf("%s: gate_open still high with clk_o stopped", name));
        break;
      end
      @(posedge vif.aon_clk);
    end
    aon_cycles(urand_range(1, 20));
    // open: gate_arm falls, QACCEPTn stays low
    @(posedge vif.aon_clk);
    vif.ctl.gate_arm <= 1'b0;
    #0;
    mon.close_cond = 1'b0;
    mon.t_cond     = now_ps();
    t0             = now_ps();
    r0             = mon.n_o_rise;
    delay_ps(mon.open_bound);
    if (mon.n_o_rise == r0)
      check_fail($sformatf("%s: clk_o did not resume after gate_arm fell", name));
    while (vif.sts.gate_open !== 1'b1) begin
      if (now_ps() - t0 > mon.open_bound + 8 * slow) begin
        check_fail($sformatf("%s: gate_open low with the gate open", name));
        break;
      end
      @(posedge vif.aon_clk);
    end
    delay_ps(urand_range(0, 10 * aon_per));
    vif.qacceptn = 1'b1;  // exit; the open condition continues
    delay_ps(4 * out_per());
  endtask

  // gate_arm with QACCEPTn held high (a deny): the clock never stops.
  task gate_deny();
    set_gate_bounds();
    @(posedge vif.aon_clk);
    vif.ctl.gate_arm <= 1'b1;
    delay_ps(mon.open_bound + 4 * out_per());
    @(posedge vif.aon_clk);
    vif.ctl.gate_arm <= 1'b0;
    delay_ps(2 * out_per());
  endtask

  // QACCEPTn low with gate_arm low: the clock never stops.
  task qaccept_no_arm();
    set_gate_bounds();
    delay_ps(urand_range(0, aon_per));
    vif.qacceptn = 1'b0;
    delay_ps(mon.open_bound + 4 * out_per());
    vif.qacceptn = 1'b1;
    delay_ps(2 * out_per());
  endtask

  // A source at or above aon_clk: PLL 1 (400 to 625 MHz) at a random ratio.
  task fast_gate_cycle();
    int unsigned div_m1 = ($urandom % 16);
    change(1, div_m1, "fast source");
    gate_cycle();
  endtask

  // First change of the power-on corner (+por_stop): source 0 has been stopped since before
  // power-on reset; switch to PLL 1 at a ratio above 1, so that the ratio-1 phases of PLL 1 are
  // shorter than both the reset setting's phases and the new setting's.
  task por_stop_change();
    int unsigned div_m1 = urand_range(1, 15);
    $display("%s: [%0d ps] switch from source 0 (stopped %s since before power-on reset) to %s",
             name, now_ps(), src[0].stop_level ? "high" : "low", setting_str_ratio(1, div_m1 + 1));
    drv.force_allowed = 1'b1;
    drv.configure(1, div_m1);
    cur_src           = 1;
    cur_div_m1        = div_m1;
    drv.force_allowed = 1'b0;
    src[0].stop_req   = 1'b0;
    n_stopped++;
    n_changes++;
    check_running("after a switch from a source stopped since power-on reset");
  endtask

  // ---- Stopped-source cases (+stuck) ---------------------------------------------------------
  function int unsigned stuck_bound();
    int unsigned t;
    t = (drv.force_timeout + 1 > 1024) ? drv.force_timeout + 1 : 1024;
    return 8 * t + 64;
  endfunction

  // A change that a stopped source keeps from completing: cfg_ready back within the bound.
  task stuck_change(int s, int unsigned div_m1, string what);
    $display("%s: [%0d ps] %s: change to source %0d ratio %0d", name, now_ps(), what, s,
             div_m1 + 1);
    drv.force_allowed = 1'b1;
    drv.configure(s, div_m1);
    cur_src    = s;
    cur_div_m1 = div_m1;
    n_changes++;
    n_stuck++;
    n_checked++;
    if (drv.last_cycles > stuck_bound())
      check_fail($sformatf(
                 "%s: %s: cfg_ready back after %0d aon_clk cycles, bound %0d",
                 name,
                 what,
                 drv.last_cycles,
                 stuck_bound()
                 ));
    if (drv.last_cycles > max_stuck_cycles) max_stuck_cycles = drv.last_cycles;
  endtask

  // Stops source s at a random level and waits until it is held.
  task stop_now(int s);
    mon.stop_span     = 1'b1;
    src[s].stop_level = $urandom % 2;
    src[s].stop_req   = 1'b1;
    wait (src[s].stopped);
    delay_ps(urand_range(0, 3000));
  endtask

  // After a case: a change onto a running source (the old one may still be stopped, so a forced
  // release is allowed), then every source runs again.
  task recover(string what);
    int b = urand_range(0, num_src - 1);
    int tries = 0;
    while ((src[b].stop_req || b == cur_src) && tries < 100) begin
      b = urand_range(0, num_src - 1);
      tries++;
    end
    drv.force_allowed = 1'b1;
    change(b, $urandom % 15, {"running source after ", what});
    drv.force_allowed = 1'b0;
    drv.stop_src      = null;
    for (int x = 0; x < num_src; x++) src[x].stop_req = 1'b0;
    delay_ps(4 * out_per());
    mon.stop_span = 1'b0;
  endtask

  // Running setting with a ratio below 16, every source running.
  task steady_start();
    int a = urand_range(0, num_src - 1);
    change(a, urand_range(1, 14), "running setting");
  endtask

  // A parked change whose source runs again: it resumes and reaches its setting.
  task resume_check(int s, string what);
    longint t0;
    // the stopped source has no edge, so the monitor stays in the change until it runs
    mon.pending_steady = 1'b0;
    drv.in_change      = 1'b1;
    delay_ps(urand_range(0, 20 * aon_per));
    src[s].stop_req = 1'b0;
    t0              = now_ps();
    // the resume waits for source edges through the synchronizers, then one switch and ratio
    delay_ps(64 * aon_per + 40 * model.period(s, 16));
    if (vif.sts.sw_busy !== 1'b0)
      check_fail($sformatf("%s: %s: still busy after its source ran again", name, what));
    drv.in_change      = 1'b0;
    mon.stop_span      = 1'b0;
    mon.pending_steady = 1'b1;
    check_running({what, " resumed"});
    n_resumed++;
  endtask

  task stuck_first(int unsigned kind);
    int unsigned div_m1;
    src[1].stop_level = $urandom % 2;
    case (kind)
      1: begin
        div_m1 = urand_range(1, 15);
        stop_now(1);
        stuck_change(1, div_m1, "old source never ran, new stopped, ratio increase");
      end
      2: begin
        stop_now(1);
        stuck_change(1, 0, "old source never ran, new stopped, switch only");
      end
      default: begin
        mon.stop_span  = 1'b1;
        drv.stop_src   = src[1];
        drv.stop_delay = urand_range(aon_per, 12 * aon_per);
        stuck_change(1, $urandom % 16, "old source never ran, new stops after the change");
        drv.stop_src = null;
        // the stop comes after the change was taken, maybe after it completed
        delay_ps(16 * aon_per);
      end
    endcase
    recover("a first change from a source stopped since power-on reset");
  endtask

  task stuck_case(int unsigned kind);
    int a;
    int b;
    steady_start();
    a = cur_src;
    b = (a + urand_range(1, num_src - 1)) % num_src;
    case (kind)
      0: begin
        stop_now(a);
        stuck_change(a, (cur_div_m1 + urand_range(1, 14)) % 16, "ratio change on a stopped source");
      end
      1: begin
        stop_now(a);
        stop_now(b);
        stuck_change(b, urand_range(0, cur_div_m1), "stopped onto stopped, no ratio increase");
      end
      2: begin
        stop_now(a);
        stop_now(b);
        stuck_change(b, urand_range(cur_div_m1 + 1, 15), "stopped onto stopped, ratio increase");
      end
      3: begin
        mon.stop_span  = 1'b1;
        drv.stop_src   = src[b];
        drv.stop_delay = urand_range(0, 40 * aon_per);
        stuck_change(b, urand_range(0, cur_div_m1 - 1), "new source stops after the switch");
        drv.stop_src = null;
        delay_ps(44 * aon_per);
      end
      4: begin
        stop_now(a);
        stuck_change(a, (cur_div_m1 + urand_range(1, 14)) % 16, "parked ratio change");
        resume_check(a, "parked ratio change");
      end
      default: begin
        stop_now(b);
        stuck_change(b, $urandom % 16, "parked switch onto a stopped source");
        resume_check(b, "parked switch");
      end
    endcase
    recover("a stopped-source case");
  endtask

  task run_stuck(int unsigned first);
    int unsigned order[$];
    stuck_first(first);
    for (int k = 0; k < 6; k++) order.push_back(k);
    order.shuffle();
    foreach (order[i]) stuck_case(order[i]);
    if (n_stuck != 7)
      check_fail($sformatf("%s: %0d stopped-source cases ran, 7 expected", name, n_stuck));
    $display("%s: %0d stopped-source changes, longest %0d aon_clk cycles to cfg_ready (bound %0d),",
             name, n_stuck, max_stuck_cycles, stuck_bound());
    $display("%s: %0d parked changes resumed", name, n_resumed);
  endtask

  // ---- Forced release on running sources (+frel) --------------------------------------------
  // One change of the sweep: every source runs, so the monitor's strict check applies.
  task frel_change(int s, int unsigned div_m1, int unsigned t);
    change(s, div_m1, $sformatf("timeout %0d: source %0d ratio %0d", t, s, div_m1 + 1));
  endtask

  // A switch away from source 1 (a PLL at ratio 1) that stops, high or low, before the request,
  // to source 0 at ratio 16: the forced release must complete it (the clock then runs at the new
  // setting, every phase checked once steady); source 1 restarts after.
  task frel_stopped(int unsigned t);
    int unsigned f0;
    frel_change(1, 0, t);
    f0            = drv.n_force;
    mon.stop_span = 1'b1;
    stop_now(1);
    $display("%s: [%0d ps] timeout %0d: switch from source 1 (stopped %s) to source 0 ratio 16",
             name, now_ps(), t, src[1].stop_level ? "high" : "low");
    drv.configure(0, 15);
    cur_src    = 0;
    cur_div_m1 = 15;
    n_changes++;
    n_stopped++;
    n_checked++;
    if (drv.n_force == f0)
      check_fail($sformatf(
                 "%s: timeout %0d: switch from a stopped source without force_rel", name, t));
    check_running($sformatf("timeout %0d: after a switch from a stopped source", t));
    src[1].stop_req = 1'b0;
    delay_ps(4 * out_per());
    mon.stop_span = 1'b0;
  endtask

  // +frel: for every timeout T from +frel_lo (default 1) to +frel_hi (default 90), with source 0
  // fixed by +src0_ps (a slow reference clock: 52084 ps is 19.2 MHz) and the aon side raising
  // force_rel T cycles into any wait for source edges, as the clock controller's channel does
  // (force_allowed: the release is not an error here, whatever the source does):
  // - eight ratio changes 8 <-> 16 on source 0;
  // - source 0 at ratio 16 to source 1 at ratio 1 and back (a decrease: switch first; an
  //   increase: the ratio on source 1 first, then the switch onto the slow source), source 0 at
  //   ratio 8 to source 1 at ratio 16 (the ratio on the slow source first) and back;
  // - a switch away from source 1 stopped (frel_stopped).
  // The monitor is strict (header of tb_cg_mon): every phase during a change lies between the
  // shorter and the longer phase of the two settings, a whole phase of one of them, and every
  // phase once the change is complete is one of the new setting; the aon side reports sw_busy
  // with no change in flight. Per timeout the test prints the forced releases, the phases, the
  // shortest and the longest phase, and the failed phase checks (three in full).
  task run_frel();
    int unsigned t_lo;
    int unsigned t_hi;
    int unsigned n_bad_t;
    if (!$value$plusargs("frel_lo=%d", t_lo)) t_lo = 1;
    if (!$value$plusargs("frel_hi=%d", t_hi)) t_hi = 90;
    if (t_lo == 0 || t_hi < t_lo) $fatal(1, "%s: +frel_lo/+frel_hi: 1 <= lo <= hi", name);
    err_limit         = 1000000;
    mon.strict        = 1'b1;
    mon.viol_print    = 3;
    drv.force_allowed = 1'b1;
    n_bad_t           = 0;
    // From the reset setting, with the bench's own timeout (200 cycles)
    change(0, 15, "source 0 at ratio 16");
    for (int unsigned t = t_lo; t <= t_hi; t++) begin
      int unsigned f0;
      int unsigned e0;
      longint      p0;
      longint      ib0;
      drv.force_timeout = t;
      mon.clear_figures();
      f0                  = drv.n_force;
      e0                  = err_count;
      p0                  = mon.n_phase;
      ib0                 = drv.n_idle_busy;
      drv.idle_busy_print = ib0 + 3;
      for (int i = 0; i < 8; i++) frel_change(0, (i % 2 == 0) ? 7 : 15, t);
      frel_change(1, 0, t);
      frel_change(0, 15, t);
      frel_change(0, 7, t);
      frel_change(1, 15, t);
      frel_change(0, 7, t);
      frel_change(0, 15, t);
      frel_stopped(t);
      if (err_count != e0) n_bad_t++;
      $display("%s",
               $sformatf(
                   {"%s: FREL timeout %0d: %0d forced releases, %0d phases (shortest %0d ps, ",
                    "longest %0d ps; shortest in a change %.3f of the shorter phase of its two ",
                    "settings), %0d failed phase checks, %0d cycles of sw_busy with no change in ",
                    "flight, %0d errors"}, name, t, drv.n_force - f0, mon.n_phase - p0, mon.min_len,
                     mon.max_len, mon.min_rel, mon.n_viol, drv.n_idle_busy - ib0, err_count - e0));
    end
    $display("%s: FREL %0d of %0d timeouts with failed checks; %0d changes, %0d forced releases",
             name, n_bad_t, t_hi - t_lo + 1, n_changes, drv.n_force);
  endtask

  function string setting_str_ratio(int s, int unsigned ratio);
    return mon.setting_str(s, ratio);
  endfunction

  task run();
    string       mix;
    bit          por_stop;
    int unsigned stuck;
    delay_ps(1000);  // reset was high since time 0: this assertion is an edge
    vif.aon_rst_n   = 1'b0;
    vif.dft_test_en = 1'b0;
    vif.ctl         = '0;
    vif.qacceptn    = 1'b1;
    por_stop        = $test$plusargs("por_stop");
    if (por_stop) begin
      // Held before it starts: at most its first edge comes, before reset is released
      src[0].stop_level = $urandom % 2;
      src[0].stop_req   = 1'b1;
    end
    for (int s = 0; s < num_src; s++) src[s].start();
    aon.start();
    mon.start();
    drv.start();
    delay_ps(urand_range(20000, 40000));
    @(negedge vif.aon_clk);
    vif.aon_rst_n  = 1'b1;
    // open condition from reset on; the gate is open after reset
    mon.close_cond = 1'b0;
    mon.t_cond     = now_ps();
    set_gate_bounds();
    mon.open_bound = 100 * aon_per;
    aon_cycles(50);
    if ($test$plusargs("frel")) begin
      run_frel();
      return;
    end
    if ($value$plusargs("stuck=%d", stuck)) begin
      if (!por_stop) $fatal(1, "%s: +stuck needs +por_stop", name);
      run_stuck(stuck);
      return;
    end
    if (por_stop) por_stop_change();
    else change(urand_range(0, num_src - 1), $urandom % 16, "first change");
    if (!$value$plusargs("mix=%s", mix)) mix = "all";
    if (mix != "all" && mix != "run" && mix != "stop") $fatal(1, "%s: unknown +mix=%s", name, mix);
    for (int i = 0; i < n_ops; i++) begin
      int unsigned op = $urandom % 20;
      // +mix=run: every source keeps running; +mix=stop: every other operation stops a source
      if (mix == "run" && (op == 12 || op == 13)) op = 2;
      if (mix == "stop" && (i % 2) == 1) op = 12;
      aon_cycles(urand_range(0, 40));
      set_gate_bounds();
      if (i == n_ops / 3 || i == 2 * n_ops / 3) fast_gate_cycle();
      else if (op < 7) change(cur_src, $urandom % 16, "ratio change");
      else if (op < 11) change(urand_range(0, num_src - 1), $urandom % 16, "source change");
      else if (op < 12) change(cur_src, cur_div_m1, "same setting");
      else if (op < 14) stopped_change();
      else if (op < 17) gate_cycle();
      else if (op < 18) gate_deny();
      else qaccept_no_arm();
    end
    if (n_fast_close == 0) check_fail($sformatf("%s: no gate close on a fast source ran", name));
    if (n_stopped == 0 && mix != "run")
      check_fail($sformatf("%s: no switch from a stopped source ran", name));
    $display("%s: %0d changes, %0d from a stopped source (%0d forced releases), %0d gate closes",
             name, n_changes, n_stopped, drv.n_force, n_close);
    $display("%s", $sformatf({"%s: largest QACCEPTn-fall to last clk_o rising edge on a ",
                              "source >= aon_clk: %0d ps (%0.2f aon_clk cycles, bound 4)"}, name,
                               max_fast_latency, real'(max_fast_latency) / real'(aon_per)));
    $display("%s: largest QACCEPTn-fall to last clk_o rising edge: %0.2f source cycles (bound 4)",
             name, max_src_latency);
    $display("%s: %0d clk_free_o phases checked", name, mon.n_phase);
  endtask

endclass
