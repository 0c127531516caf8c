// Reference model, dynamic mode: the own target of every domain in dynamic mode, predicted from
// what the pins show and the registers, by the policy section of the specification:
//   act_lvl = highest of the software floor, the device activity (each present P-Channel slot's
//   highest PACTIVE bit, ON for a present Q-Channel slot's QACTIVE or the QACTIVE of a bridge
//   the domain touches) and ON while the masked wake level is high;
//   a held target dyn_hold and a counter: act_lvl >= dyn_hold: dyn_hold <= act_lvl, counter
//   cleared; act_lvl < dyn_hold: at the end of the idle_hyst-th consecutive such cycle (0 acts as
//   1) dyn_hold <= act_lvl; a DENIED result or dynamic mode off: dyn_hold <= settled mode;
//   own target = max(act_lvl, dyn_hold).
// Timing allowance: act_lvl in a design cycle reflects the pins DLY_MIN to DLY_MAX monitor cycles
// earlier, each input on its own: the synchronizer (an asynchronous input is seen at the second or
// third rising edge), the activity flop of the device channel (or the masked wake flop of the
// register block) makes 3 to 4 aon_clk edges, and the monitor samples half a cycle off on either
// side. A PD_CTRL write takes effect in its arrival window; within it both values are possible.
// The design's settled mode lags the pins' by up to the domain's completion lag.
//
// The class keeps, per domain, every (dyn_hold, counter) pair those allowances leave possible,
// steps them every cycle, and records per cycle the set of own targets the domain may have had,
// whether dynamic mode may have been on and whether it may have been off. The transitions part
// asks for that record over a transition's start window; the settled-state part asks for the
// target once it cannot change without a change at the pins.
class arp_ref_dyn_target;

  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int DLY_MIN = 2;
  localparam int DLY_MAX = 5;
  localparam int HIST = DLY_MAX + 1;
  localparam int NSRC = NUM_SLOT + NUM_BRIDGE + 1;  // device slots, bridges, masked wake level
  localparam int MAX_ST = 64;
  // After the own target of a domain in dynamic mode is certainly below ON (and nothing holds it
  // ON), the cycles until the device entry must show at the pins: the policy unit's decision
  // with is_on low for one cycle (2), the entry request flop (1), the monitor's sampling (1), and
  // the completion of the previous transition to the next request (3), with slack
  localparam int LEAVE_MAX = 12;
  // A PD_CTRL write that turns dynamic mode on flushes the queue at its arrival; a transition the
  // queue head started just before may not show at the pins yet: the model flushes this many
  // cycles after the latest arrival unless a transition has opened by then
  localparam int FLUSH_SLACK = 8;

  arp_ref_model m;

  // PD_CTRL in force before the pending write (old) and after it (new); command number of the
  // pending write, -1 none
  logic [31:0] ctrl_old[NUM_PD];
  logic [31:0] ctrl_new[NUM_PD];
  int ctrl_cmd[NUM_PD];
  bit used[NUM_PD];  // dynamic mode was programmed since reset
  // Source values at the pins in the last HIST cycles, as mode masks (bit m: mode m asked)
  logic [3:0] src_h[NUM_PD][NSRC][HIST];
  // (dyn_hold, counter, pending deny reset) pairs that are possible now
  int st_hold[NUM_PD][$];
  int st_cnt[NUM_PD][$];
  bit st_pend[NUM_PD][$];
  // A denied transition closed: until deny_until the design may still apply its reset
  longint deny_until[NUM_PD];
  int deny_mode[NUM_PD];
  // Design settled mode: the pins' settled mode (the record's old mode while one is open), its
  // previous value and the cycle it changed
  int a_cur[NUM_PD];
  int a_prev[NUM_PD];
  longint a_chg_t[NUM_PD];
  // Queue flush of a write that turned dynamic mode on: cycle to flush at (INF none) and a flush
  // owed at the close of the record open at that cycle
  longint flush_t[NUM_PD];
  bit flush_pend[NUM_PD];
  // Cycle the software target was fixed by the arrival of a write that turned dynamic mode off
  longint sw_fixed_t[NUM_PD];
  // Per-cycle record, run-length coded: cycles [h_t0, h_t1] had own targets h_out (mask), dynamic
  // mode possibly on (h_on), possibly off (h_off)
  longint h_t0[NUM_PD][$];
  longint h_t1[NUM_PD][$];
  logic [3:0] h_out[NUM_PD][$];
  bit h_on[NUM_PD][$];
  bit h_off[NUM_PD][$];
  // This cycle: own targets possible, and the fixed point (-1 none): every possible state has
  // dyn_hold equal to the one possible act_lvl, under one configuration with dynamic mode on
  logic [3:0] cur_out[NUM_PD];
  int cur_fix[NUM_PD];
  longint below_since[NUM_PD];  // own target certainly below ON since this cycle (INF: not)
  int unsigned n_st_drop;

  function new(arp_ref_model m);
    this.m = m;
  endfunction

  function void reset();
    for (int d = 0; d < NUM_PD; d++) begin
      ctrl_old[d] = '0;
      ctrl_new[d] = '0;
      ctrl_cmd[d] = -1;
      used[d]     = 1'b0;
      for (int s = 0; s < NSRC; s++) for (int k = 0; k < HIST; k++) src_h[d][s][k] = 4'b0001;
      st_hold[d].delete();
      st_cnt[d].delete();
      st_pend[d].delete();
      st_hold[d].push_back(0);
      st_cnt[d].push_back(0);
      st_pend[d].push_back(1'b0);
      deny_until[d] = -1;
      deny_mode[d]  = 0;
      a_cur[d]      = 0;
      a_prev[d]     = 0;
      a_chg_t[d]    = -1;
      flush_t[d]    = INF;
      flush_pend[d] = 1'b0;
      sw_fixed_t[d] = -1;
      h_t0[d].delete();
      h_t1[d].delete();
      h_out[d].delete();
      h_on[d].delete();
      h_off[d].delete();
      cur_out[d]     = 4'b0000;
      cur_fix[d]     = -1;
      below_since[d] = INF;
    end
  endfunction

  static function bit dyn_en(logic [31:0] ctrl);
    return ctrl[PD_CTRL_DYN_EN];
  endfunction

  // ---- Register writes ----------------------------------------------------------------------
  // A PD_CTRL write of domain d (command n) changed the value from old_v to new_v.
  function void ctrl_written(int unsigned d, logic [31:0] old_v, logic [31:0] new_v, int n);
    // An earlier pending write is in force by the time this one arrives
    ctrl_old[d] = (ctrl_cmd[d] >= 0) ? ctrl_new[d] : old_v;
    ctrl_new[d] = new_v;
    ctrl_cmd[d] = n;
    if (dyn_en(new_v)) used[d] = 1'b1;
  endfunction

  // Dynamic mode of d as the latest write left it (a request written now arrives after it: the
  // design discards it when this is set).
  function bit dyn_written(int unsigned d);
    return dyn_en(m.regs.get_rw(m.regs.pd_addr(d, PD_CTRL)));
  endfunction

  // Dynamic mode of d is certainly off now and was never programmed since reset: nothing of this
  // class applies.
  function bit idle(int unsigned d);
    return !used[d];
  endfunction

  // ---- Pins ---------------------------------------------------------------------------------
  function logic [3:0] slot_mask(int unsigned d, int unsigned s);
    logic [3:0] pa;
    case (m.mon.slot_type(
        d, s
    ))
      2'd1: begin
        pa = m.mon.vif.dev_pactive[d][s];
        for (int k = 3; k >= 1; k--) if (pa[k] === 1'b1) return 4'b0001 << k;
        return 4'b0001;
      end
      2'd2:    return (m.mon.vif.dev_qactive[d][s] === 1'b1) ? 4'b1000 : 4'b0001;
      default: return 4'b0001;
    endcase
  endfunction

  function void sample_pins(int unsigned d, int unsigned slot);
    for (int s = 0; s < NUM_SLOT; s++) src_h[d][s][slot] = slot_mask(d, s);
    for (int b = 0; b < NUM_BRIDGE; b++) begin
      src_h[d][NUM_SLOT+b][slot] = (bridge_pd(b) [d] && m.mon.vif.brg_qactive[b] === 1'b1) ?
          4'b1000 : 4'b0001;
    end
    // The masked wake level as the wake part sees it this cycle (both when a mask write is in
    // its arrival window and the level differs)
    src_h[d][NSRC-1][slot] = {m.wake.pcan1[d], 2'b00, m.wake.pcan0[d]};
  endfunction

  // Possible act_lvl values (mask) of domain d now, at a floor of fl.
  function logic [3:0] act_options(int unsigned d, int fl);
    logic [3:0] u   [NSRC+1];
    logic [3:0] res;
    for (int s = 0; s < NSRC; s++) begin
      u[s] = 4'b0000;
      for (int k = DLY_MIN; k <= DLY_MAX; k++) begin
        u[s] = u[s] | src_h[d][s][int'((m.now-k)%HIST+HIST)%HIST];
      end
    end
    u[NSRC] = 4'b0001 << fl;
    // v is possible when some source may ask v and every source may ask v or less
    res     = 4'b0000;
    for (int v = 0; v < 4; v++) begin
      bit some;
      bit all_le;
      some   = 1'b0;
      all_le = 1'b1;
      for (int s = 0; s <= NSRC; s++) begin
        if (u[s][v]) some = 1'b1;
        if ((u[s] & ((4'b0001 << (v + 1)) - 4'b0001)) == 4'b0000) all_le = 1'b0;
      end
      if (some && all_le) res[v] = 1'b1;
    end
    return res;
  endfunction

  // ---- Per-cycle step -----------------------------------------------------------------------
  function void add_st(ref int nh[$], ref int nc[$], ref bit np[$], input int h, input int c,
                       input bit p);
    for (int i = 0; i < nh.size(); i++) if (nh[i] == h && nc[i] == c && np[i] == p) return;
    if (nh.size() >= MAX_ST) begin
      n_st_drop++;
      if (n_st_drop == 1)
        m.err($sformatf("more than %0d dynamic-mode states of one domain", MAX_ST));
      return;
    end
    nh.push_back(h);
    nc.push_back(c);
    np.push_back(p);
  endfunction

  function void record(int unsigned d, logic [3:0] outs, bit on_p, bit off_p);
    int n;
    n = h_t0[d].size();
    if (n > 0 && h_out[d][n-1] == outs && h_on[d][n-1] == on_p && h_off[d][n-1] == off_p &&
        h_t1[d][n-1] == m.now - 1) begin
      h_t1[d][n-1] = m.now;
    end else begin
      h_t0[d].push_back(m.now);
      h_t1[d].push_back(m.now);
      h_out[d].push_back(outs);
      h_on[d].push_back(on_p);
      h_off[d].push_back(off_p);
    end
    // Only the cycles since shortly before the last close are asked for
    while (h_t1[d].size() > 1 && h_t1[d][0] < m.doms.last_close_t[d] - HIST) begin
      void'(h_t0[d].pop_front());
      void'(h_t1[d].pop_front());
      void'(h_out[d].pop_front());
      void'(h_on[d].pop_front());
      void'(h_off[d].pop_front());
    end
  endfunction

  // Every aon_clk cycle, after the wake part has seen this cycle's pins.
  function void tick();
    int unsigned slot;
    slot = int'(m.now % HIST);
    for (int d = 0; d < NUM_PD; d++) begin
      logic [31:0] cfg    [$];
      int          a_opt  [$];
      int          nh     [$];
      int          nc     [$];
      bit          np     [$];
      logic [ 3:0] outs;
      bit          on_p;
      bit          off_p;
      int          cur_a;
      bit          fix_ok;
      int          fix;
      sample_pins(d, slot);
      // Design settled mode
      cur_a = (m.mon.rec[d] != null) ? m.mon.rec[d].from_mode : m.mon.settled[d];
      if (cur_a != a_cur[d]) begin
        a_prev[d]  = a_cur[d];
        a_cur[d]   = cur_a;
        a_chg_t[d] = m.now;
      end
      a_opt.push_back(a_cur[d]);
      if (a_chg_t[d] >= 0 && m.now <= a_chg_t[d] + m.timing.lag(d) && a_prev[d] != a_cur[d]) begin
        a_opt.push_back(a_prev[d]);
      end
      // Configurations possible in this cycle
      if (ctrl_cmd[d] >= 0) begin
        longint lo;
        longint hi;
        lo = m.cmds.cmd_lo(ctrl_cmd[d]);
        hi = m.cmds.cmd_hi[ctrl_cmd[d]];
        if (m.now < lo) cfg.push_back(ctrl_old[d]);
        else if (hi != INF && m.now > hi) commit(d, lo, hi);
        else begin
          cfg.push_back(ctrl_old[d]);
          cfg.push_back(ctrl_new[d]);
        end
      end
      if (cfg.size() == 0) cfg.push_back(ctrl_old[d]);
      if (!used[d]) begin
        record(d, 4'b0000, 1'b0, 1'b1);
        cur_out[d] = 4'b0000;
        cur_fix[d] = -1;
        continue;
      end
      // Step every state under every configuration and activity value; the fixed point needs one
      // configuration (dynamic mode on), one act_lvl and every state holding it
      outs   = 4'b0000;
      on_p   = 1'b0;
      off_p  = 1'b0;
      fix    = -1;
      fix_ok = (cfg.size() == 1) && deny_until[d] < 0;
      foreach (cfg[ci]) begin
        logic        [3:0] acts;
        int unsigned       hy;
        if (!dyn_en(cfg[ci])) begin
          off_p  = 1'b1;
          fix_ok = 1'b0;
          foreach (a_opt[ai]) if (a_opt[ai] >= 0) add_st(nh, nc, np, a_opt[ai], 0, 1'b0);
          continue;
        end
        on_p = 1'b1;
        acts = act_options(d, int'(cfg[ci][PD_CTRL_FLOOR_LSB+:2]));
        hy   = cfg[ci][PD_CTRL_HYST_LSB+:16];
        if (hy == 0) hy = 1;
        if ($countones(acts) != 1) fix_ok = 1'b0;
        for (int a = 0; a < 4; a++) begin
          if (!acts[a]) continue;
          fix = a;
          foreach (st_hold[d][i]) begin
            int h;
            int c;
            h = st_hold[d][i];
            c = st_cnt[d][i];
            if (!st_pend[d][i]) outs[(a>h)?a : h] = 1'b1;
            if (h != a || c != 0 || st_pend[d][i]) fix_ok = 1'b0;
            if (a >= h) add_st(nh, nc, np, a, 0, st_pend[d][i]);
            else if (c + 1 >= int'(hy)) add_st(nh, nc, np, a, 0, st_pend[d][i]);
            else add_st(nh, nc, np, h, c + 1, st_pend[d][i]);
          end
        end
      end
      // A denied transition: the design restarts the hysteresis at its completion, which the
      // model places anywhere from the record's close to the end of the completion lag
      if (deny_until[d] >= 0) begin
        int n0;
        n0 = nh.size();
        for (int i = 0; i < n0; i++) if (np[i]) add_st(nh, nc, np, deny_mode[d], 0, 1'b0);
        if (m.now >= deny_until[d]) begin
          int kh[$];
          int kc[$];
          bit kp[$];
          foreach (nh[i]) if (!np[i]) add_st(kh, kc, kp, nh[i], nc[i], 1'b0);
          nh            = kh;
          nc            = kc;
          np            = kp;
          deny_until[d] = -1;
        end
      end
      st_hold[d] = nh;
      st_cnt[d]  = nc;
      st_pend[d] = np;
      record(d, outs, on_p, off_p);
      cur_out[d] = outs;
      cur_fix[d] = fix_ok ? fix : -1;
      if (flush_t[d] != INF && m.now >= flush_t[d]) begin
        flush_t[d] = INF;
        if (m.mon.rec[d] == null) m.doms.flush_queue(d);
        else flush_pend[d] = 1'b1;
      end
      check_leave(d, outs, on_p, off_p);
    end
  endfunction

  // The pending PD_CTRL write of d has certainly arrived (window lo .. hi).
  function void commit(int unsigned d, longint lo, longint hi);
    bit was_on;
    bit now_on;
    was_on      = dyn_en(ctrl_old[d]);
    now_on      = dyn_en(ctrl_new[d]);
    ctrl_old[d] = ctrl_new[d];
    ctrl_cmd[d] = -1;
    if (!was_on && now_on) flush_t[d] = m.now + FLUSH_SLACK;
    if (was_on && !now_on) sw_fixed(d, lo);
  endfunction

  // Dynamic mode went off at a cycle from lo on: the software target becomes the design's settled
  // mode at that cycle (one state per mode it may have been).
  function void sw_fixed(int unsigned d, longint lo);
    int c[$];
    c.push_back(a_cur[d]);
    if (a_chg_t[d] >= 0 && a_chg_t[d] + m.timing.lag(d) >= lo && a_prev[d] != a_cur[d]) begin
      c.push_back(a_prev[d]);
    end
    begin
      arp_dom_hyp o[$];
      foreach (m.doms.hyp[d][j]) begin
        foreach (c[k]) begin
          arp_dom_hyp x;
          if (c[k] < 0) continue;
          x = m.doms.hyp[d][j].copy();
          if (!x.fault) x.sw_tgt = c[k];
          m.doms.add_state(o, x);
        end
      end
      if (o.size() > 0) m.doms.hyp[d] = o;
    end
    sw_fixed_t[d] = m.now;
  endfunction

  // ---- Observations -------------------------------------------------------------------------
  // Own targets possible in dynamic mode over cycles t0 .. t1, and whether dynamic mode may have
  // been on or off in that window.
  function void window(int unsigned d, longint t0, longint t1, output logic [3:0] outs,
                       output bit on_p, output bit off_p);
    outs  = 4'b0000;
    on_p  = 1'b0;
    off_p = 1'b0;
    if (!used[d]) begin
      off_p = 1'b1;
      return;
    end
    foreach (h_t0[d][i]) begin
      if (h_t1[d][i] < t0 || h_t0[d][i] > t1) continue;
      outs  = outs | h_out[d][i];
      on_p  = on_p | h_on[d][i];
      off_p = off_p | h_off[d][i];
    end
    // Before the first recorded cycle the configuration was the one then in force
    if (h_t0[d].size() == 0 || h_t0[d][0] > t0) begin
      if (dyn_en(ctrl_old[d])) on_p = 1'b1;
      else off_p = 1'b1;
    end
  endfunction

  // A record of d closed whose transition may have started in dynamic mode; the states that
  // followed from it (out) get the software target their settled mode while dynamic mode is on,
  // unless the arrival of a write that turned it off fixed the target since the window began.
  function bit keep_sw(int unsigned d, longint t_es);
    return sw_fixed_t[d] >= t_es;
  endfunction

  // Record r of d closed: a denied transition restarts the hysteresis at its completion; a flush
  // owed to the arrival of a write that turned dynamic mode on is applied.
  function void closed(arp_dom_record r);
    int unsigned d;
    d = r.d;
    // A deny, or an abort (back at ON with nothing switched and no deny), restarts it
    if (used[d] && (r.denied || (r.from_mode == 3 && r.tuples.size() == 0)) && r.to_mode == 3) begin
      foreach (st_pend[d][i]) st_pend[d][i] = 1'b1;
      deny_until[d] = m.now + m.timing.lag(d);
      deny_mode[d]  = 3;
    end
    if (flush_pend[d]) begin
      flush_pend[d] = 1'b0;
      m.doms.flush_queue(d);
    end
  endfunction

  // ---- Settled state ------------------------------------------------------------------------
  // Own target of d once it can no longer change without a change at the pins: -1 while it can
  // (a state counting, a write in its window, an activity change inside the timing allowance, a
  // deny reset pending), -2 when dynamic mode is certainly off.
  function int settled_target(int unsigned d);
    if (!used[d]) return -2;
    if (!in_flux(d) && !dyn_en(ctrl_old[d])) return -2;
    if (in_flux(d)) return -1;
    return cur_fix[d];
  endfunction

  // A PD_CTRL write of d is in its arrival window or its queue flush is still owed.
  function bit in_flux(int unsigned d);
    return ctrl_cmd[d] >= 0 || flush_t[d] != INF || flush_pend[d];
  endfunction

  // Dynamic mode of d may be on (now, or a write in flight turns it on).
  function bit maybe_on(int unsigned d);
    return used[d] && (in_flux(d) || dyn_en(ctrl_old[d]));
  endfunction

  // PD_CTRL abort enable (bit 3) of d may be set with dynamic mode on.
  function bit abort_maybe(int unsigned d);
    if (!used[d]) return 1'b0;
    return (dyn_en(
        ctrl_old[d]
    ) && ctrl_old[d][3]) || (ctrl_cmd[d] >= 0 && dyn_en(
        ctrl_new[d]
    ) && ctrl_new[d][3]);
  endfunction

  // Own target of d over a read's window: the mode, or -1 when it may have differed (or when
  // dynamic mode may have been off).
  function int read_target(int unsigned d, longint t0, longint t1);
    logic [3:0] outs;
    bit         on_p;
    bit         off_p;
    window(d, t0, t1, outs, on_p, off_p);
    if (off_p || !on_p || $countones(outs) != 1) return -1;
    for (int k = 0; k < 4; k++) if (outs[k]) return k;
    return -1;
  endfunction

  // A domain idle at the pins in ON whose own target has certainly been below ON must begin to
  // leave ON, unless a child may need it ON, a raise may hold it, the emergency or the trip
  // governs, or it is in FAULT.
  function void check_leave(int unsigned d, logic [3:0] outs, bit on_p, bit off_p);
    longint base;
    bit     need [NUM_PD];
    bit     hold;
    if (!on_p || off_p || outs[3] || outs == 4'b0000 || m.mon.rec[d] != null ||
        m.mon.settled[d] != 3 || m.doms.emg[d] || m.doms.frozen) begin
      below_since[d] = INF;
      return;
    end
    if (below_since[d] == INF) below_since[d] = m.now;
    base = below_since[d];
    if (m.doms.last_close_t[d] + m.timing.lag(d) > base)
      base = m.doms.last_close_t[d] + m.timing.lag(d);
    if (m.now - base <= LEAVE_MAX) return;
    foreach (m.doms.hyp[d][j]) if (m.doms.hyp[d][j].fault) return;
    m.dep_raise.need_on_maybe(m.now - LEAVE_MAX, need);
    hold = m.dep_raise.raise_maybe(d, m.now - LEAVE_MAX, need);
    if (hold) return;
    m.err($sformatf(
          "PD%0d: dynamic mode own target below ON since cycle %0d, still ON at cycle %0d",
          d,
          below_since[d],
          m.now
          ));
    below_since[d] = INF;
  endfunction
endclass
