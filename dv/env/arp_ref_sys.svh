// Reference model of the system power-state controller (specification: system power-state
// controller section, "Controller states", "Wake condition", "Sleep handshake", "Timing" and
// "Registers"): the controller state, the system target of every domain (act, tgt), the current
// and target rows, SYS_STATUS, SYS_PARTIAL, SYS_COUNT, SYS_EVT and the events of interrupt
// source 20. It follows the domains at the pins (the monitor's settled modes and closed records)
// and the wake causes at the pins (wake inputs, sleep request, interrupt lines) or from the
// wake-up timer's programming (a comparator enabled with a value in the past or near).
//
// Timing: the model decides a step in the cycle its condition first holds at the pins (a domain
// reached once its record closed at its target); the design completes a domain's transition
// within the completion lag after that close and sees a pin through its synchronizer, so the
// model's step is the earliest cycle of a window and the acknowledge's edges are checked against
// it: from ACK_EARLY cycles before (synchronizer cycles) to the largest completion lag plus
// ACK_LATE after. The registers are compared only once that window and FLUX more cycles have
// passed since the last step, with no step due. With the controller not used
// (no SYS_CMD and no sleep request: every existing test) nothing moves and every domain's system
// target is absent; the model then predicts the reset values and checks that the acknowledge
// stays low.
//
// Drops ("System target of a policy unit"): a deny, abort or FAULT drops a domain's system
// target until valid falls or the next load; the load clears a drop, one raised in the load's
// own cycle among them. So a domain that left a move and is in the next row (a return loaded in
// the cycle after the deny among them) has that row's mode as its system target from the load,
// and only an event, a FAULT, the emergency or the freeze seen from the load onwards makes it
// leave the new move. DVFS: every load queues, per DVFS domain the row names with a point below
// NUM_OPP, a request of that point (dv_k, dv_opp, dv_t) for the DVFS reference model, which a
// test that runs it takes as a software request.
//
// Leaves without a closed record ("Controller states": while the status shows FAULT, while the
// emergency requests the domain OFF, every domain once the trip has frozen the policy units):
// taken from the domain model (a FAULT the test reported, the emergency OFF the thermal model
// gave at its OFF step, the freeze the scoreboard gave at the trip), in every state and from a
// load onwards. A domain the pins show reached whose row mode is not OFF, taken by the emergency:
// whether the controller still saw it reached in that cycle (its status's effective target
// follows the OFF request) the text leaves open, so its SYS_PARTIAL bit is not compared.
class arp_ref_sys extends arp_irq_src;
  localparam int ST_IDLE = 0;
  localparam int ST_MOVE = 1;
  localparam int ST_ENTER = 2;
  localparam int ST_SLEEP = 3;
  localparam int ST_EXIT = 4;
  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int ACK_EARLY = 6;  // the design may run ahead of the model (synchronizers)
  localparam int ACK_LATE = 8;  // and behind it by the completion lag plus these (state flops)
  localparam int FLUX = 8;  // register fields are not compared this close to a step's window
  localparam int TL_SLACK = 30;  // widening of a system target's interval for the domain model
  // Wake causes (SYS_STATUS [20:16])
  localparam int C_WAKE = 0;
  localparam int C_TIMER = 1;
  localparam int C_IRQ = 2;
  localparam int C_REQ_LOW = 3;
  localparam int C_RETURN = 4;

  arp_ref_model m;
  bit used;  // the controller was commanded or requested since reset
  int st;
  bit act[NUM_PD];
  int tgt[NUM_PD];
  bit left_d[NUM_PD];  // domain left the move in progress (not reached)
  int cur_row;
  int tgt_row;
  bit cmd_hold;  // HOLD of the software move in progress or last completed
  bit is_return;  // the move in progress is a return after a partial entry
  bit drop;  // a domain left the move in progress not reached
  logic [31:0] partial;
  logic [31:0] partial_x;  // SYS_PARTIAL bits not compared (see the header: emergency leaves)
  // A FAULT the test provoked may come before the model learns it (it is seen at the interrupt
  // line, up to three cycles after the design's leave): the acknowledge's rise is not checked
  // against that domain's mode until it leaves
  bit fault_may[NUM_PD];
  int unsigned n_sleep;
  int unsigned n_part;
  logic [4:0] cause;
  bit cause_known;
  logic [3:0] evt;
  int unsigned n_evt;  // SYS interrupt source events since reset
  bit served;  // the sleep request was served and has not been seen low since
  longint t_load;  // estimate of the cycle of the last load (system targets changed)
  longint t_step;  // last step of the controller (register fields in flux around it)
  longint t_quiet;  // the design has taken the last step by then
  longint ack_late;  // the acknowledge must have moved by then
  // Acknowledge: expected level and the cycle its last expected change was decided
  bit ack_exp;
  longint ack_t;
  bit ack_pin;
  bit ack_prev;
  bit ack_chk;  // the pin has been seen at ack_exp since ack_t (no check pending)
  longint lead_t;  // first cycle the pin differed from the model with no step pending
  // Sleep request and wake inputs at the pins: level and the cycle of its last change
  bit req_pin;
  longint req_chg_t;
  logic [NUM_WAKE-1:0] wake_pin;
  longint wake_chg_t[NUM_WAKE];
  // Wake-up timer matches the test programmed: windows of the match pulse, per comparator
  longint tmr_lo[$];
  longint tmr_hi[$];
  int tmr_j[$];
  int tmr_n[$];
  // System target of each domain for the domain model: changes (cycle estimate, valid, mode)
  longint tl_t[NUM_PD][$];
  bit tl_v[NUM_PD][$];
  int tl_m[NUM_PD][$];
  // Last record of each domain closed at the pins: its modes and the cycle it closed
  int lst_from[NUM_PD];
  int lst_to[NUM_PD];
  longint lst_close[NUM_PD];
  int unsigned n_cut_late;  // falls taken as possibly during a transition closed before them
  // DVFS requests of the loads, oldest first: domain, point, cycle estimate (taken by a test)
  int dv_k[$];
  int dv_opp[$];
  longint dv_t[$];
  int unsigned n_dv_req;  // DVFS requests of loads since reset
  // Software commands in APB order: data and command number, applied once arrived
  logic [31:0] cq_data[$];
  int cq_n[$];
  // Coverage: rows entered by a software move and by a sleep entry, rows left, wake causes,
  // partial outcomes (0 entry held, 1 entry returned, 2 move held, 3 move returned), reversals
  int unsigned cov_row_move[8];
  int unsigned cov_row_sleep[8];
  int unsigned cov_row_left[8];
  int unsigned cov_cause[5];
  int unsigned cov_partial[4];
  int unsigned cov_reverse;
  int unsigned n_err;
  // Timer matches as wake causes from the wake-up timer's cycle-exact model (its match pulses of
  // each cycle) instead of the windows of timer_enabled(): set by a test that programs periodic
  // comparators or values at random; kept across resets
  bit tmr_exact;

  function new(arp_ref_model m);
    this.m = m;
    foreach (cov_row_move[i]) begin
      cov_row_move[i]  = 0;
      cov_row_sleep[i] = 0;
      cov_row_left[i]  = 0;
    end
    foreach (cov_cause[i]) cov_cause[i] = 0;
    foreach (cov_partial[i]) cov_partial[i] = 0;
    cov_reverse = 0;
    n_err       = 0;
    tmr_exact   = 1'b0;
    n_cut_late  = 0;
    reset();
  endfunction

  function void reset();
    used        = 1'b0;
    st          = ST_IDLE;
    cur_row     = 0;
    tgt_row     = 0;
    cmd_hold    = 1'b0;
    is_return   = 1'b0;
    drop        = 1'b0;
    partial     = '0;
    partial_x   = '0;
    n_sleep     = 0;
    n_part      = 0;
    cause       = '0;
    cause_known = 1'b1;
    evt         = '0;
    n_evt       = 0;
    served      = 1'b0;
    t_load      = -INF;
    t_step      = -INF;
    t_quiet     = -INF;
    ack_late    = -INF;
    ack_exp     = 1'b0;
    ack_t       = -INF;
    ack_pin     = 1'b0;
    ack_prev    = 1'b0;
    ack_chk     = 1'b1;
    lead_t      = -1;
    req_pin     = 1'b0;
    req_chg_t   = -INF;
    wake_pin    = '0;
    foreach (wake_chg_t[i]) wake_chg_t[i] = -INF;
    tmr_lo.delete();
    tmr_hi.delete();
    tmr_j.delete();
    tmr_n.delete();
    cq_data.delete();
    cq_n.delete();
    dv_k.delete();
    dv_opp.delete();
    dv_t.delete();
    n_dv_req = 0;
    for (int d = 0; d < NUM_PD; d++) begin
      act[d]       = 1'b0;
      tgt[d]       = 0;
      left_d[d]    = 1'b0;
      fault_may[d] = 1'b0;
      tl_t[d].delete();
      tl_v[d].delete();
      tl_m[d].delete();
      lst_from[d]  = 0;
      lst_to[d]    = 0;
      lst_close[d] = -INF;
    end
  endfunction

  function void err(string msg);
    n_err++;
    m.err({"SYS: ", msg});
  endfunction

  // ---- Interrupt source 20 (arp_irq_src) ------------------------------------------------------
  virtual function logic [31:0] bits();
    return 32'h1 << IRQ_SYS;
  endfunction

  virtual function int unsigned count(int unsigned b);
    return (b == IRQ_SYS) ? n_evt : 0;
  endfunction

  // ---- Configuration from the register model ----------------------------------------------------
  function logic [31:0] ctrl();
    return m.regs.get_rw(sys_reg(SYS_CTRL));
  endfunction

  function int row_wake(int r);
    return int'(m.regs.get_rw(sys_row_reg(r, SYS_ROW_CFG)) [2:0]);
  endfunction

  function bit row_has(int r, int d);
    return m.regs.get_rw(sys_row_reg(r, SYS_ROW_MASK)) [d];
  endfunction

  // DVFS domain k participates in row r, and its point there.
  function bit row_dvfs(int r, int k);
    return m.regs.get_rw(sys_row_reg(r, SYS_ROW_CFG)) [8+k];
  endfunction

  function int row_opp(int r, int k);
    return int'(m.regs.get_rw(sys_row_reg(r, SYS_ROW_OPP)) [4*k+:4]);
  endfunction

  function int row_mode(int r, int d);
    logic [31:0] w;
    w = m.regs.get_rw(sys_row_reg(r, (d < 16) ? SYS_ROW_MODE0 : SYS_ROW_MODE1));
    return int'(w[2*(d%16)+:2]);
  endfunction

  // ---- Events the environment reports -----------------------------------------------------------
  // A SYS_CMD write was taken (command n).
  function void cmd_written(logic [31:0] data, int n);
    used = 1'b1;
    cq_data.push_back(data);
    cq_n.push_back(n);
  endfunction

  // SYS_EVT written with ones (command n): the bits clear at its execution (an event in that
  // cycle wins); the register is in flux over the command's window.
  function void evt_cleared(logic [31:0] bits, int n);
    evt = evt & ~bits[3:0];
    mark();
  endfunction

  // Comparator j of the wake-up timer was written enabled (command n), one-shot, with the value
  // the register model holds: its match pulse, if SYS_WAKE_SRC names it, is a wake cause. A value
  // in the past matches two cycles after the write's execute cycle; one ahead at its timestamp
  // plus two. With tmr_exact the match comes from the timer model, which takes the write at its
  // execute cycle: until then and the match's step (the window's end, no cause), a step may be
  // due (busy_soon), since a read right behind the write executes after the match.
  function void timer_enabled(int j, int n);
    logic   [63:0] v;
    longint        t_v;
    if (tmr_exact) begin
      tmr_lo.push_back(INF);
      tmr_hi.push_back(INF);  // until the command's completion bounds it (tick)
      tmr_j.push_back(j);
      tmr_n.push_back(n);
      return;
    end
    v   = {m.regs.get_rw(wk_cmp_reg(j, WK_VAL_HI)), m.regs.get_rw(wk_cmp_reg(j, WK_VAL_LO))};
    // The timestamp counts from the synchronized reset release, 1 to 4 cycles after the pin
    t_v = m.por_t + longint'(v);
    if (t_v + 1 < m.cmds.cmd_lo(n)) begin
      tmr_lo.push_back(m.cmds.cmd_lo(n) + 1);
      tmr_hi.push_back(INF);  // until the command's completion bounds it (tick)
    end else begin
      tmr_lo.push_back(t_v + 2);
      tmr_hi.push_back(t_v + 7);
    end
    tmr_j.push_back(j);
    tmr_n.push_back(n);
  endfunction

  // A record of domain d closed at the pins: a deny or an abort of a domain with the system
  // target (back where it started, short of its target) makes it leave the move in progress,
  // whichever move's target the transition started for (an event seen from the load onwards).
  // A domain that already left (act low) is not counted again until a load gives it a target.
  function void closed(arp_dom_record r);
    int d;
    d            = r.d;
    lst_from[d]  = r.from_mode;
    lst_to[d]    = r.to_mode;
    lst_close[d] = m.mon.t;
    if (!act[d]) return;
    if (r.to_mode == r.from_mode && r.to_mode != tgt[d]) begin
      leave(d, m.now);
    end
  endfunction

  // Domain d leaves the move (its system target drops): SYS_PARTIAL bit, the move has a drop.
  function void leave(int d, longint t);
    act[d]       = 1'b0;
    left_d[d]    = 1'b1;
    partial[d]   = 1'b1;
    partial_x[d] = 1'b0;
    drop         = 1'b1;
    push_tl(d, t, 1'b0, tgt[d]);
    mark();
  endfunction

  // ---- System targets for the domain model ------------------------------------------------------
  function void push_tl(int d, longint t, bit v, int md);
    tl_t[d].push_back(t);
    tl_v[d].push_back(v);
    tl_m[d].push_back(md);
  endfunction

  // The modes domain d's system target may have had (valid) over cycles a to b, and whether it
  // was certainly valid with one mode over the whole interval.
  function void window(int d, longint a, longint b, output logic [3:0] modes, output bit may,
                       output bit sure);
    modes = '0;
    may   = 1'b0;
    sure  = 1'b0;
    for (int i = 0; i < tl_t[d].size(); i++) begin
      longint s;
      longint e;
      s = tl_t[d][i] - TL_SLACK;
      e = (i + 1 < tl_t[d].size()) ? tl_t[d][i+1] + TL_SLACK : INF;
      if (!tl_v[d][i] || e < a || s > b) continue;
      may               = 1'b1;
      modes[tl_m[d][i]] = 1'b1;
      if (s + 2 * TL_SLACK <= a && (e == INF || e - 2 * TL_SLACK >= b)) sure = 1'b1;
    end
    if ($countones(modes) != 1) sure = 1'b0;
  endfunction

  // Domain d's system target may have fallen (valid low after high) during a transition whose
  // record opened in cycle a and closes now: a fall up to TL_SLACK cycles before a counts (the
  // policy unit starts before the first step shows at the pins), one dated up to the close's
  // cycle too (the monitor's cycle: the record closes before the model's step of that cycle, and
  // the model dates a load it decides for the next cycle), one after it does not (the release
  // of a completed move follows the close of its last domain's record). A fall that the model
  // takes after the close is cut_late's.
  function bit fell_maybe(int d, longint a);
    for (int i = 1; i < tl_t[d].size(); i++) begin
      if (!tl_v[d][i] && tl_v[d][i-1] && tl_t[d][i] + TL_SLACK >= a && tl_t[d][i] <= m.mon.t) begin
        if (tl_t[d][i] > m.now) begin
          n_cut_late++;
          $display("%t SYS: PD%0d's system target falls at cycle %0d, the cycle its record closes",
                   $realtime, d, tl_t[d][i]);
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Domain d's system target falls at cycle t by a load or release that does not wait for the
  // domain (a reversed entry, a wake, a command replacing a move, a RELEASE). The design's fall
  // may be up to ACK_EARLY cycles before the model's (synchronizers, and a reversal the model
  // decides one step after the entry's load), and the design completes a transition up to the
  // completion lag after its record closed at the pins: a transition towards the falling target
  // that closed in that span, after the target was given, may still have been in progress at the
  // fall. Its software target is then the settled mode of the last cycle valid was high, the
  // mode before the transition ("System target of a policy unit"), to which the domain returns:
  // the states with that software target are kept beside the others.
  function void cut_late(int d, longint t);
    arp_dom_hyp add[$];
    int         n;
    n = tl_t[d].size();
    if (!act[d] || n == 0 || m.mon.rec[d] != null) return;
    if (lst_from[d] == lst_to[d] || lst_to[d] != tgt[d]) return;
    if (lst_close[d] + m.timing.lag(d) < t - ACK_EARLY) return;
    if (lst_close[d] < tl_t[d][n-1] - ACK_EARLY) return;
    foreach (m.doms.hyp[d][j]) begin
      arp_dom_hyp y;
      if (m.doms.hyp[d][j].fault || m.doms.hyp[d][j].mode != lst_to[d]) continue;
      if (m.doms.hyp[d][j].sw_tgt == lst_from[d]) continue;
      y        = m.doms.hyp[d][j].copy();
      y.sw_tgt = lst_from[d];
      add.push_back(y);
    end
    foreach (add[j]) m.doms.add_state(m.doms.hyp[d], add[j]);
    if (add.size() > 0) begin
      n_cut_late++;
      $display("%t SYS: PD%0d's system target falls at cycle %0d, %0d cycles after its %s->%s %s",
               $realtime, d, t, t - lst_close[d], arp_dom_record::mode_name(lst_from[d]),
               arp_dom_record::mode_name(lst_to[d]),
               "closed at the pins: its software target may be the mode before it");
    end
  endfunction

  // The system target of domain d now: -1 absent, the mode, or -2 while it may be changing.
  function int tgt_now(int d);
    int n;
    n = tl_t[d].size();
    if (n == 0) return -1;
    if (m.now < tl_t[d][n-1] + TL_SLACK) return -2;
    return tl_v[d][n-1] ? tl_m[d][n-1] : -1;
  endfunction

  // A software request of domain d written now is dropped: the domain has the system target,
  // whose queue is held empty (pushes accepted and dropped). Decided at the write; a test keeps
  // such writes away from a load or release of the domain's target.
  function bit push_dropped(int d);
    return act[d];
  endfunction

  // ---- Moves ------------------------------------------------------------------------------------
  // Load row r in cycle t (every domain's act and tgt; a domain outside the row is released).
  // The last changes of domain d's system target, for the domain model's messages.
  function string tl_text(int d);
    string x;
    x = "";
    for (int i = (tl_t[d].size() > 4) ? tl_t[d].size() - 4 : 0; i < tl_t[d].size(); i++) begin
      x = {x, $sformatf(" @%0d %s%0d", tl_t[d][i], tl_v[d][i] ? "" : "released ", tl_m[d][i])};
    end
    return (x == "") ? " none" : x;
  endfunction

  // A domain that left the earlier move (act low, its drop kept in the policy unit) and is in row
  // r takes the row's mode: the load clears the drop, so its system target is valid again.
  // cut: the load does not wait for the domains (see cut_late); 0 for a load at a completion.
  function void load(int r, longint t, bit cut = 1'b1);
    for (int k = 0; k < NUM_DVFS; k++) begin
      // A point at or above NUM_OPP is not requested: the DVFS domain stays where it is
      if (!row_dvfs(r, k) || row_opp(r, k) >= NUM_OPP) continue;
      dv_k.push_back(k);
      dv_opp.push_back(row_opp(r, k));
      dv_t.push_back(t);
      n_dv_req++;
    end
    for (int d = 0; d < NUM_PD; d++) begin
      bit a;
      int md;
      a  = row_has(r, d);
      md = row_mode(r, d);
      if (cut && act[d] && !a) cut_late(d, t);
      if (a != act[d] || (a && md != tgt[d])) push_tl(d, t, a, md);
      act[d]    = a;
      tgt[d]    = md;
      left_d[d] = 1'b0;
    end
    $display("%t SYS: row %0d loaded at cycle %0d (state %0d)", $realtime, r, t, st);
    tgt_row = r;
    drop    = 1'b0;
    t_load  = t;
    mark();
  endfunction

  // cut: as for load().
  function void release_all(longint t, bit cut = 1'b1);
    for (int d = 0; d < NUM_PD; d++) begin
      if (cut) cut_late(d, t);
      if (act[d]) push_tl(d, t, 1'b0, tgt[d]);
      act[d] = 1'b0;
    end
  endfunction

  // The largest completion lag of any domain: the design's step may follow the model's by it.
  function longint max_lag();
    longint l;
    l = 0;
    for (int d = 0; d < NUM_PD; d++) if (m.timing.lag(d) > l) l = m.timing.lag(d);
    return l;
  endfunction

  // A step of the controller taken now in the model.
  function void mark();
    t_step  = m.now;
    t_quiet = m.now + max_lag() + ACK_LATE;
  endfunction

  function void event_bit(int b);
    evt[b] = 1'b1;
    n_evt++;
    mark();
  endfunction

  function void expect_ack(bit v);
    ack_exp  = v;
    ack_t    = m.now;
    ack_late = m.now + max_lag() + ACK_LATE;
    ack_chk  = 1'b0;
    mark();
  endfunction

  // Domain d with the system target is reached, at the earliest: its pins idle at the target mode
  // (the design completes within the completion lag after that), no FAULT.
  function bit reached(int d);
    if (m.mon.rec[d] != null || m.mon.settled[d] != tgt[d]) return 1'b0;
    if (m.doms.hyp[d][0].fault) return 1'b0;
    // The debug hold raises the effective target to ON above the system target: a domain whose
    // row mode is below ON is not reached while its hold (the debug model's, of the last cycle)
    // is high, unless the emergency takes it
    if (tgt[d] != 3 && m.dbg != null && m.dbg.hold_now(d) && !m.doms.emg[d]) return 1'b0;
    return m.now >= t_load + 3;
  endfunction

  function bit complete();
    for (int d = 0; d < NUM_PD; d++) begin
      if (act[d] && !reached(d)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---- Leaves without a record (FAULT, emergency, freeze) --------------------------------------
  // The test provokes a FAULT of domain d (it reports it to the domain model once seen).
  function void fault_expected(int d);
    fault_may[d] = 1'b1;
  endfunction

  function bit dom_fault(int d);
    return m.doms.hyp[d].size() > 0 && m.doms.hyp[d][0].fault;
  endfunction

  // Every domain with the system target that is in FAULT, requested OFF by the emergency, or
  // frozen by the trip leaves now; reached at its row mode (the emergency's OFF agreeing with
  // it, or frozen there), it leaves with no SYS_PARTIAL bit and no drop.
  function void forced_leaves();
    for (int d = 0; d < NUM_PD; d++) begin
      bit at_pins;
      if (!act[d]) continue;
      if (!(m.doms.frozen || m.doms.emg[d] || dom_fault(d))) continue;
      at_pins = reached(d);
      if (at_pins && (!m.doms.emg[d] || tgt[d] == 0)) begin
        act[d] = 1'b0;
        push_tl(d, m.now, 1'b0, tgt[d]);
        mark();
      end else begin
        bit was_set;
        was_set = partial[d] && !partial_x[d];
        $display("%t SYS: PD%0d leaves the move at cycle %0d (%s)", $realtime, d, m.now, dom_fault(
                 d) ? "FAULT" : (m.doms.emg[d] ? "emergency OFF" : "frozen"));
        leave(d, m.now);
        if (at_pins && !was_set) partial_x[d] = 1'b1;
        if (dom_fault(d)) fault_may[d] = 1'b0;
      end
    end
  endfunction

  // ---- Wake condition ---------------------------------------------------------------------------
  // Each cause: certainly seen by the design now (sure) or possibly (may).
  function void wake_causes(output logic [4:0] sure, output logic [4:0] may);
    logic [31:0] en;
    logic [31:0] src;
    sure = '0;
    may  = '0;
    en   = m.regs.get_rw(sys_reg(SYS_WAKE_EN));
    src  = m.regs.get_rw(sys_reg(SYS_WAKE_SRC));
    // A cause is taken (sure) from the earliest cycle the design can see it, so that the model's
    // step never follows the design's (a domain's transition may be short); it may be present
    // (may) until the latest. Wake inputs: the synchronizer's 2 to 3 cycles after the monitor's
    // sample; a timer match: its window.
    for (int i = 0; i < NUM_WAKE; i++) begin
      if (!en[i]) continue;
      if (wake_pin[i] && m.now >= wake_chg_t[i] + 2) sure[C_WAKE] = 1'b1;
      if (wake_pin[i] || m.now < wake_chg_t[i] + 4) may[C_WAKE] = 1'b1;
    end
    // With tmr_exact, the timer model's match pulses of this cycle (a one-cycle level each)
    if (tmr_exact && m.wk != null && (m.wk.match_pending() & src[7:0]) != 0) begin
      sure[C_TIMER] = 1'b1;
      may[C_TIMER]  = 1'b1;
    end
    foreach (tmr_lo[x]) begin
      if (!src[tmr_j[x]]) continue;
      if (m.now >= tmr_lo[x] && m.now <= tmr_hi[x]) begin
        may[C_TIMER]  = 1'b1;
        sure[C_TIMER] = 1'b1;
      end
    end
    if (src[SYS_SRC_IRQ_S] && m.mon.vif.irq === 1'b1) begin
      sure[C_IRQ] = 1'b1;
      may[C_IRQ]  = 1'b1;
    end
    if (src[SYS_SRC_IRQ_NS] && m.mon.vif.irq_ns === 1'b1) begin
      sure[C_IRQ] = 1'b1;
      may[C_IRQ]  = 1'b1;
    end
    if (!req_pin && m.now >= req_chg_t + 2) sure[C_REQ_LOW] = 1'b1;
    if (!req_pin || m.now < req_chg_t + 4) may[C_REQ_LOW] = 1'b1;
  endfunction

  // With tmr_exact: a match pulse of a comparator SYS_WAKE_SRC names in this cycle
  function bit tmr_pulse_now();
    logic [31:0] src;
    src = m.regs.get_rw(sys_reg(SYS_WAKE_SRC));
    return tmr_exact && m.wk != null && (m.wk.match_pending() & src[7:0]) != 0;
  endfunction

  // The synchronized sleep request, taken from the earliest cycle the design can see it high /
  // low (the requester holds each level for longer than the synchronizer).
  function bit req_high_sure();
    return req_pin && m.now >= req_chg_t + 2;
  endfunction

  function bit req_low_sure();
    return !req_pin && m.now >= req_chg_t + 2;
  endfunction

  // Start of an exit from SLEEP or a reversal of the entry: the wake row of row r.
  // cut: as for load() (0 for the return at the end of a partial entry).
  function void start_exit(int r, logic [4:0] sure, logic [4:0] may, bit record_cause,
                           bit cut = 1'b1);
    load(row_wake(r), m.now + 1, cut);
    st        = ST_EXIT;
    is_return = 1'b0;
    if (record_cause) begin
      cause       = sure;
      cause_known = (sure == may);
      // The design takes a timer match pulse of this cycle into an exit that starts in the next
      // one, while a wake input or the request's fall, sure from the first cycle the design can
      // start the exit on it, may start it in this cycle, without the pulse: which of the two
      // the design saw, the model does not know
      if (tmr_pulse_now() && (sure & ((5'd1 << C_WAKE) | (5'd1 << C_REQ_LOW))) != 0)
        cause_known = 1'b0;
      foreach (cov_cause[c]) if (sure[c]) cov_cause[c]++;
    end
  endfunction

  // ---- Every cycle ------------------------------------------------------------------------------
  function void tick();
    logic [4:0] ws;
    logic [4:0] wm;
    sample_pins();
    // Timer windows: a command's completion bounds the match of a value in the past
    foreach (tmr_hi[x]) begin
      if (tmr_hi[x] == INF && m.cmds.cmd_done[tmr_n[x]] != INF) begin
        tmr_hi[x] = m.cmds.cmd_done[tmr_n[x]] + arp_ref_cmd_arrival::ARR_MAX + 3;
      end
    end
    while (tmr_hi.size() > 0 && tmr_hi[0] != INF && tmr_hi[0] + 2 < m.now) begin
      void'(tmr_lo.pop_front());
      void'(tmr_hi.pop_front());
      void'(tmr_j.pop_front());
      void'(tmr_n.pop_front());
    end
    if (req_low_sure()) served = 1'b0;
    forced_leaves();
    check_ack();
    wake_causes(ws, wm);
    case (st)
      ST_IDLE, ST_MOVE: begin
        if (req_high_sure() && !served && ctrl() [SYS_CTRL_SLEEP_EN]) begin
          // The sleep entry: the request is served once; a software move is replaced
          used        = 1'b1;
          served      = 1'b1;
          partial     = '0;
          partial_x   = '0;
          cause       = '0;
          cause_known = 1'b1;
          load(int'(ctrl() [SYS_CTRL_ROW_LSB+:3]), m.now);
          st = ST_ENTER;
          return;
        end
        if (cq_n.size() > 0 && m.now >= m.cmds.cmd_lo(
                cq_n[0]
            ) + 1 && m.cmds.cmd_done[cq_n[0]] != INF) begin
          apply_cmd();
          return;
        end
        if (st == ST_MOVE && complete()) move_done();
      end
      ST_ENTER: begin
        if (cq_n.size() > 0 && m.now >= m.cmds.cmd_lo(cq_n[0]) + 1) refuse_cmd();
        if (ws != 0) begin
          // A wake condition reverses the entry: the wake row of the sleep row
          cov_reverse++;
          start_exit(tgt_row, ws, wm, 1'b1);
          expect_ack(1'b1);
          return;
        end
        if (complete()) begin
          if (drop && ctrl() [SYS_CTRL_PARTIAL_BACK]) begin
            event_bit(SYS_EVT_PARTIAL);
            n_part++;
            cov_partial[1]++;
            start_exit(tgt_row, 5'b10000, 5'b10000, 1'b1, 1'b0);
            expect_ack(1'b1);
            return;
          end
          st      = ST_SLEEP;
          cur_row = tgt_row;
          cov_row_sleep[cur_row]++;
          if (n_sleep < 16'hFFFF) n_sleep++;
          if (drop) begin
            event_bit(SYS_EVT_PARTIAL);
            if (n_part < 16'hFFFF) n_part++;
            cov_partial[0]++;
          end
          mark();
          expect_ack(1'b1);
        end
      end
      ST_SLEEP: begin
        if (cq_n.size() > 0 && m.now >= m.cmds.cmd_lo(cq_n[0]) + 1) refuse_cmd();
        if (ws != 0) begin
          cov_row_left[cur_row]++;
          start_exit(cur_row, ws, wm, 1'b1);
        end
      end
      ST_EXIT: begin
        if (cq_n.size() > 0 && m.now >= m.cmds.cmd_lo(cq_n[0]) + 1) refuse_cmd();
        if (complete()) begin
          st      = ST_IDLE;
          cur_row = tgt_row;
          cov_row_move[cur_row]++;
          release_all(m.now + 1, 1'b0);
          event_bit(SYS_EVT_WAKE_DONE);
          if (drop) event_bit(SYS_EVT_PARTIAL);
          expect_ack(1'b0);
        end
      end
      default: ;
    endcase
  endfunction

  function void refuse_cmd();
    void'(cq_data.pop_front());
    void'(cq_n.pop_front());
    event_bit(SYS_EVT_CMD_ERR);
  endfunction

  // A SYS_CMD in IDLE or MOVE (its execute cycle estimated at the earliest arrival).
  function void apply_cmd();
    logic   [31:0] d;
    longint        t;
    d = cq_data.pop_front();
    t = m.cmds.cmd_lo(cq_n.pop_front()) + 2;
    if (d[SYS_CMD_RELEASE]) begin
      release_all(t);
      st = ST_IDLE;
      mark();
      return;
    end
    if (d[2:0] >= NUM_SYS_ROW) begin
      event_bit(SYS_EVT_CMD_ERR);
      return;
    end
    partial   = '0;
    partial_x = '0;
    cmd_hold  = d[SYS_CMD_HOLD];
    is_return = 1'b0;
    load(int'(d[2:0]), t);
    st = ST_MOVE;
  endfunction

  function void move_done();
    if (drop && ctrl() [SYS_CTRL_PARTIAL_BACK] && !is_return) begin
      event_bit(SYS_EVT_PARTIAL);
      if (n_part < 16'hFFFF) n_part++;
      cov_partial[3]++;
      load(row_wake(tgt_row), m.now + 1, 1'b0);
      is_return = 1'b1;
      return;
    end
    st      = ST_IDLE;
    cur_row = tgt_row;
    cov_row_move[cur_row]++;
    event_bit(SYS_EVT_MOVE_DONE);
    if (drop) begin
      event_bit(SYS_EVT_PARTIAL);
      if (!is_return) begin
        if (n_part < 16'hFFFF) n_part++;
        cov_partial[2]++;
      end
    end
    if (!cmd_hold || is_return) release_all(m.now + 1, 1'b0);
    is_return = 1'b0;
  endfunction

  // ---- Pins -------------------------------------------------------------------------------------
  function void sample_pins();
    logic [NUM_WAKE-1:0] w;
    bit                  r;
    r = (m.mon.vif.sys_sleep_req === 1'b1);
    if (r != req_pin) begin
      req_pin   = r;
      req_chg_t = m.now;
      used      = 1'b1;
    end
    w = m.mon.vif.wake;
    for (int i = 0; i < NUM_WAKE; i++) begin
      if (w[i] !== wake_pin[i]) wake_chg_t[i] = m.now;
    end
    wake_pin = w;
    ack_pin  = (m.mon.vif.sys_sleep_ack === 1'b1);
  endfunction

  // The acknowledge against the model: an edge only within its window around the model's step
  // (the design may lead by ACK_EARLY cycles or lag by ACK_LATE), and at the pins' edge the
  // domains where the step puts them: at a rise that ends an entry (no wake cause possible, no
  // return starting) every domain still in the move at its sleep-row mode; at a fall every domain
  // of the wake row that did not leave at its wake-row mode.
  function void check_ack();
    logic [4:0] ws;
    logic [4:0] wm;
    wake_causes(ws, wm);
    if (ack_pin != ack_prev) begin
      if (ack_pin && st inside {ST_ENTER, ST_SLEEP} && wm == 0 &&
          !(drop && ctrl() [SYS_CTRL_PARTIAL_BACK])) begin
        for (int d = 0; d < NUM_PD; d++) begin
          if (act[d] && !fault_may[d] && (m.mon.settled[d] != tgt[d] || m.mon.rec[d] != null)) begin
            err($sformatf(
                "sys_sleep_ack_o rose at cycle %0d with PD%0d at %0d, its sleep-row mode %0d",
                m.now,
                d,
                m.mon.settled[d],
                tgt[d]
                ));
          end
        end
      end
      if (!ack_pin && st inside {ST_EXIT, ST_IDLE}) begin
        for (int d = 0; d < NUM_PD; d++) begin
          if (!row_has(tgt_row, d) || left_d[d]) continue;
          if (m.mon.settled[d] != row_mode(tgt_row, d) || m.mon.rec[d] != null) begin
            err($sformatf(
                "sys_sleep_ack_o fell at cycle %0d with PD%0d at %0d, its wake-row mode %0d",
                m.now,
                d,
                m.mon.settled[d],
                row_mode(
                    tgt_row, d
                )
                ));
          end
        end
      end
      ack_prev = ack_pin;
    end
    if (ack_pin != ack_exp) begin
      if (ack_chk) begin
        // The pin moved with no step of the model: the design may lead the model's estimate
        // (a wake cause that may be present but is not yet certain, a timer match inside its
        // window, lets it lead until the cause is certain)
        if (lead_t < 0 || (wm & ~ws) != 0) lead_t = m.now;
        else if (m.now - lead_t > ACK_EARLY) begin
          err($sformatf(
              "sys_sleep_ack_o changed to %0b at cycle %0d, the model expects %0b (state %0d);%s",
              ack_pin,
              lead_t,
              ack_exp,
              st,
              act_text()
              ));
          lead_t  = -1;
          ack_exp = ack_pin;
        end
      end else if (m.now > ack_late) begin
        err($sformatf(
            "sys_sleep_ack_o still %0b %0d cycles after the model's step (state %0d);%s",
            ack_pin,
            m.now - ack_t,
            st,
            act_text()
            ));
        ack_chk = 1'b1;
        ack_exp = ack_pin;
      end
    end else begin
      lead_t  = -1;
      ack_chk = 1'b1;
    end
  endfunction

  // The domains of the move for an acknowledge message: mode of the move, at the pins, and the
  // policy unit's status and debug hold at the top level
  function string act_text();
    string x;
    x = "";
    for (int d = 0; d < NUM_PD; d++) begin
      if (!act[d]) continue;
      x = {
        x,
        $sformatf(
            " PD%0d row mode %0d pins %0d%s status %0d busy %b hold %b",
            d,
            tgt[d],
            m.mon.settled[d],
            (m.mon.rec[d] != null) ? " (moving)" : "",
            m.mon.vif.pd_cur_mode[d],
            m.mon.vif.pd_busy[d],
            m.mon.vif.dbg_hold[d]
        )
      };
    end
    return (x == "") ? " no domain in the move" : x;
  endfunction

  // ---- Registers --------------------------------------------------------------------------------
  // Expected value of a register of the range and the bits compared; none until the last step's
  // window is over (quiet).
  function void read(arp_reg_model::kind_e k, logic [15:0] addr, output logic [31:0] v,
                     output logic [31:0] mask);
    bit q_ok;
    bit any_act;
    q_ok    = quiet();
    any_act = 1'b0;
    for (int d = 0; d < NUM_PD; d++) if (act[d]) any_act = 1'b1;
    v    = '0;
    mask = q_ok ? 32'hFFFF_FFFF : 32'h0;
    case (k)
      arp_reg_model::K_SYS_STATUS: begin
        v[2:0]                 = 3'(cur_row);
        v[6:4]                 = 3'(tgt_row);
        v[SYS_ST_ENTRY]        = (st == ST_MOVE && !is_return) || st == ST_ENTER;
        v[SYS_ST_EXIT]         = st == ST_EXIT || (st == ST_MOVE && is_return);
        v[SYS_ST_PARTIAL]      = partial != 0;
        v[SYS_ST_SLEEP]        = ack_exp;
        v[SYS_ST_HOLD]         = any_act;
        v[SYS_ST_REQ]          = req_pin;
        v[SYS_ST_CAUSE_LSB+:5] = cause;
        // A domain in a move or exit has the system target: whether that counts as held is
        // read only in IDLE and SLEEP; the request while its synchronizer may lag
        if (!(st inside {ST_IDLE, ST_SLEEP})) mask[SYS_ST_HOLD] = 1'b0;
        if (m.now < req_chg_t + 4) mask[SYS_ST_REQ] = 1'b0;
        if (!cause_known) mask[SYS_ST_CAUSE_LSB+:5] = 5'h0;
        if ((partial & ~partial_x) == 0 && partial_x != 0) mask[SYS_ST_PARTIAL] = 1'b0;
        mask[31:21] = 11'h7FF;
        mask[15:14] = 2'b11;
        mask[7]     = 1'b1;
        mask[3]     = 1'b1;
      end
      arp_reg_model::K_SYS_PARTIAL: begin
        v    = partial;
        mask = mask & ~partial_x;
      end
      arp_reg_model::K_SYS_COUNT: v = {16'(n_part), 16'(n_sleep)};
      arp_reg_model::K_SYS_EVT:   v = 32'(evt);
      default:                    ;
    endcase
  endfunction

  // The register fields are predicted now: the last step's window and FLUX cycles over, no
  // command waiting, no step due.
  function bit quiet();
    return (m.now > t_quiet + FLUX) && cq_n.size() == 0 && !busy_soon();
  endfunction

  // A step of the controller may be due soon: a move or handshake in progress whose completion
  // the model has not yet seen, a wake cause whose synchronizer may lag, or (asleep) a comparator
  // enable whose match the timer model has not yet had the cycles to show.
  function bit busy_soon();
    logic [4:0] ws;
    logic [4:0] wm;
    if (st inside {ST_MOVE, ST_ENTER, ST_EXIT}) return 1'b1;
    if (!ack_chk) return 1'b1;
    wake_causes(ws, wm);
    if (st == ST_SLEEP && wm != 0) return 1'b1;
    if (st == ST_SLEEP) foreach (tmr_lo[x]) if (tmr_lo[x] == INF && m.now <= tmr_hi[x]) return 1'b1;
    if (m.now < req_chg_t + 4) return 1'b1;
    return 1'b0;
  endfunction

  // ---- Coverage line ----------------------------------------------------------------------------
  function string cov_line();
    string s;
    s = "rows moved:";
    for (int r = 0; r < NUM_SYS_ROW; r++) s = {s, $sformatf(" %0d", cov_row_move[r])};
    s = {s, "; rows slept:"};
    for (int r = 0; r < NUM_SYS_ROW; r++) s = {s, $sformatf(" %0d", cov_row_sleep[r])};
    s = {s, "; rows left:"};
    for (int r = 0; r < NUM_SYS_ROW; r++) s = {s, $sformatf(" %0d", cov_row_left[r])};
    s = {s, "; causes:"};
    foreach (cov_cause[c]) s = {s, $sformatf(" %0d", cov_cause[c])};
    s = {s, "; partial:"};
    foreach (cov_partial[c]) s = {s, $sformatf(" %0d", cov_partial[c])};
    s = {s, $sformatf("; reversals: %0d", cov_reverse)};
    return s;
  endfunction
endclass
