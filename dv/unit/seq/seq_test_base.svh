// Base of the switch sequencer tests: responders, monitor, scoreboard and driver; reset and the
// reset-state check; a cycle watchdog; do_req() runs one request (optionally with a clock deny
// or a withheld acknowledge and the FAULT clear) and waits for the scoreboard to finish it.
virtual class seq_test_base;
  virtual seq_if vif;
  int unsigned n_lgc;
  int unsigned n_ram;
  seq_ctx ctx;
  seq_ref_model model;
  seq_monitor mon;
  seq_scoreboard sb;
  seq_driver drv;
  seq_sw_model sw;
  seq_arb_resp arb;
  seq_clk_resp clk;
  seq_rst_resp rst;
  seq_tick_gen tick;
  longint unsigned watchdog_cycles = 2000000;
  int unsigned prescale;
  int unsigned dly_max = 6;
  int unsigned timeout = 2000;
  int unsigned n_fault_req = 0;
  int unsigned n_reset_req = 0;  // requests cut by a reset
  int unsigned n_reset_in_seq = 0;  // resets with a sequence running
  int unsigned n_blocked = 0;  // requests held up by a withheld wait
  int unsigned n_fault_kind[seq_wait_e];  // withheld waits per kind
  bit expect_second = 1;  // grants must overlap (not with grants slower than the acknowledges)

  bit trace;

  function new(virtual seq_if vif, int unsigned n_lgc, int unsigned n_ram);
    trace      = $test$plusargs("trace");
    this.vif   = vif;
    this.n_lgc = n_lgc;
    this.n_ram = n_ram;
    ctx        = new();
    model      = new(n_lgc, n_ram);
    mon        = new(vif, n_lgc, n_ram);
    sb         = new(vif, mon, ctx, model);
    drv        = new(vif);
    sw         = new(vif, ctx, n_lgc, n_ram);
    arb        = new(vif, ctx);
    clk        = new(vif, ctx);
    rst        = new(vif, ctx);
    tick       = new(vif);
    ctx.release_all();
    // delay tick prescale: +prescale=<n>, else random 0 to 3
    if (!$value$plusargs("prescale=%d", prescale)) prescale = seq_util::urange(0, 3);
  endfunction

  pure virtual function string name();
  pure virtual function void knobs();
  pure virtual task body();

  task watchdog();
    longint unsigned n = 0;
    forever begin
      @(vif.cb);
      n++;
      if (n >= watchdog_cycles) $fatal(1, "%s: watchdog: no end after %0d cycles", name(), n);
    end
  endtask

  task observe();
    seq_ev_t b[$];
    forever begin
      @(vif.cb);
      seq_util::cycle++;
      mon.record(seq_util::cycle);
      mon.events(b);
      if (trace && vif.cb.dly_tick) $display("[cycle %0d] tick", seq_util::cycle);
      if (trace && b.size() != 0) begin
        string t = "";
        foreach (b[i]) t = {t, " ", seq_monitor::ev_str(b[i].kind, b[i].val)};
        $display("[cycle %0d]%s", seq_util::cycle, t);
      end
      if (vif.cb.rst_n) sb.process(b, seq_util::cycle);
      else mon.valid = 0;
    end
  endtask

  // Random step delays (0 to dly_max ticks; the save and restore widths too).
  task program_delays();
    logic [arp_pkg::NUM_DLY-1:0][arp_pkg::DLY_W-1:0] d;
    for (int i = 0; i < 16; i++) begin
      model.dly[i] = (seq_util::urange(0, 3) == 0) ? 0 : seq_util::urange(1, dly_max);
      d[i]         = arp_pkg::DLY_W'(model.dly[i]);
    end
    vif.cb.dly <= d;
    if (trace) begin
      string t = "";
      for (int i = 0; i < 16; i++) t = {t, $sformatf(" %0d:%0d", i, model.dly[i])};
      $display("[cycle %0d] step delays%s", seq_util::cycle, t);
    end
  endtask

  task reset(int unsigned n);
    #2;
    vif.rst_n   = 1'b0;
    sb.st       = seq_scoreboard::S_IDLE;
    sb.cur_mode = 0;
    repeat (n) @(vif.cb);
    // reset state (registered outputs, after the first edge of the reset)
    sb.check_off_outputs("in reset");
    #2;
    vif.rst_n = 1'b1;
    @(vif.cb);
    sb.check_off_outputs("after reset");
    if (vif.cb.rsp.ack || vif.cb.rsp.fault || vif.cb.rsp.mode != arp_pkg::MODE_OFF)
      seq_util::fail("rsp not idle OFF after reset");
    sb.st       = seq_scoreboard::S_IDLE;
    sb.cur_mode = 0;
    ctx.relaxed = 0;
    ctx.release_all();
  endtask

  // One request to mode `to`. deny: the clock controller denies the stop (from ON to a lower
  // mode only). fault: one wait of the sequence, chosen at random, is withheld.
  // After an answer to ON, the hardware mode reads ON once the clocks run; like the policy unit,
  // the next request waits for it.
  task wait_mode_on();
    int unsigned n = 0;
    while (sb.st == seq_scoreboard::S_RUNW && n < 200) begin
      @(vif.cb);
      n++;
    end
    if (sb.st == seq_scoreboard::S_RUNW)
      seq_util::fail("rsp.mode not ON 200 cycles after the answer to ON");
  endtask

  task do_req(int to, bit deny = 0, bit fault = 0);
    int res, mode;
    int          from;
    int unsigned n;
    wait_mode_on();
    from = sb.cur_mode;
    if (deny && !(from == 3 && to != 3)) deny = 0;
    sb.start(from, to, deny, longint'(seq_util::cycle) + 1);
    if (trace)
      $display(
          "[cycle %0d] request %s -> %s, clock deny %0b",
          seq_util::cycle,
          seq_ref_model::mode_name(
              from
          ),
          seq_ref_model::mode_name(
              to
          ),
          deny
      );
    if (deny) ctx.clk_deny_next = 1;
    if (fault) begin
      seq_wait_e   k [$];
      int unsigned a [$];
      int          p;
      sb.waits(k, a);
      if (k.size() == 0) fault = 0;
      else begin
        p = seq_util::urange(0, k.size() - 1);
        sb.plan_fault(k[p], a[p]);
        n_fault_kind[k[p]]++;
        case (k[p])
          W_ACK_HI:   ctx.sw_withhold_on[a[p]/8][a[p]%8] = 1;
          W_CHAIN_LO: ctx.sw_withhold_off[a[p]] = 1;
          W_CLK:      ctx.clk_withhold = a[p];
          default:    ctx.rst_withhold = a[p];
        endcase
        n_fault_req++;
      end
    end
    drv.request(to, res, mode);
    n = 0;
    while (sb.st == seq_scoreboard::S_SEQ && n < 20) begin
      @(vif.cb);
      n++;
    end
    if (sb.st == seq_scoreboard::S_SEQ)
      seq_util::fail($sformatf("acknowledged (result %0d) with expected events outstanding", res));
    if (fault) begin
      if (sb.st != seq_scoreboard::S_FAULT) seq_util::fail("no FAULT after a withheld acknowledge");
      ctx.relaxed = 1;
      // outputs must hold while in FAULT
      repeat (seq_util::urange(10, 60)) @(vif.cb);
      if (!vif.cb.rsp.fault) seq_util::fail("rsp.fault not held in FAULT");
      if (!vif.cb.iso_en) seq_util::fail("isolation off in FAULT");
      ctx.release_all();
      sb.fault_cleared_start(longint'(seq_util::cycle) + 1);
      drv.fault_clear();
      n = 0;
      while (sb.st == seq_scoreboard::S_CLEAR && n < 200) begin
        @(vif.cb);
        n++;
      end
      if (sb.st != seq_scoreboard::S_IDLE) seq_util::fail("FAULT not cleared after fault_clr");
      ctx.relaxed = 0;
    end else if (deny && res != arp_pkg::RES_DENIED) begin
      seq_util::fail("clock deny did not give result DENIED");
    end
    repeat (seq_util::urange(0, 4)) @(vif.cb);
  endtask

  // One request with a reset at a random point of its sequence (or just after it): the
  // sequencer must come out of reset in the reset state whatever it was doing.
  task do_req_reset(int to, int unsigned max_wait);
    int res, mode;
    int from;
    wait_mode_on();
    from = sb.cur_mode;
    sb.start(from, to, 0, longint'(seq_util::cycle) + 1);
    if (trace)
      $display(
          "[cycle %0d] request %s -> %s, reset in flight",
          seq_util::cycle,
          seq_ref_model::mode_name(
              from
          ),
          seq_ref_model::mode_name(
              to
          )
      );
    fork
      begin
        fork
          drv.request(to, res, mode);
          repeat (seq_util::urange(1, max_wait)) @(vif.cb);
        join_any
        disable fork;
      end
    join
    drv.idle();
    n_reset_req++;
    if (sb.st == seq_scoreboard::S_SEQ) n_reset_in_seq++;
    reset(seq_util::urange(1, 3));
    repeat (seq_util::urange(0, 4)) @(vif.cb);
  endtask

  // One request with one of its waits withheld for `hold` cycles at an acknowledge timeout of 0
  // (off): no FAULT may come, and the sequence completes once the wait is released.
  task do_req_no_timeout(int to, int unsigned hold);
    int res, mode;
    int              from;
    seq_wait_e       k    [$];
    int unsigned     a    [$];
    int              p;
    longint unsigned t0;
    wait_mode_on();
    from = sb.cur_mode;
    sb.start(from, to, 0, longint'(seq_util::cycle) + 1);
    sb.waits(k, a);
    if (k.size() != 0) begin
      p = seq_util::urange(0, k.size() - 1);
      case (k[p])
        W_ACK_HI:   ctx.sw_withhold_on[a[p]/8][a[p]%8] = 1;
        W_CHAIN_LO: ctx.sw_withhold_off[a[p]] = 1;
        W_CLK:      ctx.clk_withhold = a[p];
        default:    ctx.rst_withhold = a[p];
      endcase
      n_fault_kind[k[p]]++;
    end
    t0 = seq_util::cycle;
    fork
      drv.request(to, res, mode);
      begin
        repeat (hold) @(vif.cb);
        if (vif.cb.rsp.fault) seq_util::fail("FAULT with the acknowledge timeout off");
        ctx.release_all();
      end
    join
    if (res != arp_pkg::RES_DONE) seq_util::fail($sformatf("result %0d with the timeout off", res));
    if (seq_util::cycle - t0 >= hold) n_blocked++;
    repeat (seq_util::urange(0, 4)) @(vif.cb);
  endtask

  // Euler walk over the 12 ordered mode pairs, with same-mode requests.
  task walk_all_pairs(bit with_same);
    int walk[] = '{3, 0, 1, 3, 1, 0, 2, 3, 2, 1, 2, 0};
    foreach (walk[i]) begin
      do_req(walk[i]);
      // a same-mode request in each of the four modes
      if (with_same && (i == 0 || i == 1 || i == 2 || i == 6)) do_req(walk[i]);
    end
  endtask

  task run();
    knobs();
    tick.prescale = prescale;
    sb.prescale   = prescale;
    sb.timeout    = timeout;
    vif.rst_n     = 1'b0;
    drv.idle();
    vif.cb.ack_timeout <= arp_pkg::TIMEOUT_W'(timeout);
    program_delays();
    fork
      watchdog();
      observe();
      sw.run();
      arb.run();
      clk.run();
      rst.run();
      tick.run();
    join_none
    @(vif.cb);
    reset(4);
    repeat (2) @(vif.cb);
    body();
    repeat (10) @(vif.cb);
    $display("%s: %0d requests, %0d events matched, %0d DENIED, %0d FAULT, %0d grants", name(),
             sb.n_req, sb.n_events, sb.n_denied, sb.n_faults, arb.n_gnt);
    begin
      string s = "";
      for (int f = 0; f < 4; f++)
      for (int t = 0; t < 4; t++) s = {s, $sformatf(" %0d>%0d:%0d", f, t, sb.n_pairs[f][t])};
      $display("%s: pairs (0 OFF 1 MEM_RET 2 FULL_RET 3 ON)%s", name(), s);
    end
    if (arb.n_gnt != arb.n_rel + arb.n_reset_held)
      seq_util::fail(
          $sformatf(
          "%0d grants, %0d releases, %0d dropped by reset", arb.n_gnt, arb.n_rel, arb.n_reset_held
          ));
    // the early request of the next segment's grant: two grants held at once
    $display("%s: %0d grants given while another was held", name(), arb.n_second);
    if (expect_second && arb.n_gnt > 20 && arb.n_second == 0)
      seq_util::fail("no grant was ever held together with the next segment's grant");
    if (sb.n_faults != n_fault_req)
      seq_util::fail($sformatf("%0d faults for %0d withheld acknowledges", sb.n_faults, n_fault_req
                     ));
    seq_util::finish(name());
  endtask
endclass
