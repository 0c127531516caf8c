// Base of the inrush arbiter tests: model, requesters and checker, reset, a cycle watchdog,
// traffic for a number of cycles with the test's knobs, then the end-of-test checks.
virtual class inr_test_base;
  virtual inr_if   vif;
  int unsigned     num_pd;
  inr_model        m;
  inr_driver       drv;
  inr_checker      chk;
  longint unsigned watchdog_cycles = 400000;
  int unsigned     cycles          = 20000;
  int unsigned     budget;
  int unsigned     age;
  int unsigned     crit_pct        = 30;
  int unsigned     min_grants      = 500;
  int unsigned     min_second      = 0;  // grants to a domain already holding one, at least

  function new(virtual inr_if vif, int unsigned num_pd);
    this.vif    = vif;
    this.num_pd = num_pd;
    m           = new(num_pd);
    drv         = new(vif, num_pd);
    chk         = new(vif, m, num_pd);
    budget      = inr_util::urange(24, 64);
    age         = inr_util::urange(16, 48);
  endfunction

  pure virtual function string name();
  // knobs of the test, then the traffic; the default body runs traffic for `cycles`
  pure virtual function void knobs();
  virtual task body();
    repeat (cycles) @(vif.cb);
  endtask
  // the test's own end checks
  virtual function void end_checks();
  endfunction

  task watchdog();
    longint unsigned n = 0;
    forever begin
      @(vif.cb);
      n++;
      if (n >= watchdog_cycles) $fatal(1, "%s: watchdog: no end after %0d cycles", name(), n);
    end
  endtask

  task reset(int unsigned n);
    #2;
    vif.rst_n = 1'b0;
    repeat (n) @(vif.cb);
    #2;
    vif.rst_n = 1'b1;
  endtask

  task run();
    int unsigned ov;
    knobs();
    // debugging aid: +age_override=<n> replaces the test's ageing threshold
    if ($value$plusargs("age_override=%d", ov)) age = ov;
    // worst wait: ageing threshold, then every other domain's aged request first, each granted
    // once the holders have released (at most hold_max cycles after their grant)
    chk.starve_extra = 3 + num_pd * (drv.hold_max + 4);
    if (drv.ob_pct != 0 || drv.bchg_pct != 0) chk.starve_extra += num_pd * (drv.hold_max + 4);
    chk.starve_bound = age + chk.starve_extra;
    vif.rst_n        = 1'b0;
    @(vif.cb);
    drv.init(budget, age, crit_pct);
    // both classes present whenever there are two domains or more
    if (crit_pct != 0 && num_pd > 1) begin
      vif.cb.lat_crit[0] <= 1'b1;
      vif.cb.lat_crit[1] <= 1'b0;
    end
    fork
      watchdog();
      chk.run();
    join_none
    reset(3);
    @(vif.cb);
    fork
      drv.run();
    join_none
    body();
    // drain: stop new requests, let every held weight go
    drv.run_en = 0;
    begin
      int unsigned n = 0;
      int unsigned bound = chk.starve_bound + 2 * drv.hold_max + 10;
      while (n < bound && !(drv.all_idle() && m.in_use == 0)) begin
        @(vif.cb);
        n++;
      end
      if (n >= bound)
        inr_util::fail($sformatf(
                       "not drained %0d cycles after the last request (in use %0d)", n, m.in_use));
    end
    if (chk.n_grants < min_grants) inr_util::fail($sformatf("only %0d grants", chk.n_grants));
    // second requests: a test meant to exercise them fails if none was granted
    if (min_second > 0 && chk.n_second_grants < min_second)
      inr_util::fail($sformatf(
                     "%0d grants to a domain already holding one, expected at least %0d",
                     chk.n_second_grants,
                     min_second
                     ));
    $display("%s: %0d grants to a domain already holding one", name(), chk.n_second_grants);
    end_checks();
    $display("%s: %0d grants (%0d aged, %0d back-to-back, %0d on a same-cycle release)", name(),
             chk.n_grants, chk.n_aged_grants, chk.n_b2b, chk.n_rel_same);
    $display("%s: %0d over budget, %0d weight changes while held, %0d critical-over-normal",
             name(), chk.n_ob_grants, chk.n_held_wchg, chk.n_crit_over_normal);
    $display("%s: %0d cycles of several grants (most %0d), %0d leaving requests, %0d fallback",
             name(), chk.n_multi, chk.max_per_cycle, chk.n_cut, chk.n_fallback);
    $display("%s: %0d fallback to a later candidate, %0d of several aged, %0d of both classes",
             name(), chk.n_fb_skip, chk.n_aged_multi, chk.n_cls_both);
    $display("%s: %0d critical leaving a normal, %0d fitting by a release, %0d second with first",
             name(), chk.n_crit_cut, chk.n_rel_multi, chk.n_sec_with_first);
    $display("%s: longest wait %0d cycles (starvation bound %0d)", name(), chk.max_wait,
             chk.starve_bound);
    inr_util::finish(name());
  endtask
endclass
