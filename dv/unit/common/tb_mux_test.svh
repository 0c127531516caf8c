// Test of one arp_clk_mux: NUM_SRC sources with random periods (1.6 ns to 10 ns), duty cycles
// (40 % to 60 %) and start phases. Random select changes while running, each after the previous
// switch completed; about one switch in four has the old source stopped (high or low) before
// the select changes or mid-switch: the test checks the switch waits, raises force_rel after a
// timeout, and the switch then completes; in half of those the stopped source restarts while
// force_rel is still high and must stay disabled. One mid-run reset. Checks, besides the clock
// monitor:
// - en_o never has more than one bit set; in steady state it is one-hot at sel;
// - in reset every enable is off and clk_o is low; after reset the selected source turns on;
// - each switch completes within a bound (10 periods of the old plus the new source; after a
//   forced release 10 periods of the new source) and clk_o then runs at the new source's rate.
class tb_mux_test;
  string            name;
  virtual tb_mux_if vif;
  int unsigned      num_src;
  int unsigned      n_switch;
  tb_clk_src        src                                                                [16];
  tb_mux_mon        mon;
  bit               switching;
  int               cur;
  longint           max_per;
  int unsigned      n_forced;
  int unsigned      n_normal;
  int unsigned      n_stop_late;  // the old source stopped after its enable had fallen

  function new(string name, virtual tb_mux_if vif, virtual tb_src_clk_if cvif, int unsigned num_src,
               int unsigned n_switch);
    this.name     = name;
    this.vif      = vif;
    this.num_src  = num_src;
    this.n_switch = n_switch;
    mon           = new(name, vif, num_src);
    max_per       = 0;
    for (int s = 0; s < num_src; s++) begin
      longint per = 2 * urand_range(800, 5000);
      longint hi = (per * urand_range(40, 60)) / 100;
      src[s]     = new(cvif, s, hi, per - hi, urand_range(0, 10000));
      mon.src[s] = src[s];
      if (per > max_per) max_per = per;
      $display("%s: source %0d period %0d ps, high %0d ps, low %0d ps", name, s, per, hi, per - hi);
    end
    switching   = 1'b1;
    cur         = 0;
    n_forced    = 0;
    n_normal    = 0;
    n_stop_late = 0;
  endfunction

  // en_o: never two enables on; one-hot at the selected source in steady state.
  task en_checker();
    forever begin
      @(vif.en or vif.rst_n);
      #0;
      if (vif.rst_n === 1'b1) begin
        if ($isunknown(vif.en)) check_fail($sformatf("%s: en_o unknown: %b", name, vif.en));
        else if ($countones(vif.en) > 1)
          check_fail($sformatf("%s: en_o %b has more than one enable on", name, vif.en));
        else if (!switching && vif.en != (16'd1 << cur))
          check_fail($sformatf("%s: en_o %b changed in steady state (select %0d)", name, vif.en, cur
                     ));
      end
    end
  endtask

  // Waits until en_o is one-hot at s, at most bound ps; fails the test otherwise.
  task wait_onehot(int s, longint bound, string what);
    longint t0 = now_ps();
    while (vif.en != (16'd1 << s)) begin
      if (now_ps() - t0 > bound) begin
        check_fail($sformatf(
                   "%s: %s: en_o %b not one-hot at %0d after %0d ps", name, what, vif.en, s, bound
                   ));
        $fatal(1, "%s: switch did not complete", name);
      end
      delay_ps(50);
    end
  endtask

  // After a switch to s completed: wait for the rising edge that ends the switch's low phase,
  // then steady state; clk_o must show at least 4 rising edges in 5 periods of s.
  task settle(int s);
    longint r0;
    @(posedge vif.clk_o);
    delay_ps(1);
    mon.steady        = s;
    mon.stuck_high_ok = 1'b0;
    switching         = 1'b0;
    r0                = mon.n_rise;
    delay_ps(5 * src[s].period_ps());
    if (mon.n_rise - r0 < 4)
      check_fail(
          $sformatf(
          "%s: %0d rising edges of clk_o in 5 periods of source %0d", name, mon.n_rise - r0, s));
  endtask

  task begin_switch(int a, int b);
    switching    = 1'b1;
    mon.steady   = -1;
    mon.allow    = '0;
    mon.allow[a] = 1'b1;
    mon.allow[b] = 1'b1;
    vif.sel      = 4'(b);
  endtask

  task normal_switch(int b);
    int a = cur;
    begin_switch(a, b);
    cur = b;
    wait_onehot(b, 10 * (src[a].period_ps() + src[b].period_ps()) + 2000, "switch");
    n_normal++;
    settle(b);
  endtask

  // The old source stops at a random level, either before the select changes or up to three of
  // its periods after (mid-switch: its enable may or may not have fallen yet). When the switch
  // has not completed after the timeout, force_rel rises until it does.
  task stopped_switch(int b);
    int     a = cur;
    bit     level = $urandom % 2;
    bit     stop_first = $urandom % 2;
    bit     restart_in_force = $urandom % 2;
    longint timeout = 20 * max_per;
    src[a].stop_level = level;
    if (stop_first) begin
      src[a].stop_req = 1'b1;
      wait (src[a].stopped);
      delay_ps(urand_range(0, 2000));
    end
    begin_switch(a, b);
    cur               = b;
    mon.stuck_high_ok = level;
    mon.stuck_min     = timeout;
    if (!stop_first) begin
      delay_ps(urand_range(0, 3 * src[a].period_ps()));
      src[a].stop_req = 1'b1;
      wait (src[a].stopped);
    end
    delay_ps(timeout);
    if (stop_first && (vif.en[a] !== 1'b1 || vif.en[b] !== 1'b0))
      check_fail($sformatf(
                 "%s: old source %0d stopped %0d: en_o %b before the forced release",
                 name,
                 a,
                 level,
                 vif.en
                 ));
    if (vif.en[a] === 1'b1 && level && vif.clk_o !== 1'b1)
      check_fail($sformatf("%s: old source stopped high but clk_o is low before release", name));
    if (vif.en != (16'd1 << b)) begin
      vif.force_rel = 1'b1;
      wait_onehot(b, 10 * src[b].period_ps() + 2000, "forced switch");
      n_forced++;
      if (restart_in_force) begin
        src[a].stop_req = 1'b0;
        delay_ps(8 * src[a].period_ps());
        if (vif.en[a] !== 1'b0)
          check_fail($sformatf("%s: restarted old source %0d enabled while force_rel high", name, a
                     ));
      end
      vif.force_rel = 1'b0;
    end else begin
      n_stop_late++;
    end
    src[a].stop_req = 1'b0;
    settle(b);
  endtask

  task do_reset();
    int s;
    switching = 1'b1;
    mon.armed = 1'b0;
    vif.rst_n = 1'b0;
    delay_ps(200);
    if (vif.en !== '0) check_fail($sformatf("%s: en_o %b in reset", name, vif.en));
    if (vif.clk_o !== 1'b0) check_fail($sformatf("%s: clk_o %b in reset", name, vif.clk_o));
    s       = urand_range(0, num_src - 1);
    vif.sel = 4'(s);
    cur     = s;
    delay_ps(urand_range(100, 3000));
    vif.rst_n = 1'b1;
    wait_onehot(s, 10 * src[s].period_ps() + 2000, "reset release");
    @(posedge vif.clk_o);
    mon.allow    = '0;
    mon.allow[s] = 1'b1;
    mon.steady   = -1;
    mon.armed    = 1'b1;
    settle(s);
  endtask

  task run();
    delay_ps(1000);  // reset was high since time 0: this assertion is an edge
    vif.rst_n     = 1'b0;
    vif.force_rel = 1'b0;
    vif.sel       = '0;
    for (int s = 0; s < num_src; s++) src[s].start();
    mon.start();
    fork
      en_checker();
    join_none
    delay_ps(20000);
    do_reset();
    for (int i = 0; i < n_switch; i++) begin
      int b = urand_range(0, num_src - 1);
      if (b == cur && ($urandom % 4) != 0) b = (b + 1) % num_src;
      if (i == n_switch / 2) do_reset();
      delay_ps(urand_range(0, 8 * src[cur].period_ps()));
      if (b == cur) begin
        // the same select again: nothing changes
        vif.sel = 4'(b);
        settle(b);
      end else if ($urandom % 4 == 0) begin
        stopped_switch(b);
      end else begin
        normal_switch(b);
      end
    end
    if (n_forced == 0) check_fail($sformatf("%s: no forced switch was run", name));
    $display("%s", $sformatf({"%s: %0d switches, %0d forced with a stopped old source, ",
                              "%0d stopped after release, %0d phases checked"}, name, n_normal,
                               n_forced, n_stop_late, mon.n_phase));
  endtask

endclass
