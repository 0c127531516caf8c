// Trace records of clock monitor faults (type 11) and droop throttle starts (type 12)
// (specification: transition trace buffer, types 11 and 12, capture, trigger; clock frequency
// monitors, windows and judgement, events, interaction with the PLL manager; droop throttle,
// hold, registers). Every record is read back over APB and compared by the trace model; the test
// checks the fields itself against what it knows apart from the trace: the monitor's window, its
// limits and the clock periods it drives (the count's bound), CM_STATUS and CM_EVT read after the
// fault, PLL_STATUS read before and after a fallback, DVFS_DROOP_CNT read before and after, the
// number of droop rises it made, and the timestamp window of each fault and rise (the timer
// model's timestamp): exactly one record of the right type, INST and timestamp per fault or start.
// Clock monitors: a range fault of a running PLL and of the reference clock (limits that exclude
// the real count), with CM_CTRL FB_EN clear, and with FB_EN set on a PLL's monitor (the loss and
// relock records of the fallback, and no other PLL record); a no-edge fault of a PLL whose clock
// the test bench stops while it is locked; no record with TR_TYPE_EN bit 11 clear; the trigger on
// type 11. Droop: throttle starts on every DVFS domain with the count, several in a row, all
// domains in one cycle, TR_TYPE_EN bit 12 clear, and pulses shorter than an aon_clk cycle (a
// record exactly when the count moved; none for a pulse between two aon_clk edges).
class arp_test_trace_cmdroop extends arp_test_stats_base;
  localparam int unsigned W = 512;  // monitor window, aon_clk cycles
  localparam int unsigned HOLD = 8;  // DVFS_DROOP.HOLD
  localparam int unsigned TyCm = 11;
  localparam int unsigned TyDroop = 12;

  int unsigned n_short_seen;

  function new(arp_env env, string name);
    super.new(env, name);
    n_short_seen = 0;
  endfunction

  // ---- Helpers -------------------------------------------------------------------------------
  // The timer model's timestamp of the current aon_clk cycle (taken just after a falling edge, once
  // the models have stepped it)
  task now_ts(output longint ts);
    env.wait_cycles(1);
    #(1ps);
    ts = longint'(env.model.wk.T);
  endtask

  function int unsigned mon_period_ps(int unsigned m);
    return (m < NUM_PLL) ? pll_period_ps(m) : REF_PERIOD_PS;
  endfunction

  // The count of a window of w cycles for monitor m: floor(x) - 1 to ceil(x) + 1, x = w T_aon /
  // T_mon (clock monitors, measurement)
  function void cm_bound(int unsigned m, int unsigned w, output int unsigned lo,
                         output int unsigned hi);
    longint unsigned num;
    longint unsigned per;
    num = longint'(w) * AON_PERIOD_PS;
    per = mon_period_ps(m);
    lo  = int'(num / per) - 1;
    hi  = int'((num + per - 1) / per) + 1;
  endfunction

  // Every record written since the last restart (WPTR words from 0; the ring must not wrap)
  task tr_records(output logic [63:0] recs[$]);
    logic        [31:0] st;
    logic        [31:0] lo;
    logic        [31:0] hi;
    int unsigned        n;
    recs.delete();
    tr_drain("records written");
    env.read(tr_reg(TR_STATUS), st);
    check(!st[2], "the trace wrapped within one phase (test error)");
    n = st[31:16];
    if (n == 0) return;
    env.wr(tr_reg(TR_RPTR), 32'h0);
    for (int i = 0; i < n; i++) begin
      env.read(tr_reg(TR_DATA_LO), lo);
      env.read(tr_reg(TR_DATA_HI), hi);
      recs.push_back({hi, lo});
    end
  endtask

  static function int unsigned r_type(logic [63:0] r);
    return r[31:28];
  endfunction

  static function int unsigned r_inst(logic [63:0] r);
    return r[27:22];
  endfunction

  // The records of type ty and instance inst among recs, in the order written
  function void pick(logic [63:0] recs[$], int unsigned ty, int unsigned inst,
                     ref logic [63:0] out[$]);
    out.delete();
    foreach (recs[i]) if (r_type(recs[i]) == ty && r_inst(recs[i]) == inst) out.push_back(recs[i]);
  endfunction

  function int unsigned n_type(logic [63:0] recs[$], int unsigned ty);
    int unsigned n;
    n = 0;
    foreach (recs[i]) if (r_type(recs[i]) == ty) n++;
    return n;
  endfunction

  // ---- Clock monitors ------------------------------------------------------------------------
  // Monitor m programmed (window W, limits lo and hi, run count run, FB_EN fb) and enabled; ta,
  // tb: the enable's execute cycle w is in [ta + 1, tb - 1]
  task cm_start(int unsigned m, int unsigned lo, int unsigned hi, int unsigned run, bit fb,
                output longint ta, output longint tb);
    env.wr(cm_reg(m, CM_EVT), 32'h3);
    env.wr(cm_reg(m, CM_WIN), 32'(W));
    env.wr(cm_reg(m, CM_LOW), 32'(lo));
    env.wr(cm_reg(m, CM_HIGH), 32'(hi));
    env.rd(cm_reg(m, CM_HIGH));
    now_ts(ta);
    env.wr(cm_reg(m, CM_CTRL), (32'(run) << CM_CTRL_RUN_LSB) | (32'(fb) << CM_CTRL_FB_EN) | 32'h1);
    env.rd(cm_reg(m, CM_CTRL));
    tb = longint'(env.model.wk.T);
  endtask

  // Polls CM_EVT of monitor m until a bit of mask is set (every read well inside one window),
  // then disables the monitor before its next decision; returns CM_EVT and CM_STATUS as read
  task cm_catch(int unsigned m, logic [1:0] mask, int unsigned max_cycles, string what,
                output logic [31:0] evt, output logic [31:0] sts);
    int unsigned n;
    n = 0;
    do begin
      env.read(cm_reg(m, CM_EVT), evt, 1'b0);
      n += 10;
      if ((evt[1:0] & mask) == 0) env.wait_cycles(4);
    end while ((evt[1:0] & mask) == 0 && n < max_cycles);
    env.wr(cm_reg(m, CM_CTRL), 32'h0);
    env.read(cm_reg(m, CM_STATUS), sts, 1'b0);
    check((evt[1:0] & mask) != 0, $sformatf(
          "%s: monitor %0d made no fault (CM_EVT 0x%0h)", what, m, evt));
    if ((evt[1:0] & mask) != 0) env.sec.irqm.event_inst(IRQ_CLKMON, m);
  endtask

  // The one type 11 record of monitor m among recs, checked against CM_STATUS as read after the
  // disable, the kind of fault, the count's bound (range fault) and the window grid from the
  // enable: its timestamp is w + 2 + j W (the pulse of the decision of window j - 1), j >= 3
  function void cm_check(logic [63:0] recs[$], int unsigned m, bit no_edge, logic [31:0] sts,
                         longint ta, longint tb, string what, output logic [63:0] rec);
    logic        [63:0] mine    [$];
    logic        [21:0] pay;
    int unsigned        lo;
    int unsigned        hi;
    longint             ts;
    bit                 on_grid;
    rec = '0;
    foreach (recs[i]) begin
      if (r_type(recs[i]) == TyCm && r_inst(recs[i]) != m)
        check(1'b0, $sformatf(
              "%s: a type 11 record of monitor %0d: 0x%016h", what, r_inst(recs[i]), recs[i]));
    end
    pick(recs, TyCm, m, mine);
    check(mine.size() == 1, $sformatf(
          "%s: %0d type 11 records of monitor %0d, expected 1", what, mine.size(), m));
    if (mine.size() == 0) return;
    rec = mine[0];
    pay = rec[21:0];
    check(pay[21] == no_edge && pay[20] == !no_edge, $sformatf(
          "%s: record 0x%016h, RANGE %0b NO_EDGE %0b, expected a %s fault",
          what,
          rec,
          pay[20],
          pay[21],
          no_edge ? "no-edge" : "range"
          ));
    check(pay[19:0] == sts[19:0], $sformatf(
          "%s: record count %0d, CM_STATUS 0x%08h after the fault", what, pay[19:0], sts));
    if (no_edge) begin
      check(pay[19:0] == 0 && sts[CM_ST_NO_ANS] && !sts[CM_ST_JUDGED], $sformatf(
            "%s: no-edge record count %0d, CM_STATUS 0x%08h", what, pay[19:0], sts));
    end else begin
      cm_bound(m, W, lo, hi);
      check(pay[19:0] >= lo && pay[19:0] <= hi, $sformatf(
            "%s: record count %0d, the clock gives %0d to %0d", what, pay[19:0], lo, hi));
      check(sts[CM_ST_OOR] && sts[CM_ST_JUDGED] && !sts[CM_ST_NO_ANS] && sts[CM_ST_RUN_LSB+:4] == 0,
            $sformatf("%s: CM_STATUS 0x%08h after a range fault", what, sts));
    end
    ts      = longint'(rec[63:32]);
    on_grid = 1'b0;
    for (longint j = 3; ta + 1 + 2 + j * W <= ts; j++) begin
      if (ts - 2 - j * W >= ta + 1 && ts - 2 - j * W <= tb - 1) on_grid = 1'b1;
    end
    check(on_grid, $sformatf(
          "%s: record timestamp %0d off the window grid (enable in cycles %0d to %0d, W %0d)",
          what,
          ts,
          ta + 1,
          tb - 1,
          W
          ));
  endfunction

  // A range fault of monitor m with FB_EN clear: limits below (or above) the real count
  task cm_range(int unsigned m, bit above, int unsigned run, string what);
    logic        [31:0] evt;
    logic        [31:0] sts;
    logic        [31:0] pll0;
    logic        [31:0] pll1;
    logic        [63:0] recs [$];
    logic        [63:0] rec;
    logic        [63:0] pl   [$];
    longint             ta;
    longint             tb;
    int unsigned        lo;
    int unsigned        hi;
    cm_bound(m, W, lo, hi);
    if (m < NUM_PLL) env.read(env.regs.pll_addr(m, PLL_STATUS), pll0, 1'b0);
    tr_restart();
    if (above) cm_start(m, 0, lo / 2, run, 1'b0, ta, tb);
    else cm_start(m, 2 * hi, 20'hFFFFF, run, 1'b0, ta, tb);
    cm_catch(m, 2'b01, (4 + run) * W, what, evt, sts);
    check(evt[1:0] == 2'b01, $sformatf("%s: CM_EVT 0x%0h, expected RANGE only", what, evt));
    env.wait_cycles(2 * W);
    tr_records(recs);
    cm_check(recs, m, 1'b0, sts, ta, tb, what, rec);
    // No fallback: the PLL stays locked, no PLL record, its loss count unchanged
    if (m < NUM_PLL) begin
      env.read(env.regs.pll_addr(m, PLL_STATUS), pll1, 1'b0);
      check(pll1 == pll0, $sformatf("%s: PLL_STATUS 0x%08h, 0x%08h before", what, pll1, pll0));
      for (int ty = 2; ty <= 4; ty++) begin
        pick(recs, ty, m, pl);
        check(pl.size() == 0, $sformatf("%s: a type %0d record of PLL %0d", what, ty, m));
      end
    end
    env.read(REG_IRQ_RAW, evt);
    check(evt[IRQ_CLKMON], $sformatf("%s: IRQ_RAW 0x%08h without CLKMON", what, evt));
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_CLKMON);
    env.wr(cm_reg(m, CM_EVT), 32'h3);
    $display("%t CMDROOP %s: monitor %0d range fault, record 0x%016h, CM_STATUS 0x%08h", $realtime,
             what, m, rec, sts);
  endtask

  // A range fault of PLL p's monitor with FB_EN set: the fault is a lock loss of the PLL manager
  // (a loss record one cycle after the fault's, with the loss count plus one and state FB_ENTER),
  // then the relock (a relock record, LOCKED); no other record of the PLL
  task cm_fallback(int unsigned p, string what);
    logic                  [31:0] evt;
    logic                  [31:0] sts;
    logic                  [31:0] v;
    logic                  [63:0] recs[$];
    logic                  [63:0] rec;
    logic                  [63:0] pl  [$];
    longint                       ta;
    longint                       tb;
    int unsigned                  lo;
    int unsigned                  hi;
    arp_pkg::arp_pll_sts_t        st0;
    arp_pkg::arp_pll_sts_t        st1;
    bit                           up;
    cm_bound(p, W, lo, hi);
    env.read(env.regs.pll_addr(p, PLL_STATUS), v, 1'b0);
    st0 = arp_pkg::arp_pll_sts_t'(v[$bits(arp_pkg::arp_pll_sts_t)-1:0]);
    check(st0.state == arp_pkg::PLL_ST_LOCKED, $sformatf("%s: PLL %0d not locked", what, p));
    tr_restart();
    cm_start(p, 0, lo / 2, 1, 1'b1, ta, tb);
    cm_catch(p, 2'b01, 5 * W, what, evt, sts);
    env.sec.irqm.event_inst(IRQ_PLL, p);
    // The relock
    up = 1'b0;
    for (int n = 0; n < 100 && !up; n++) begin
      env.wait_cycles(10);
      env.read(env.regs.pll_addr(p, PLL_STATUS), v, 1'b0);
      st1 = arp_pkg::arp_pll_sts_t'(v[$bits(arp_pkg::arp_pll_sts_t)-1:0]);
      up  = st1.state == arp_pkg::PLL_ST_LOCKED && !st1.fallback;
    end
    check(up, $sformatf("%s: PLL %0d not locked again after the fallback", what, p));
    check(st1.loss_cnt == st0.loss_cnt + 1, $sformatf(
          "%s: PLL %0d loss count %0d, %0d before the fault", what, p, st1.loss_cnt, st0.loss_cnt));
    env.wait_cycles(2 * W);
    tr_records(recs);
    cm_check(recs, p, 1'b0, sts, ta, tb, what, rec);
    pick(recs, 3, p, pl);
    check(pl.size() == 1, $sformatf(
          "%s: %0d loss records of PLL %0d, expected 1", what, pl.size(), p));
    if (pl.size() == 1) begin
      check(pl[0][63:32] == rec[63:32] + 1, $sformatf(
            "%s: loss record 0x%016h, the fault's timestamp %0d plus one expected",
            what,
            pl[0],
            rec[63:32]
            ));
      check(pl[0][10] && !pl[0][8] && !pl[0][9], $sformatf(
            "%s: loss record 0x%016h without LOSS", what, pl[0]));
      check(pl[0][18:11] == st0.loss_cnt + 1, $sformatf(
            "%s: loss record 0x%016h, loss count %0d expected", what, pl[0], st0.loss_cnt + 1));
      check(pl[0][21:19] == 3'(arp_pkg::PLL_ST_FB_ENTER), $sformatf(
            "%s: loss record 0x%016h, state FB_ENTER expected", what, pl[0]));
    end
    pick(recs, 4, p, pl);
    check(pl.size() == 1, $sformatf(
          "%s: %0d relock records of PLL %0d, expected 1", what, pl.size(), p));
    if (pl.size() == 1) begin
      check(
          pl[0][63:32] > rec[63:32] + 1 && pl[0][8] && !pl[0][9] && !pl[0][10] &&
              pl[0][18:11] == st0.loss_cnt + 1,
          $sformatf("%s: relock record 0x%016h after the fault at %0d", what, pl[0], rec[63:32]));
    end
    pick(recs, 2, p, pl);
    check(pl.size() == 0, $sformatf("%s: a lock record of PLL %0d", what, p));
    env.wr(env.regs.pll_glb_addr(PLL_EVT), 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, (32'h1 << IRQ_CLKMON) | (32'h1 << IRQ_PLL));
    env.wr(cm_reg(p, CM_EVT), 32'h3);
    $display("%t CMDROOP %s: PLL %0d fallback, fault record 0x%016h, loss count %0d to %0d",
             $realtime, what, p, rec, st0.loss_cnt, st1.loss_cnt);
  endtask

  // A no-edge fault: PLL p's clock stopped by the test bench while the PLL stays locked (its lock
  // pin high), in range before it (judged windows with no fault)
  task cm_no_edge(int unsigned p, string what);
    logic        [31:0] evt;
    logic        [31:0] sts;
    logic        [63:0] recs    [$];
    logic        [63:0] rec;
    longint             ta;
    longint             tb;
    longint             ts_stop;
    int unsigned        lo;
    int unsigned        hi;
    cm_bound(p, W, lo, hi);
    tr_restart();
    cm_start(p, lo, hi, 1, 1'b0, ta, tb);
    env.wait_cycles(5 * W);
    env.read(cm_reg(p, CM_EVT), evt, 1'b0);
    env.read(cm_reg(p, CM_STATUS), sts, 1'b0);
    check(evt[1:0] == 0, $sformatf("%s: CM_EVT 0x%0h with the count in range", what, evt));
    check(sts[CM_ST_JUDGED] && !sts[CM_ST_OOR] && sts[19:0] >= lo && sts[19:0] <= hi, $sformatf(
          "%s: CM_STATUS 0x%08h in range, the clock gives %0d to %0d", what, sts, lo, hi));
    now_ts(ts_stop);
    env.pmu_vif.pll_stop[p] = 1'b1;
    cm_catch(p, 2'b10, 3 * W, what, evt, sts);
    env.pmu_vif.pll_stop[p] = 1'b0;
    check(evt[1:0] == 2'b10, $sformatf("%s: CM_EVT 0x%0h, expected NO_EDGE only", what, evt));
    env.wait_cycles(2 * W);
    tr_records(recs);
    cm_check(recs, p, 1'b1, sts, ta, tb, what, rec);
    // Within two windows of the stop (the decision of the window it stopped in, or the next)
    check(rec[63:32] > ts_stop && rec[63:32] <= ts_stop + 2 * W + 2, $sformatf(
          "%s: record timestamp %0d, clock stopped in cycle %0d", what, rec[63:32], ts_stop));
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_CLKMON);
    env.wr(cm_reg(p, CM_EVT), 32'h3);
    $display("%t CMDROOP %s: PLL %0d no-edge fault, record 0x%016h, CM_STATUS 0x%08h", $realtime,
             what, p, rec, sts);
  endtask

  // TR_TYPE_EN bit 11 clear: a range fault of the reference clock's monitor (CM_EVT shows it) and
  // a power domain's transitions: the type 0 records written, no type 11
  task cm_type_off(string what);
    logic        [31:0] evt;
    logic        [31:0] sts;
    logic        [63:0] recs[$];
    longint             ta;
    longint             tb;
    int unsigned        lo;
    int unsigned        hi;
    cm_bound(NUM_PLL, W, lo, hi);
    tr_restart();
    env.wr(tr_reg(TR_TYPE_EN), TR_TYPE_EN_RST & ~(32'h1 << TyCm));
    env.rd(tr_reg(TR_TYPE_EN));
    cm_start(NUM_PLL, 0, lo / 2, 1, 1'b0, ta, tb);
    cm_catch(NUM_PLL, 2'b01, 5 * W, what, evt, sts);
    req(0, ModeOn);
    settle({what, ": PD0 ON"});
    req(0, ModeOff);
    settle({what, ": PD0 OFF"});
    tr_records(recs);
    check(n_type(recs, TyCm) == 0, $sformatf("%s: a type 11 record with its type disabled", what));
    check(n_type(recs, 0) == 2, $sformatf(
          "%s: %0d type 0 records, expected 2", what, n_type(recs, 0)));
    env.wr(tr_reg(TR_TYPE_EN), TR_TYPE_EN_RST);
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_CLKMON);
    env.wr(cm_reg(NUM_PLL, CM_EVT), 32'h3);
  endtask

  // The trigger on type 11 with TR_TRIG_POST 0: a power domain's records before, the monitor's
  // fault record stops the trace (TR_TRIG_POS its word, the last written), a transition after it
  // leaves no record
  task cm_trigger(int unsigned m, string what);
    logic        [31:0] evt;
    logic        [31:0] sts;
    logic        [31:0] v;
    logic        [31:0] pos;
    logic        [63:0] recs[$];
    longint             ta;
    longint             tb;
    int unsigned        lo;
    int unsigned        hi;
    cm_bound(m, W, lo, hi);
    tr_restart();
    env.wr(tr_reg(TR_TRIG_TYPES), 32'h1 << TyCm);
    env.wr(tr_reg(TR_TRIG_POST), 32'h0);
    tr_ctrl(1'b1, 1'b0, 1'b1);
    req(0, ModeOn);
    settle({what, ": PD0 ON"});
    cm_start(m, 2 * hi, 20'hFFFFF, 1, 1'b0, ta, tb);
    cm_catch(m, 2'b01, 5 * W, what, evt, sts);
    tr_drain(what);
    env.read(tr_reg(TR_STATUS), v);
    env.read(tr_reg(TR_TRIG_POS), pos);
    check(v[4] && v[6:5] == 2'd3 && pos[31] && 32'(pos[15:0]) + 1 == 32'(v[31:16]), $sformatf(
          "%s: TR_STATUS 0x%08h, TR_TRIG_POS 0x%08h after the fault", what, v, pos));
    req(0, ModeOff);
    settle({what, ": PD0 OFF"});
    // The RAM up to the trigger record (tr_records reads WPTR words)
    tr_records(recs);
    check(recs.size() == 32'(pos[15:0]) + 1 && recs.size() >= 2 && r_type(recs[$]
          ) == TyCm && r_inst(recs[$]) == m && n_type(recs, TyCm) == 1 && n_type(recs, 0) == 1,
          $sformatf(
          "%s: %0d records with the trigger at word %0d, the last 0x%016h",
          what,
          recs.size(),
          pos[15:0],
          recs.size() > 0 ? recs[$] : 64'h0
          ));
    env.read(REG_IRQ_RAW, v);
    check(v[IRQ_TRACE] && v[IRQ_CLKMON], $sformatf("%s: IRQ_RAW 0x%08h", what, v));
    env.wr(REG_IRQ_RAW, (32'h1 << IRQ_CLKMON) | (32'h1 << IRQ_TRACE));
    env.wr(cm_reg(m, CM_EVT), 32'h3);
    tr_ctrl(1'b1, 1'b0, 1'b0);
    env.wr(tr_reg(TR_TRIG_TYPES), 32'h0);
    tr_restart();
    tr_status();
  endtask

  // ---- Droop ---------------------------------------------------------------------------------
  // One rise of the droop inputs of mask, held for hi aon_clk cycles; t_up: the timestamp of the
  // rise's cycle (the input rises just after that cycle's falling edge)
  task droop_pulse(logic [3:0] mask, int unsigned hi, output longint t_up);
    now_ts(t_up);
    for (int k = 0; k < NUM_DVFS; k++) if (mask[k]) env.pmu_vif.droop[k] = 1'b1;
    env.wait_cycles(hi);
    for (int k = 0; k < NUM_DVFS; k++) if (mask[k]) env.pmu_vif.droop[k] = 1'b0;
    env.wait_cycles(HOLD + 20);
  endtask

  task droop_cnt(int unsigned k, output logic [31:0] v);
    env.read(dvfs_reg(k, DVFS_DROOP_CNT), v, 1'b0);
  endtask

  // The type 12 records of domain k among recs against the starts the test made: one per rise,
  // the count c0 + 1, c0 + 2, ... in order, the timestamp 3 or 4 cycles after the rise's cycle
  // (the aon synchronizer's 2 to 3 cycles, then the hold register)
  function void droop_check(logic [63:0] recs[$], int unsigned k, logic [31:0] c0, longint t_up[$],
                            string what);
    logic [63:0] mine[$];
    pick(recs, TyDroop, k, mine);
    check(mine.size() == t_up.size(), $sformatf(
          "%s: %0d type 12 records of DVFS %0d, %0d rises", what, mine.size(), k, t_up.size()));
    foreach (mine[i]) begin
      longint d;
      if (i >= t_up.size()) break;
      d = longint'(mine[i][63:32]) - t_up[i];
      check(mine[i][15:0] == 16'(c0 + i + 1) && mine[i][21:16] == 0, $sformatf(
            "%s: DVFS %0d record %0d 0x%016h, count %0d expected", what, k, i, mine[i], c0 + i + 1
            ));
      check(d >= 3 && d <= 4, $sformatf(
            "%s: DVFS %0d record %0d timestamp %0d cycles after the rise (3 to 4)", what, k, i, d));
    end
  endfunction

  task droop_body();
    logic   [31:0] c0  [NUM_DVFS];
    logic   [31:0] c1;
    logic   [31:0] v;
    logic   [63:0] recs[       $];
    longint        t_up[NUM_DVFS] [$];
    longint        t;
    for (int k = 0; k < NUM_DVFS; k++) begin
      env.wr(dvfs_reg(k, DVFS_DROOP), (32'(HOLD) << DVFS_DROOP_HOLD_LSB) | 32'h1);
      env.rd(dvfs_reg(k, DVFS_DROOP));
    end
    for (int c = 0; c < NUM_CLK; c++) begin
      if (clk_dvfs(c) >= 0) env.mon.set_clk_period(c, 16 * REF_PERIOD_PS);
    end
    // Three starts on each domain in turn
    tr_restart();
    for (int k = 0; k < NUM_DVFS; k++) droop_cnt(k, c0[k]);
    for (int k = 0; k < NUM_DVFS; k++) begin
      for (int i = 0; i < 3; i++) begin
        droop_pulse(4'(1 << k), 6 + 4 * i, t);
        t_up[k].push_back(t);
        env.sec.irqm.event_inst(IRQ_DVFS, k);
      end
    end
    tr_records(recs);
    for (int k = 0; k < NUM_DVFS; k++) begin
      droop_cnt(k, c1);
      check(c1 == c0[k] + 3, $sformatf(
            "DVFS %0d: DVFS_DROOP_CNT %0d after 3 rises, %0d before", k, c1, c0[k]));
      droop_check(recs, k, c0[k], t_up[k], "three rises");
      env.read(dvfs_reg(k, DVFS_EVT), v, 1'b0);
      check(v[DVFS_EVT_THROTTLE], $sformatf("DVFS %0d: DVFS_EVT 0x%08h, THROTTLE clear", k, v));
      env.wr(dvfs_reg(k, DVFS_EVT), 32'h1 << DVFS_EVT_THROTTLE);
      t_up[k].delete();
    end
    check(n_type(recs, TyDroop) == 3 * NUM_DVFS, $sformatf(
          "three rises: %0d type 12 records", n_type(recs, TyDroop)));
    // Every domain's input rising in one cycle: a record of each, one timestamp
    tr_restart();
    for (int k = 0; k < NUM_DVFS; k++) droop_cnt(k, c0[k]);
    droop_pulse(4'((1 << NUM_DVFS) - 1), 10, t);
    tr_records(recs);
    for (int k = 0; k < NUM_DVFS; k++) begin
      t_up[k].push_back(t);
      droop_check(recs, k, c0[k], t_up[k], "every domain at once");
      t_up[k].delete();
    end
    // TR_TYPE_EN bit 12 clear: two starts counted, not recorded; then one recorded with the count
    tr_restart();
    droop_cnt(0, c0[0]);
    env.wr(tr_reg(TR_TYPE_EN), TR_TYPE_EN_RST & ~(32'h1 << TyDroop));
    env.rd(tr_reg(TR_TYPE_EN));
    droop_pulse(4'h1, 10, t);
    droop_pulse(4'h1, 10, t);
    tr_records(recs);
    check(n_type(recs, TyDroop) == 0, "a type 12 record with its type disabled");
    droop_cnt(0, c1);
    check(c1 == c0[0] + 2, $sformatf("type 12 disabled: DVFS_DROOP_CNT %0d, %0d before", c1, c0[0]
          ));
    env.wr(tr_reg(TR_TYPE_EN), TR_TYPE_EN_RST);
    env.rd(tr_reg(TR_TYPE_EN));
    droop_pulse(4'h1, 10, t);
    t_up[0].push_back(t);
    tr_records(recs);
    droop_check(recs, 0, c1, t_up[0], "type 12 enabled again");
    t_up[0].delete();
    // Pulses shorter than an aon_clk cycle at random phases (droop throttle, hold: seen by the aon
    // synchronizer or not): a start, and its record, exactly when DVFS_DROOP_CNT moved; none for
    // a pulse with no rising aon_clk edge in it
    for (int i = 0; i < 16; i++) short_droop(i);
    $display("CMDROOP %s: %0d of 16 short droop pulses started a throttle", name, n_short_seen);
    env.wr(dvfs_reg(0, DVFS_EVT), 32'h1 << DVFS_EVT_THROTTLE);
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_DVFS);
  endtask

  // A pulse of w ps starting off ps after a falling aon_clk edge (the rising edge half a period
  // later is inside it when off < T_aon / 2 < off + w)
  task short_droop(int unsigned i);
    logic        [31:0] c0;
    logic        [31:0] c1;
    logic        [63:0] recs    [$];
    longint             t_up    [$];
    longint             t;
    int unsigned        off;
    int unsigned        w;
    bit                 edge_in;
    tr_restart();
    droop_cnt(0, c0);
    off = $urandom_range(AON_PERIOD_PS / 2 + 900, 1);
    w   = $urandom_range(AON_PERIOD_PS - 1100, 100);
    if (i < 4) begin
      // Two pulses that hold a rising edge and two that do not, the others at random
      off = (i % 2 == 0) ? AON_PERIOD_PS / 2 - 500 : AON_PERIOD_PS / 2 + 100;
      w   = (i % 2 == 0) ? 1000 : 600;
    end
    edge_in = off < AON_PERIOD_PS / 2 && off + w > AON_PERIOD_PS / 2;
    now_ts(t);
    #((off - 1) * 1ps);
    env.pmu_vif.droop[0] = 1'b1;
    #(w * 1ps);
    env.pmu_vif.droop[0] = 1'b0;
    env.wait_cycles(HOLD + 20);
    droop_cnt(0, c1);
    tr_records(recs);
    check(c1 == c0 || c1 == c0 + 1, $sformatf(
          "short pulse %0d (%0d ps at %0d ps): DVFS_DROOP_CNT %0d, %0d before", i, w, off, c1, c0));
    check(
        edge_in || c1 == c0, $sformatf(
        "short pulse %0d (%0d ps at %0d ps) between two aon_clk edges started a throttle", i, w, off
        ));
    if (c1 == c0 + 1) begin
      n_short_seen++;
      t_up.push_back(t);
      env.sec.irqm.event_inst(IRQ_DVFS, 0);
    end
    droop_check(recs, 0, c0, t_up, $sformatf("short pulse %0d", i));
  endtask

  // ---- The test ------------------------------------------------------------------------------
  task obs_body();
    int unsigned pf;
    int unsigned pn;
    setup_default();
    tr_wait_init("the test's start");
    tr_ctrl(1'b1, 1'b0, 1'b0);
    pf = NUM_PLL - 1;
    pn = NUM_PLL / 2;
    // The reference clock's monitor has no FB_EN: written, it reads 0
    env.wr(cm_reg(NUM_PLL, CM_CTRL), 32'h2);
    env.rd(cm_reg(NUM_PLL, CM_CTRL));
    env.rd(cm_reg(0, CM_WIN));
    cm_range(0, 1'b1, 1, "PLL 0 above its high limit");
    cm_range(NUM_PLL, 1'b0, 2, "reference clock below its low limit, RUN 2");
    cm_fallback(pf, "PLL monitor with FB_EN");
    cm_no_edge(pn, "PLL clock stopped");
    cm_type_off("type 11 disabled");
    cm_trigger(NUM_PLL, "trigger on type 11");
    droop_body();
    env.check_status();
    check(tr.cov_type[TyCm] > 0 && tr.cov_type[TyDroop] > 0, "no record of type 11 or 12 written");
  endtask
endclass
