// Reference model of the clock frequency monitors (specification: clock frequency monitors), one
// state per monitor (PLL p, then the reference clock), advanced once per aon_clk cycle from the
// clock monitor probe. Its own registers take the writes the test announces, each at the strobe
// of range 14 that executes it; from them it times every window (EN, W_eff, the window counter)
// and decides each window by rules 1 to 4 with the run count, RUN_eff and the limits; J from the
// PLL manager's judged level (itself checked against the PLL model's state). A(k) and N(k) come
// from the monitored clock's edges, which the test bench generates: no answer for certain when
// fewer than four edges follow the window's request edge inside it, an answer for certain when
// the request was sent and the capture's edge comes early enough, the count within one edge of
// the edges between two on-time request edges; otherwise the status shows which. Checked in
// every cycle: the status only at a decision, with the expected fields; the fault pulse and the
// monitor fault to the PLL manager only in the cycle after a decision that faults; and for a
// fault taken as a lock loss, judged low and the fallback request high one cycle later (the PLL
// model is told of the loss). Predicted: CM_STATUS, CM_EVT, the registers read back, and the
// pending bit of source 24 per instance. Times are aon_clk cycles of the probe.
class arp_cm_model;
  localparam int unsigned NM = NUM_PLL + 1;
  localparam int unsigned REF = NUM_PLL;
  localparam logic [4:0] O_CTRL = 5'h00;
  localparam logic [4:0] O_WIN = 5'h04;
  localparam logic [4:0] O_LOW = 5'h08;
  localparam logic [4:0] O_HIGH = 5'h0C;
  localparam logic [4:0] O_STATUS = 5'h10;
  localparam logic [4:0] O_EVT = 5'h14;
  localparam realtime T_AON = AON_PERIOD_PS / 1000.0;
  localparam realtime GAP_MAX = 20.0;  // ns: the longest edge gap of a clock running correctly
  localparam int unsigned ANS_MARGIN = 5;  // aon_clk cycles from the capture to the answer
  // Cycles after the PLL model's lock by which the PLL manager is LOCKED (lock synchronizer,
  // FB_EXIT and the clocks' switch back onto the PLL)
  localparam int unsigned JUDGE_SLACK = 400;

  typedef struct {
    int          k;
    longint      s_k;
    longint      s_next;
    realtime     t_req;
    realtime     t_end;
    longint      elo;
    longint      ehi;
    bit          j;
    int          sent;     // the request was sent: 1, 0 or -1 (not known)
    realtime     t4;       // 4th edge after the request edge (-1: none in the window)
    realtime     tcap;     // edge by which the capture is certain (-1: none in the window)
    realtime     gap;      // longest edge gap in the window
    int unsigned w_eff;
    logic [31:0] ctrl;     // registers of the decision cycle
    logic [19:0] low;
    logic [19:0] high;
    bit          cfg_set;
  } win_t;

  typedef struct {
    int          m;
    logic [4:0]  off;
    logic [31:0] data;
    logic [3:0]  strb;
  } wr_t;

  typedef struct {
    logic [9:0]  addr;
    logic [31:0] v;
    longint      t;
    bit          used;
  } rd_t;

  arp_pll_ref pll;
  arp_sec_irq irqm;
  bit active;
  longint now;
  int unsigned n_errors;
  int unsigned max_print;
  // Registers as visible in the current cycle
  logic [31:0] ctrl[NM];
  logic [15:0] win[NM];
  logic [19:0] low[NM];
  logic [19:0] high[NM];
  logic [1:0] evt_reg[NM];
  bit pend[NM];  // pending bit of source 24, instance m (cleared by clear_pending)
  logic [31:0] sts[NM];  // status of the last decision ([23] zero)
  // Window in progress
  bit on[NM];
  longint wcnt[NM];
  int kidx[NM];
  win_t cur[NM];
  int n_after[NM];  // edges after the request edge of the window in progress
  realtime last_edge[NM];
  realtime prev_rt;
  int ready[NM];  // the request crossing is ready at the next window start: 1, 0, -1 unknown
  bit first_en[NM];  // no enable since reset yet (both crossings idle)
  win_t done_w[NM][$];  // windows ended, waiting for their decision
  // Decision history
  bit j_prev[NM];
  int a_prev[NM];
  int a_prev2[NM];
  bit ontime_prev[NM];
  longint elo_prev[NM];
  longint ehi_prev[NM];
  int unsigned run[NM];
  logic [1:0] pulse_now[NM];
  longint fb_chk_t[NM];  // cycle in which judged must be low and the fallback requested (-1)
  // Announced writes and read strobes
  wr_t wq[$];
  rd_t rq[$];
  // Figures for the tests
  int unsigned n_dec[NM];
  int unsigned n_rule[NM][5];  // decisions by rule 1 to 4 (index 0 unused)
  int unsigned n_oor[NM];
  int unsigned n_range[NM];
  int unsigned n_noedge[NM];
  int unsigned n_loss[NM];
  int unsigned n_cnt_chk[NM];
  int unsigned n_at_low[NM];
  int unsigned n_below_low[NM];
  int unsigned n_at_high[NM];
  int unsigned n_above_high[NM];
  int last_k[NM];  // window of the last decision
  int last_rule[NM];
  int last_n[NM];
  int last_fault_k[NM];
  longint last_fault_t[NM];  // cycle of the last fault pulse
  longint last_dec_t[NM];
  int unsigned n_fault_ignored[NM];  // monitor faults that reached a PLL not LOCKED
  longint win_start[NM][$];  // first cycle of each window since the last enable (S_k)
  longint judged_rise_t[NM];  // last cycle in which the judged level rose (-1: none)
  logic judged_q[NM];
  int unsigned n_clr_hit[NM];  // CM_EVT clears executed in the cycle of a fault pulse
  int fault_ks[NM][$];  // windows whose decision faulted since the last enable

  function new(arp_pll_ref pll, arp_sec_irq irqm);
    this.pll  = pll;
    this.irqm = irqm;
    max_print = 20;
    reset();
  endfunction

  function void reset();
    active   = 1'b0;
    now      = 0;
    n_errors = 0;
    prev_rt  = 0.0;
    wq.delete();
    rq.delete();
    for (int m = 0; m < NM; m++) begin
      ctrl[m]      = '0;
      win[m]       = 16'h0400;
      low[m]       = '0;
      high[m]      = 20'hF_FFFF;
      evt_reg[m]   = '0;
      pend[m]      = 1'b0;
      sts[m]       = '0;
      on[m]        = 1'b0;
      wcnt[m]      = 0;
      kidx[m]      = 0;
      n_after[m]   = 0;
      last_edge[m] = 0.0;
      ready[m]     = 1;
      first_en[m]  = 1'b1;
      done_w[m].delete();
      clear_history(m);
      pulse_now[m] = '0;
      fb_chk_t[m]  = -1;
      n_dec[m]     = 0;
      for (int r = 0; r < 5; r++) n_rule[m][r] = 0;
      n_oor[m]           = 0;
      n_range[m]         = 0;
      n_noedge[m]        = 0;
      n_loss[m]          = 0;
      n_cnt_chk[m]       = 0;
      n_at_low[m]        = 0;
      n_below_low[m]     = 0;
      n_at_high[m]       = 0;
      n_above_high[m]    = 0;
      last_k[m]          = -1;
      last_rule[m]       = 0;
      last_n[m]          = 0;
      last_fault_k[m]    = -1;
      last_fault_t[m]    = -1;
      last_dec_t[m]      = -1;
      n_fault_ignored[m] = 0;
      win_start[m].delete();
      judged_rise_t[m] = -1;
      judged_q[m]      = (m == REF);
      n_clr_hit[m]     = 0;
      fault_ks[m].delete();
    end
  endfunction

  function void clear_history(int unsigned m);
    j_prev[m]      = 1'b0;
    a_prev[m]      = 0;
    a_prev2[m]     = 0;
    ontime_prev[m] = 1'b0;
    elo_prev[m]    = 0;
    ehi_prev[m]    = 0;
    run[m]         = 0;
  endfunction

  function void fail(int unsigned m, string msg);
    n_errors++;
    if (n_errors <= max_print) begin
      $error("CM MODEL cycle %0d: monitor %0d%s: %s", now, m, (m == REF) ? " (ref_clk)" : "", msg);
    end
  endfunction

  // ---- Register map (specification: clock frequency monitors, registers) ------------------
  static function logic [15:0] addr_of(int unsigned m, logic [4:0] off);
    return 16'(16'h5800 + ((m == REF) ? 16'h100 : 16'(32 * m)) + off);
  endfunction

  // Monitor of an offset in range 14 and the offset in its block; -1 when unmapped
  static function int mon_of(logic [9:0] a, output logic [4:0] off);
    off = a[4:0];
    if (a[4:0] > O_EVT) return -1;
    if (a[9:5] == 5'h08) return REF;
    if (a[9:8] == 2'b00 && a[7:5] < NUM_PLL) return int'(a[7:5]);
    return -1;
  endfunction

  static function logic [31:0] ctrl_mask(int unsigned m);
    return (m == REF) ? 32'h0000_00F1 : 32'h0000_00F3;
  endfunction

  static function logic [31:0] rw_mask(int unsigned m, logic [4:0] off);
    case (off)
      O_CTRL:  return ctrl_mask(m);
      O_WIN:   return 32'h0000_FFFF;
      O_LOW:   return 32'h000F_FFFF;
      O_HIGH:  return 32'h000F_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  static function logic [31:0] reset_of(logic [4:0] off);
    case (off)
      O_WIN:   return 32'h0000_0400;
      O_HIGH:  return 32'h000F_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  function logic [31:0] reg_now(int unsigned m, logic [4:0] off, logic judge);
    case (off)
      O_CTRL:   return ctrl[m];
      O_WIN:    return 32'(win[m]);
      O_LOW:    return 32'(low[m]);
      O_HIGH:   return 32'(high[m]);
      O_STATUS: return sts[m] | (32'(judge) << 23);
      O_EVT:    return 32'(evt_reg[m]);
      default:  return '0;
    endcase
  endfunction

  function int unsigned w_eff(int unsigned m);
    return (win[m] < 32) ? 32 : win[m];
  endfunction

  // A write the test makes that reaches the range (the register file executes it at its strobe)
  function void announce_write(int unsigned m, logic [4:0] off, logic [31:0] data,
                               logic [3:0] strb);
    wr_t w;
    w.m    = m;
    w.off  = off;
    w.data = data;
    w.strb = strb;
    wq.push_back(w);
  endfunction

  // A read of monitor m's register off that reached the range has completed with data: compared
  // with the value of its strobe. Returns 0 when no strobe was seen.
  function bit check_read(int unsigned m, logic [4:0] off, logic [31:0] data, string what);
    logic [9:0] a;
    a = 10'(addr_of(m, off));
    for (int i = rq.size() - 1; i >= 0; i--) begin
      if (rq[i].addr == a && !rq[i].used) begin
        rq[i].used = 1'b1;
        if (data !== rq[i].v) begin
          fail(m, $sformatf(
               "%s: read of offset 0x%02h returned 0x%08h, expected 0x%08h (strobe %0d)",
               what,
               off,
               data,
               rq[i].v,
               rq[i].t
               ));
        end
        return 1'b1;
      end
    end
    fail(m, $sformatf("%s: read of offset 0x%02h completed with no strobe of range 14", what, off));
    return 1'b0;
  endfunction

  // A write of one to IRQ_RAW bit 24 in a bank: the pending bits of that bank's instances clear
  function void clear_pending(bit nonsec, logic [NM-1:0] ns_of);
    for (int m = 0; m < NM; m++) if (ns_of[m] == nonsec) pend[m] = 1'b0;
  endfunction

  // ---- One cycle --------------------------------------------------------------------------
  function void tick();
    while (arp_cm_probe_pkg::q.size() > 0) step(arp_cm_probe_pkg::q.pop_front());
  endfunction

  function void step(arp_cm_probe_pkg::smp_t s);
    now = s.t;
    if (s.rst_n !== 1'b1) return;
    for (int m = 0; m < NM; m++) edges(m, s.rt);
    for (int m = 0; m < NM; m++) decide_and_check(m, s);
    if (s.rd === 1'b1) read_strobe(s);
    for (int m = 0; m < NM; m++) windows(m, s);
    if (s.wr === 1'b1) write_strobe(s);
    // The pulses of the cycle set CM_EVT at its end, after a clear of the same cycle (a fault in
    // the cycle of a clear leaves its bit set)
    for (int m = 0; m < NM; m++) begin
      evt_reg[m]   = evt_reg[m] | pulse_now[m];
      pulse_now[m] = '0;
    end
    prev_rt = s.rt;
  endfunction

  // New rising edges of clock m up to rt: the window's longest gap and the edges after its
  // request edge
  function void edges(int unsigned m, realtime rt);
    int i0;
    // The edges since the last cycle are the last few of the list
    i0 = arp_cm_probe_pkg::edge_t[m].size();
    while (i0 > 0 && arp_cm_probe_pkg::edge_t[m][i0-1] > prev_rt) i0--;
    for (int i = i0; i < arp_cm_probe_pkg::edge_t[m].size(); i++) begin
      realtime e;
      e = arp_cm_probe_pkg::edge_t[m][i];
      if (e > rt) break;
      if (on[m] && e - last_edge[m] > cur[m].gap) cur[m].gap = e - last_edge[m];
      if (on[m] && e > cur[m].t_req && cur[m].t_req > 0.0) begin
        n_after[m]++;
        if (n_after[m] == 4) cur[m].t4 = e;
        if (n_after[m] == ncap(cur[m].k)) cur[m].tcap = e;
      end
      last_edge[m] = e;
    end
  endfunction

  // Edges after the request edge by which the capture has happened for certain: the fourth or
  // fifth (two or three synchronizer edges, the load, the capture); in window 0 the monitored
  // domain's clock gate opens only once EN has crossed (two or three edges more)
  static function int unsigned ncap(int k);
    return (k == 0) ? 9 : 5;
  endfunction

  // The minimum window for a longest period (specification: measurement, minimum window)
  static function int unsigned w_min(realtime per_ns);
    int unsigned c;
    c = 1;
    while (c * T_AON < per_ns) c++;
    return 16 + 12 * c;
  endfunction

  // Window progression in cycle c (registers of the cycle, before its writes)
  function void windows(int unsigned m, arp_cm_probe_pkg::smp_t s);
    foreach (done_w[m][i]) begin
      if (done_w[m][i].s_next == s.t && !done_w[m][i].cfg_set) begin
        done_w[m][i].ctrl    = ctrl[m];
        done_w[m][i].low     = low[m];
        done_w[m][i].high    = high[m];
        done_w[m][i].cfg_set = 1'b1;
      end
    end
    if (!on[m]) return;
    if (wcnt[m] == 0) begin
      longint lo;
      longint hi;
      bit     ok;
      cur[m].k     = kidx[m];
      cur[m].s_k   = s.t;
      cur[m].t_req = s.rt;
      arp_cm_probe_pkg::edges_at(m, s.rt, lo, hi, ok);
      cur[m].elo     = lo;
      cur[m].ehi     = hi;
      cur[m].j       = 1'b1;
      cur[m].sent    = ready[m];
      cur[m].t4      = -1.0;
      cur[m].tcap    = -1.0;
      cur[m].gap     = s.rt - last_edge[m];
      cur[m].cfg_set = 1'b0;
      n_after[m]     = 0;
      win_start[m].push_back(s.t);
    end
    if (m != REF && s.judged[m] !== 1'b1) cur[m].j = 1'b0;
    if (wcnt[m] >= longint'(w_eff(m)) - 1) begin
      realtime g;
      cur[m].t_end  = s.rt;
      cur[m].s_next = s.t + 1;
      cur[m].w_eff  = w_eff(m);
      g             = s.rt - last_edge[m];
      if (g > cur[m].gap) cur[m].gap = g;
      done_w[m].push_back(cur[m]);
      // The next window's request is sent for certain only after an answered window whose
      // handshakes all fit (the clock regular, the window at or above the minimum)
      ready[m] = -1;
      kidx[m]++;
      wcnt[m] = 0;
    end else begin
      wcnt[m]++;
    end
  endfunction

  // The decision of an ended window, seen in the cycle after its decision cycle; then the
  // checks of every cycle
  function void decide_and_check(int unsigned m, arp_cm_probe_pkg::smp_t s);
    logic [31:0] so;
    logic [ 1:0] eo;
    bit          mf;
    so = s.sts[m];
    eo = s.evt[m];
    mf = (m < NUM_PLL) ? s.mon_fault[m] : 1'b0;
    if (fb_chk_t[m] == s.t) begin
      fb_chk_t[m] = -1;
      if (s.judged[m] !== 1'b0) fail(m, "judged still high the cycle after the loss was taken");
      if (s.fb_req[m] !== 1'b1) fail(m, "no fallback request the cycle after the loss was taken");
    end
    if (m < NUM_PLL) begin
      check_judged(m, s);
      if (s.judged[m] === 1'b1 && judged_q[m] !== 1'b1) judged_rise_t[m] = s.t;
      judged_q[m] = s.judged[m];
    end
    if (done_w[m].size() > 0 && done_w[m][0].s_next + 1 == s.t) begin
      decide(m, done_w[m].pop_front(), s);
      return;
    end
    if (so !== sts[m]) begin
      fail(m, $sformatf("status changed to 0x%08h outside a decision (model 0x%08h)", so, sts[m]));
      sts[m] = so;
    end
    if (eo !== 2'b00) fail(m, $sformatf("fault pulse %b outside a decision", eo));
    if (mf !== 1'b0) fail(m, "monitor fault to the PLL manager outside a decision");
  endfunction

  // The PLL manager's judged level against the PLL model: high only while the model has the PLL
  // LOCKED, and high once the model has had it settled there for JUDGE_SLACK cycles
  function void check_judged(int unsigned p, arp_cm_probe_pkg::smp_t s);
    if (s.judged[p] === 1'b1 && pll.st[p] != arp_pll_ref::P_LOCKED) begin
      fail(p, $sformatf("judged high with the PLL model in %s", pll.st[p].name()));
    end
    if (s.judged[p] !== 1'b1 && pll.st[p] == arp_pll_ref::P_LOCKED && pll.settled(
            p
        ) && pll.now - pll.t_state[p] > JUDGE_SLACK && fb_chk_t[p] < 0) begin
      fail(p, "judged low with the PLL model settled in LOCKED");
    end
  endfunction

  function void decide(int unsigned m, win_t w, arp_cm_probe_pkg::smp_t s);
    logic        [31:0] so;
    logic        [ 1:0] eo;
    bit                 mf;
    int                 a_cert;
    int                 a;
    int                 n;
    bit                 jk;
    bit                 jkm1;
    bit                 ontime;
    int unsigned        rule;
    logic        [31:0] exp;
    logic        [ 1:0] pulse;
    int unsigned        run_eff;
    bit                 regular;
    so     = s.sts[m];
    eo     = s.evt[m];
    mf     = (m < NUM_PLL) ? s.mon_fault[m] : 1'b0;
    // A(k): no answer for certain when fewer than four edges follow the request edge inside the
    // window (or the request was not sent), an answer for certain when it was sent and the
    // capture's edge leaves time for the answer's crossing; otherwise the status tells
    a_cert = -1;
    if (w.sent == 0 || w.t4 < 0.0 || w.t4 > w.t_end) a_cert = 0;
    else if (w.sent == 1 && w.tcap > 0.0 && w.tcap <= w.t_end - ANS_MARGIN * T_AON) a_cert = 1;
    a = !so[20];
    if (a_cert >= 0 && a != a_cert) begin
      fail(m, $sformatf(
           "window %0d: NO_ANS %0b, expected %0b (request sent %0d, edges %s)",
           w.k,
           so[20],
           !a_cert,
           w.sent,
           (w.t4 < 0.0) ? "fewer than 4" : "enough"
           ));
      a = a_cert;
    end
    n       = a ? int'(so[19:0]) : 0;
    regular = w.gap <= GAP_MAX && w.w_eff >= w_min(w.gap);
    ontime  = (w.sent == 1) && (w.k >= 1) && regular;
    jk      = w.j && (w.k >= 1);
    jkm1    = j_prev[m];
    run_eff = (w.ctrl[7:4] == 0) ? 1 : w.ctrl[7:4];
    pulse   = 2'b00;
    exp     = '0;
    if (!jkm1 || !jk) begin
      rule      = 1;
      run[m]    = 0;
      exp[19:0] = 20'(n);
      exp[20]   = !a;
    end else if (!a) begin
      rule     = 2;
      run[m]   = 0;
      exp[20]  = 1'b1;
      pulse[1] = 1'b1;
    end else if (a_prev[m] != 1 || a_prev2[m] != 1) begin
      rule      = 3;
      run[m]    = 0;
      exp[19:0] = 20'(n);
    end else begin
      bit oor;
      rule = 4;
      oor  = n < int'(w.low) || n > int'(w.high);
      if (n == int'(w.low)) n_at_low[m]++;
      if (n == int'(w.low) - 1) n_below_low[m]++;
      if (n == int'(w.high)) n_at_high[m]++;
      if (n == int'(w.high) + 1) n_above_high[m]++;
      if (oor) begin
        n_oor[m]++;
        if (run[m] + 1 >= run_eff) begin
          pulse[0] = 1'b1;
          run[m]   = 0;
        end else run[m] = run[m] + 1;
      end else run[m] = 0;
      exp[19:0]  = 20'(n);
      exp[21]    = oor;
      exp[22]    = 1'b1;
      exp[27:24] = 4'(run[m]);
      // The count against the edges between the two request edges
      if (ontime_prev[m] && ontime) begin
        longint dlo;
        longint dhi;
        dlo = w.elo - ehi_prev[m] - 1;
        dhi = w.ehi - elo_prev[m] + 1;
        n_cnt_chk[m]++;
        if (n < dlo || n > dhi) begin
          fail(m, $sformatf(
               "window %0d: COUNT %0d, expected %0d to %0d (edges %0d to %0d)",
               w.k,
               n,
               dlo,
               dhi,
               dlo + 1,
               dhi - 1
               ));
        end
      end
    end
    if (a && (n < 1 || n > 32'h8_0000)) fail(m, $sformatf("window %0d: COUNT %0d", w.k, n));
    if ((so & 32'h0F7F_FFFF) !== exp) begin
      fail(m, $sformatf("window %0d (rule %0d): status 0x%08h, expected 0x%08h", w.k, rule, so, exp
           ));
      exp = so;
    end
    if (eo !== pulse) begin
      fail(m, $sformatf("window %0d (rule %0d): fault pulse %b, expected %b", w.k, rule, eo, pulse
           ));
    end
    if (m < NUM_PLL && mf !== (pulse != 0 && w.ctrl[1])) begin
      fail(m, $sformatf(
           "window %0d: monitor fault %b, expected %b (FB_EN %b)",
           w.k,
           mf,
           pulse != 0 && w.ctrl[1],
           w.ctrl[1]
           ));
    end
    sts[m] = exp;
    n_dec[m]++;
    n_rule[m][rule]++;
    last_k[m]     = w.k;
    last_rule[m]  = rule;
    last_n[m]     = n;
    last_dec_t[m] = w.s_next;
    if (pulse != 0) begin
      pulse_now[m] = pulse;
      pend[m]      = 1'b1;
      irqm.event_inst(IRQ_CLKMON, m);
      last_fault_k[m] = w.k;
      last_fault_t[m] = s.t;
      fault_ks[m].push_back(w.k);
      if (pulse[0]) n_range[m]++;
      if (pulse[1]) n_noedge[m]++;
      // Taken by the PLL manager as a lock loss if the PLL is LOCKED in the pulse's cycle
      if (m < NUM_PLL && w.ctrl[1]) begin
        if (s.judged[m] === 1'b1) begin
          n_loss[m]++;
          pll.mon_loss(m);
          fb_chk_t[m] = s.t + 1;
        end else n_fault_ignored[m]++;
      end
    end
    // History for the next decisions
    j_prev[m]      = jk;
    a_prev2[m]     = a_prev[m];
    a_prev[m]      = a;
    ontime_prev[m] = ontime;
    elo_prev[m]    = w.elo;
    ehi_prev[m]    = w.ehi;
    // The window after this one (already started) had its request sent for certain if this
    // window was answered with every handshake inside it
    if (on[m] && cur[m].k == w.k + 1) cur[m].sent = (a && regular) ? 1 : -1;
  endfunction

  function void read_strobe(arp_cm_probe_pkg::smp_t s);
    rd_t        r;
    logic [4:0] off;
    int         m;
    m      = mon_of(s.addr, off);
    r.addr = {s.addr[9:2], 2'b00};
    r.t    = s.t;
    r.used = 1'b0;
    r.v    = '0;
    if (m < 0) begin
      fail(0, $sformatf("read strobe at unmapped offset 0x%03h of range 14", s.addr));
    end else begin
      r.v = reg_now(m, off, (m == REF) ? 1'b1 : s.judged[m]);
    end
    rq.push_back(r);
    if (rq.size() > 64) void'(rq.pop_front());
  endfunction

  function void write_strobe(arp_cm_probe_pkg::smp_t s);
    wr_t         w;
    logic [31:0] bm;
    logic [31:0] old;
    logic [31:0] nv;
    logic [ 4:0] off;
    int          m;
    m = mon_of(s.addr, off);
    if (wq.size() == 0) begin
      fail((m < 0) ? 0 : m, $sformatf(
           "write strobe at offset 0x%03h of range 14 with no write announced (0x%08h)",
           s.addr,
           s.wdata
           ));
      return;
    end
    w = wq.pop_front();
    if (m != w.m || off != w.off || s.wdata !== w.data || s.strb !== w.strb) begin
      fail(w.m, $sformatf(
           "write strobe 0x%03h data 0x%08h strobes %b, expected monitor %0d %s",
           s.addr,
           s.wdata,
           s.strb,
           w.m,
           $sformatf(
               "offset 0x%02h data 0x%08h strobes %b", w.off, w.data, w.strb
           )
           ));
    end
    m  = w.m;
    bm = {{8{w.strb[3]}}, {8{w.strb[2]}}, {8{w.strb[1]}}, {8{w.strb[0]}}};
    case (w.off)
      O_CTRL: begin
        old     = ctrl[m];
        nv      = ((old & ~bm) | (w.data & bm)) & ctrl_mask(m);
        ctrl[m] = nv;
        if (nv[0] && !old[0]) begin
          // Enable: the next cycle is the first of window 0; the window before it does not
          // exist (J(-1) = 0, A(-1) = 0); the crossings are idle only if no enable came before
          on[m]   = 1'b1;
          wcnt[m] = 0;
          kidx[m] = 0;
          clear_history(m);
          done_w[m].delete();
          win_start[m].delete();
          fault_ks[m].delete();
          ready[m]    = first_en[m] ? 1 : -1;
          first_en[m] = 1'b0;
        end else if (!nv[0] && old[0]) begin
          // Disable: the window in progress is abandoned with no decision
          on[m] = 1'b0;
          done_w[m].delete();
          clear_history(m);
          ready[m] = -1;
        end
      end
      O_WIN:   win[m] = 16'(((32'(win[m]) & ~bm) | (w.data & bm)) & 32'hFFFF);
      O_LOW:   low[m] = 20'(((32'(low[m]) & ~bm) | (w.data & bm)) & 32'hF_FFFF);
      O_HIGH:  high[m] = 20'(((32'(high[m]) & ~bm) | (w.data & bm)) & 32'hF_FFFF);
      O_EVT: begin
        logic [1:0] clr;
        clr        = w.strb[0] ? w.data[1:0] : 2'b00;
        evt_reg[m] = evt_reg[m] & ~clr;
        if ((clr & pulse_now[m]) != 0) n_clr_hit[m]++;
      end
      default: fail(m, $sformatf("write strobe at offset 0x%02h", w.off));
    endcase
  endfunction

  function string summary(int unsigned m);
    string a;
    a = $sformatf(
        "%0d decisions (rules 1-4: %0d %0d %0d %0d), %0d out of range, ",
        n_dec[m],
        n_rule[m][1],
        n_rule[m][2],
        n_rule[m][3],
        n_rule[m][4],
        n_oor[m]
    );
    return {
      a,
      $sformatf(
          "%0d range and %0d no-edge faults, %0d taken as lock losses, %0d counts checked %s",
          n_range[m],
          n_noedge[m],
          n_loss[m],
          n_cnt_chk[m],
          "against the edges"
      )
    };
  endfunction
endclass
