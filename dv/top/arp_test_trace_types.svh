// Trace record types no other test produces (specification: transition trace buffer, types 0 with
// result ABORTED, 2, 3 and 4, 5 and 6; sequences, "Abort of a down leg and its undo"; PLL manager;
// thermal manager, levels and emergency sequence). Four phases, each after a restart with only its
// types enabled; the records of a phase are read back through TR_RPTR and compared, in order and
// with nothing else, with the records the test expects from its own stimulus and from register
// reads (PD_STATUS, PLL_STATUS, TS_STATUS, TH_STATUS), each timestamp inside a window taken from
// the wake-up timer at the stimulus or at the pins. (1) A dynamic-mode domain with the abort
// enable, cancelled in the device entry (stage DEVCH) and in the isolation delay (ISO). (2) A lock
// loss of a PLL (type 3), its relock (4), then a disable and a plain lock (2). (3) A sensor's warm
// and hot enters and leaves with one sample per average, then a sensor timeout (failed); its
// disable gives no record. (4) The emergency by TH_TRIG with one domain masked: started, DVFS low,
// the domain's end with cause EMERG, then the OFF step's end with the trip in one record. The
// trace model checks every read and every RAM access in its cycle.
class arp_test_trace_types extends arp_test_stats_base;
  localparam int unsigned CtrlAbortEn = 3;  // PD_CTRL [3]: abort enable (dynamic mode)
  localparam int unsigned Filter = 4;  // PLL_TIMING lock-loss filter at reset
  localparam int unsigned TsTimeout = 200;  // TH_PERIOD sample timeout of phase 3
  localparam int unsigned PinPllEn = 0;
  localparam int unsigned PinPllLock = 1;
  localparam int unsigned PinTsAck = 2;
  localparam int unsigned PinTsReq = 3;

  typedef struct {
    int unsigned typ;
    int unsigned inst;
    logic [21:0] pay;
    logic [21:0] mask;   // payload bits compared
    longint      ts_lo;
    longint      ts_hi;
    string       what;
  } exp_t;

  exp_t xq[$];
  longint ts_off;  // wake-up timer timestamp minus the pin monitor's cycle
  longint pin_t[$];  // cycles of the edges a watcher looks for
  bit watch;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  // Timestamp of the current cycle (the wake-up timer's output, checked by its model every cycle)
  function longint ts_now();
    return longint'(env.pmu_vif.wk_ts_lo);
  endfunction

  // Timestamp of a cycle of the pin monitor
  function longint pin_ts(longint c);
    return c + ts_off;
  endfunction

  function void expect_rec(int unsigned typ, int unsigned inst, logic [21:0] pay, logic [21:0] mask,
                           longint lo, longint hi, string what);
    exp_t e;
    e.typ   = typ;
    e.inst  = inst;
    e.pay   = pay;
    e.mask  = mask;
    e.ts_lo = lo;
    e.ts_hi = hi;
    e.what  = what;
    xq.push_back(e);
  endfunction

  // A phase: the trace restarted with the types of type_en only, nothing expected yet
  task phase_begin(logic [31:0] type_en);
    tr_drain("before a phase");
    env.wr(tr_reg(TR_TYPE_EN), type_en);
    tr_ctrl(1'b1, 1'b0, 1'b0);
    tr_restart();
    env.wait_cycles(4);
    xq.delete();
  endtask

  // The phase's records: exactly those expected, in order, none lost, each field and timestamp
  task phase_end(string what);
    logic        [31:0] st;
    logic        [31:0] lost;
    logic        [31:0] lo;
    logic        [31:0] hi;
    int unsigned        n;
    longint             ts_prev;
    tr_drain(what);
    env.read(tr_reg(TR_STATUS), st);
    env.read(tr_reg(TR_LOST), lost);
    n = st[31:16];
    check(!st[2] && !st[3] && !st[4] && n == xq.size() && lost == 0, $sformatf(
          "%s: TR_STATUS 0x%08h (WPTR %0d), TR_LOST %0d; expected %0d records, no wrap, no stop",
          what,
          st,
          n,
          lost,
          xq.size()
          ));
    env.wr(tr_reg(TR_RPTR), 32'h0);
    ts_prev = -1;
    for (int i = 0; i < xq.size(); i++) begin
      logic [21:0] pay;
      env.read(tr_reg(TR_DATA_LO), lo);
      env.read(tr_reg(TR_DATA_HI), hi);
      pay = lo[21:0];
      $display("TYPES %s %s word %0d: 0x%08h_%08h, %s (timestamp window %0d..%0d)", name, what, i,
               hi, lo, xq[i].what, xq[i].ts_lo, xq[i].ts_hi);
      check(
          lo[31:28] == 4'(xq[i].typ) && lo[27:22] == 6'(xq[i].inst) &&
                ((pay ^ xq[i].pay) & xq[i].mask) == 0,
          $sformatf(
          "%s word %0d (%s): type %0d inst %0d payload 0x%06h, expected type %0d inst %0d %s",
          what,
          i,
          xq[i].what,
          lo[31:28],
          lo[27:22],
          pay,
          xq[i].typ,
          xq[i].inst,
          $sformatf(
              "payload 0x%06h in the bits 0x%06h", xq[i].pay, xq[i].mask
          )
          ));
      check(longint'(hi) >= xq[i].ts_lo && longint'(hi) <= xq[i].ts_hi && longint'(hi) >= ts_prev,
            $sformatf(
            "%s word %0d (%s): timestamp %0d outside %0d..%0d or before the last record's %0d",
            what,
            i,
            xq[i].what,
            hi,
            xq[i].ts_lo,
            xq[i].ts_hi,
            ts_prev
            ));
      ts_prev = longint'(hi);
    end
  endtask

  // Level of pin kind (PinPllEn, PinPllLock, PinTsAck, PinTsReq) of instance i
  function logic pin_val(int unsigned kind, int unsigned i);
    case (kind)
      PinPllEn:   return env.pmu_vif.pll_en[i];
      PinPllLock: return env.pmu_vif.pll_lock[i];
      PinTsAck:   return env.pmu_vif.ts_ack[i];
      default:    return env.pmu_vif.ts_req[i];
    endcase
  endfunction

  // Cycles of the rising (rise) or falling edges of a pin, while watch is set
  task watch_pin(int unsigned kind, int unsigned i, bit rise);
    logic q;
    q = pin_val(kind, i);
    while (watch) begin
      @(negedge env.pmu_vif.aon_clk);
      if (pin_val(kind, i) === rise && q !== rise) pin_t.push_back(env.cycle());
      q = pin_val(kind, i);
    end
  endtask

  // ---- (1) ABORTED ------------------------------------------------------------------------------
  function void dom_latency(int unsigned d, int unsigned lat);
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[d][s].lat_min  = lat;
      env.drv.qdev[d][s].lat_max  = lat;
      env.drv.qdev[d][s].deny_pct = 0;
      env.drv.pdev[d][s].lat_min  = lat;
      env.drv.pdev[d][s].lat_max  = lat;
      env.drv.pdev[d][s].deny_pct = 0;
    end
  endfunction

  task set_dyn_abort(int unsigned d, int floor_mode);
    logic [31:0] v;
    v              = ctrl_val(1'b1, 1'b0, floor_mode, 8);
    v[CtrlAbortEn] = 1'b1;
    env.wr(env.regs.pd_addr(d, PdCtrl), v);
    dyn[d]     = 1'b1;
    floor_m[d] = floor_mode;
  endtask

  // One abort of d's way down to floor_mode: QACTIVE of slot sq falls, and rises again at the
  // transition's start (iso = 0) or once isolation is on at the pins (iso = 1)
  task abort_once(int unsigned d, int unsigned sq, int floor_mode, bit iso, int unsigned stage);
    arp_dom_record        r;
    logic          [31:0] v;
    logic          [21:0] pay;
    string                w;
    w = $sformatf(
        "PD%0d to %s cancelled %s",
        d,
        arp_dom_record::mode_name(
            floor_mode
        ),
        iso ? "in the isolation delay" : "in the device entry"
    );
    set_dyn_abort(d, floor_mode);
    wait_mode(d, ModeOn, {w, ": ON with QACTIVE high"}, 20000);
    env.wait_cycles(20);
    set_slot_act(d, sq, -1);
    `ARP_WAIT_UNTIL(env.mon.rec[d] != null, 2000, {w, ": the transition's start"})
    r = env.mon.rec[d];
    if (iso) `ARP_WAIT_UNTIL(r.t_iso_on >= 0 || r.t_close >= 0, 2000, {w, ": isolation on"})
    set_slot_act(d, sq, ModeOn);
    `ARP_WAIT_UNTIL(r.t_close >= 0, 4000, {w, ": the transition's end at the pins"})
    env.wait_cycles(20);
    env.read(env.regs.pd_addr(d, PdStatus), v, 1'b0);
    check(v[1:0] == 2'(ModeOn) && {v[15], v[7:6]} == 3'd4 && v[26:24] == 3'(stage) && !v[4],
          $sformatf("%s: PD_STATUS 0x%08h, expected ON, ABORTED, abort stage %0d", w, v, stage));
    check(r.to_mode == ModeOn && r.t_first_step < 0, $sformatf("%s: at the pins %s", w, r.sprint()
          ));
    pay        = '0;
    pay[1:0]   = 2'(ModeOn);
    pay[3:2]   = 2'(floor_mode);
    pay[6:4]   = 3'd4;
    pay[9:7]   = 3'd1;  // DYN
    pay[13:11] = v[26:24];
    // The end: the policy unit's completion after the devices' exit at the pins
    expect_rec(0, d, pay, '1, pin_ts(r.t_close), pin_ts(r.t_close) + 16, w);
  endtask

  task phase_abort();
    int unsigned d;
    int          sq;
    d  = (NUM_PD > 1) ? 1 : 0;
    sq = -1;
    for (int s = 0; s < NUM_SLOT; s++) if (slot_type(d, s) == SlotQ && sq < 0) sq = s;
    check(sq >= 0, $sformatf("PD%0d needs a Q-Channel slot", d));
    if (sq < 0) return;
    all_inactive();
    env.wr(RegDlyPrescale, 32'h0);
    set_step_delay(d, StepIso, 40);
    for (int c = 0; c < NUM_CLK; c++) begin
      if (clk_pd(c) != d) continue;
      env.drv.cdev[c].lat_min  = 2;
      env.drv.cdev[c].lat_max  = 2;
      env.drv.cdev[c].deny_pct = 0;
    end
    // ON in dynamic mode before the phase, QACTIVE high
    set_dyn_abort(d, ModeOff);
    set_slot_act(d, sq, ModeOn);
    wait_mode(d, ModeOn, "the domain ON in dynamic mode", 20000);
    phase_begin(32'h1);
    // The device entry lasts 24 cycles: QACTIVE rises within it
    dom_latency(d, 24);
    abort_once(d, sq, ModeOff, 1'b0, 1);
    dom_latency(d, 2);
    abort_once(d, sq, ModeFullRet, 1'b1, 3);
    phase_end("aborts");
    set_ctrl(d, 1'b0);
    settle("the aborted domain in software mode");
  endtask

  // ---- (2) PLL loss, relock, lock ---------------------------------------------------------------
  task pll_status(int unsigned p, output logic [31:0] v);
    env.read(env.regs.pll_addr(p, PLL_STATUS), v, 1'b0);
  endtask

  // Polls PLL_STATUS until LOCKED with the clocks on the PLL
  task wait_locked(int unsigned p, string what, output logic [31:0] v);
    int unsigned n;
    n = 0;
    do begin
      env.wait_cycles(10);
      pll_status(p, v);
      n++;
    end while (!(v[2:0] == 3'(arp_pkg::PLL_ST_LOCKED) && !v[4]) && n < 400);
    check(v[2:0] == 3'(arp_pkg::PLL_ST_LOCKED) && !v[4], $sformatf(
          "%s: PLL_STATUS 0x%08h, not LOCKED", what, v));
  endtask

  function logic [21:0] pll_pay(logic [7:0] cfg, bit locked, bit loss, logic [7:0] cnt,
                                arp_pkg::arp_pll_st_e st);
    logic [21:0] pay;
    pay        = '0;
    pay[7:0]   = cfg;
    pay[8]     = locked;
    pay[10]    = loss;
    pay[18:11] = cnt;
    pay[21:19] = 3'(st);
    return pay;
  endfunction

  task phase_pll();
    int unsigned        p;
    logic        [31:0] v;
    logic        [31:0] v0;
    logic        [ 7:0] cfg;
    logic        [21:0] pl;
    logic        [ 7:0] n0;
    longint             t0;
    longint             lk;
    longint             ef;
    p = NUM_PLL - 1;
    env.sec.irqm.set_active(IRQ_PLL, 1'b1);
    pll_status(p, v0);
    check(v0[2:0] == 3'(arp_pkg::PLL_ST_LOCKED), $sformatf("PLL_STATUS 0x%08h before the loss", v0
          ));
    cfg = v0[14:7];
    n0  = v0[22:15];
    phase_begin(32'h1C);
    // A lock-low pulse twice the filter: a loss, the relock with the same setting
    watch = 1'b1;
    pin_t.delete();
    fork
      watch_pin(PinPllEn, p, 1'b0);
    join_none
    t0 = ts_now();
    env.drv.pll[p].lose_lock(2 * Filter);
    `ARP_WAIT_UNTIL(pin_t.size() > 0, 2000, "the PLL's enable falling after the loss")
    ef    = pin_t[0];
    watch = 1'b0;
    env.wait_cycles(2);
    pin_t.delete();
    watch = 1'b1;
    fork
      watch_pin(PinPllLock, p, 1'b1);
    join_none
    wait_locked(p, "relock", v);
    watch = 1'b0;
    check(v[22:15] == n0 + 8'd1 && v[14:7] == cfg, $sformatf(
          "after the loss: PLL_STATUS 0x%08h, expected the loss count %0d and setting 0x%02h",
          v,
          n0 + 1,
          cfg
          ));
    check(pin_t.size() == 1, $sformatf("%0d lock rises at the pins for the relock", pin_t.size()));
    lk = (pin_t.size() > 0) ? pin_t[0] : 0;
    // The loss: the filter's run of lock-low cycles after the command, before the enable falls
    pl = pll_pay(cfg, 1'b0, 1'b1, n0 + 8'd1, arp_pkg::PLL_ST_FB_ENTER);
    expect_rec(3, p, pl, '1, t0 + Filter, pin_ts(ef), "lock loss");
    // The relock: after the synchronized lock rise, before the status read that shows LOCKED
    pl = pll_pay(cfg, 1'b1, 1'b0, n0 + 8'd1, arp_pkg::PLL_ST_LOCKED);
    expect_rec(4, p, pl, '1, pin_ts(lk) + 2, ts_now(), "relock");
    // Software disable (no record), enable with the same setting: a lock, no longer a relock
    env.wr(env.regs.pll_addr(p, PLL_CTRL), 32'h0);
    `ARP_WAIT_UNTIL(env.pmu_vif.pll_en[p] !== 1'b1 && env.pmu_vif.pll_lock[p] !== 1'b1, 2000,
                    "the PLL disabled")
    env.wait_cycles(40);
    pll_status(p, v);
    check(v[2:0] == 3'(arp_pkg::PLL_ST_OFF), $sformatf("PLL_STATUS 0x%08h after the disable", v));
    pin_t.delete();
    watch = 1'b1;
    fork
      watch_pin(PinPllLock, p, 1'b1);
    join_none
    env.wr(env.regs.pll_addr(p, PLL_CTRL), {16'd0, cfg, 8'd1});
    wait_locked(p, "lock after the disable", v);
    watch = 1'b0;
    lk    = (pin_t.size() > 0) ? pin_t[0] : 0;
    pl    = pll_pay(cfg, 1'b1, 1'b0, n0 + 8'd1, arp_pkg::PLL_ST_LOCKED);
    expect_rec(2, p, pl, '1, pin_ts(lk) + 2, ts_now(), "lock");
    env.wait_cycles(4);
    phase_end("PLL loss, relock and lock");
  endtask

  // ---- (3) Thermal levels and a failed sensor ---------------------------------------------------
  function logic [21:0] ts_pay(logic [5:0] evt, int lvl, int avg, bit failed);
    logic [21:0] pay;
    pay       = '0;
    pay[5:0]  = evt;
    pay[7:6]  = 2'(lvl);
    pay[17:8] = 10'(avg);
    pay[18]   = failed;
    return pay;
  endfunction

  task phase_therm();
    int unsigned        s;
    int                 temps[5];
    logic        [ 5:0] evts [5];
    int                 lvls [5];
    logic        [31:0] v;
    logic        [21:0] pl;
    longint             a;
    s     = NUM_SENSOR - 1;
    // warm 500, hot 600, bands 16: 550 warm enter, 650 hot enter, 560 hot leave (576 < 600),
    // 300 warm leave (316 < 500)
    temps = '{300, 550, 650, 560, 300};
    evts  = '{6'h00, 6'h01, 6'h04, 6'h08, 6'h02};
    lvls  = '{0, 1, 2, 1, 0};
    for (int k = IRQ_THERM_WARN; k <= IRQ_SENSOR_FAIL; k++) env.sec.irqm.set_active(k, 1'b1);
    env.drv.ts[s].ack_min = 2;
    env.drv.ts[s].ack_max = 6;
    env.drv.ts[s].set_temp(300);
    env.wr(env.regs.th_addr(TH_PERIOD), {16'(TsTimeout), 16'd300});
    env.wr(env.regs.ts_addr(s, TS_THR), {6'd0, 10'd600, 6'd0, 10'd500});
    env.wr(env.regs.ts_addr(s, TS_CRIT), 32'd1000);
    env.wr(env.regs.ts_addr(s, TS_HYST), 32'h0010_1010);
    phase_begin(32'h20);
    foreach (temps[i]) env.drv.ts[s].trace.push_back(temps[i]);
    watch = 1'b1;
    pin_t.delete();
    fork
      watch_pin(PinTsAck, s, 1'b1);
    join_none
    env.wr(env.regs.th_addr(TH_CTRL), 32'(1) << s);
    foreach (temps[i]) begin
      `ARP_WAIT_UNTIL(pin_t.size() > i, 1000, $sformatf("sample %0d of sensor %0d", i, s))
      env.wait_cycles(20);
      env.read(env.regs.ts_addr(s, TS_STATUS), v, 1'b0);
      check(v[9:0] == 10'(temps[i]) && v[11:10] == 2'(lvls[i]) && !v[12] && v[13], $sformatf(
            "sample %0d (%0d): TS_STATUS 0x%08h, expected average %0d level %0d",
            i,
            temps[i],
            v,
            temps[i],
            lvls[i]
            ));
      a = pin_t[i];
      // The average's events a few cycles after the acknowledge at the pin (its synchronizer,
      // the sample register, the filter)
      if (evts[i] != 0) begin
        pl = ts_pay(evts[i], lvls[i], temps[i], 1'b0);
        expect_rec(5, s, pl, '1, pin_ts(a) + 2, pin_ts(a) + 8, $sformatf(
                   "sample %0d at %0d", i, temps[i]));
      end
    end
    watch                   = 1'b0;
    // The sensor stops answering: failed after the timeout, from the request's rise
    env.drv.ts[s].never_ack = 1'b1;
    env.wait_cycles(2);
    pin_t.delete();
    watch = 1'b1;
    fork
      watch_pin(PinTsReq, s, 1'b1);
    join_none
    `ARP_WAIT_UNTIL(pin_t.size() > 0, 1000, "the request that times out")
    watch = 1'b0;
    a     = pin_t[0];
    env.wait_cycles(TsTimeout + 20);
    env.read(env.regs.ts_addr(s, TS_STATUS), v, 1'b0);
    check(v[12] && v[11:10] == 2'd0 && v[9:0] == 10'd300, $sformatf(
          "sensor %0d timed out: TS_STATUS 0x%08h, expected failed, normal, average 300", s, v));
    // The timeout counts from the request's rise; the event in the cycle after its last cycle
    a  = pin_ts(a) + TsTimeout;
    pl = ts_pay(6'h20, 0, 300, 1'b1);
    expect_rec(5, s, pl, '1, a - 2, a + 6, "the sensor failed");
    // The disable: no leave event, no record
    env.wr(env.regs.th_addr(TH_CTRL), 32'h0);
    env.drv.ts[s].recover();
    env.wait_cycles(100);
    phase_end("thermal levels and a failed sensor");
  endtask

  // ---- (4) Emergency ----------------------------------------------------------------------------
  function logic [21:0] emg_pay(logic [3:0] evt, int step);
    logic [21:0] pay;
    pay      = '0;
    pay[3:0] = evt;
    pay[5:4] = 2'(step);
    pay[6]   = 1'b0;
    pay[7]   = 1'b1;  // started by TH_TRIG
    return pay;
  endfunction

  task phase_emerg();
    int unsigned          x;
    logic          [31:0] v;
    logic          [21:0] pay;
    longint               t0;
    longint               c_trip;
    arp_dom_record        r;
    x = NUM_PD - 1;
    req(x, ModeOn);
    settle("the masked domain ON");
    env.wr(env.regs.th_addr(TH_EMG_MASK), 32'h1 << x);
    env.sec.irqm.set_active(IRQ_THERM_CRIT, 1'b1);
    phase_begin(32'h41);
    // The trip holds every reset domain in reset (the thermal cause): the scoreboard takes the
    // resets as a system reset from its rise
    c_trip = -1;
    fork
      begin
        @(posedge env.pmu_vif.thermtrip);
        env.sb.sys_rst_active = 1'b1;
        // The edge opens a cycle the pin monitor numbers at its next negative edge
        c_trip                = env.cycle() + 1;
      end
    join_none
    t0 = ts_now();
    env.wr(env.regs.th_addr(TH_TRIG), TH_TRIG_KEY);
    env.model.emergency_off(32'h1 << x);
    `ARP_WAIT_UNTIL(env.mon.rec[x] != null, 4000, "the masked domain's emergency OFF")
    r = env.mon.rec[x];
    `ARP_WAIT_UNTIL(env.pmu_vif.thermtrip === 1'b1, 20000, "thermtrip_o")
    env.wait_cycles(2);
    env.read(env.regs.th_addr(TH_STATUS), v, 1'b0);
    check(v[9:8] == 2'd3 && !v[10] && v[11], $sformatf(
          "TH_STATUS 0x%08h: expected tripped (step 3), not by timeout, started by TH_TRIG", v));
    check(r.to_mode == ModeOff && c_trip > r.t_close, $sformatf(
          "masked domain at the pins: %s; the trip at %0d", r.sprint(), c_trip));
    // Step 1 from the command; step 2 before the domain's transition at the pins
    expect_rec(6, 0, emg_pay(4'h1, 1), '1, t0, pin_ts(r.t_open), "emergency started");
    expect_rec(6, 0, emg_pay(4'h2, 2), '1, t0, pin_ts(r.t_open), "DVFS at the lowest points");
    pay      = '0;
    pay[1:0] = 2'(ModeOn);
    pay[3:2] = 2'(ModeOff);
    pay[6:4] = 3'd1;
    pay[9:7] = 3'd6;  // EMERG
    expect_rec(0, x, pay, '1, pin_ts(r.t_open), pin_ts(c_trip) - 1, "the masked domain OFF");
    // Step 2 ends and step 3 starts in one cycle: thermtrip_o rises in it
    expect_rec(6, 0, emg_pay(4'hC, 3), '1, pin_ts(c_trip) - 1, pin_ts(c_trip) + 1,
               "masked domains OFF, trip");
    phase_end("emergency");
  endtask

  task obs_body();
    longint o;
    setup_default();
    tr_wait_init("the trace types");
    ts_off = ts_now() - env.cycle();
    env.wait_cycles(3);
    o = ts_now() - env.cycle();
    check(o == ts_off, $sformatf("timestamp minus pin cycle %0d, then %0d", ts_off, o));
    phase_abort();
    phase_pll();
    phase_therm();
    phase_emerg();
    env.wait_cycles(20);
    tr_status();
    env.por(5);
    tr_wait_init("after the power-on reset");
  endtask
endclass
