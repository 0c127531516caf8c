// Reference model, observed transitions: when a domain's record closes at the pins, every way the
// design could have started that transition (how many queued requests had arrived, a dependency
// raise or none) is applied to every state by the policy rules of the specification; the states
// that explain the record are kept, the others dropped, and a record no state explains is an
// error. Every cycle, a request for the settled mode at the head of a domain idle at the pins
// completes at once once it has certainly arrived.
class arp_ref_transitions;

  localparam int R_DONE = arp_dom_hyp::R_DONE;
  localparam int R_DENIED = arp_dom_hyp::R_DENIED;
  localparam int R_ABORTED = arp_dom_hyp::R_ABORTED;
  // Abort stages (PD_STATUS [26:24], arp_abort_stage_e)
  localparam int AB_DEVCH = 1;
  localparam int AB_CLK_STOP = 2;
  localparam int AB_ISO = 3;
  localparam int AB_SAVE = 4;
  localparam int AB_RST = 5;

  localparam longint HOLD_WIN = 16;

  // Cover points: ABORTED results by the stage every explaining state agrees on (index 1 to 5)
  int unsigned  cov_abort [     6];
  // An ABORTED record whose stage the pins left open (two states): counted once a PD_STATUS read
  // leaves one stage
  bit           stage_pend[NUM_PD];

  arp_ref_model m;

  function new(arp_ref_model m);
    this.m = m;
    foreach (cov_abort[i]) cov_abort[i] = 0;
    foreach (stage_pend[d]) stage_pend[d] = 1'b0;
  endfunction

  // Stages in which the cancel of an aborted record r (back at ON, nothing switched) may have been
  // taken, from what its pins show (a stage's first output may not have reached the pins before
  // the cancel); to_full: the transition was towards FULL_RET (a retention save stage).
  static function void abort_stages(arp_dom_record r, bit to_full, ref int o[$]);
    o.delete();
    if (r.t_rst_assert >= 0) o.push_back(AB_RST);
    else if (r.n_save > 0) begin
      o.push_back(AB_SAVE);
      o.push_back(AB_RST);
    end else if (r.t_iso_on >= 0) begin
      o.push_back(AB_ISO);
      if (!to_full) o.push_back(AB_RST);
    end else if (r.t_clk_stop_req >= 0) begin
      o.push_back(AB_CLK_STOP);
    end else begin
      o.push_back(AB_DEVCH);
      o.push_back(AB_CLK_STOP);
    end
  endfunction

  // A clock of the domain has idle auto-gating: a deny of the domain's stop in the down half of a
  // pair through ON cannot always be told at the pins from an idle-gating deny (it may come
  // before the other clocks' QREQn falls), so a pair ending at ON may have been denied unseen.
  function bit deny_hidden(int unsigned d);
    foreach (m.mon.dom_clks[d][i]) if (m.mon.autogate(m.mon.dom_clks[d][i])) return 1'b1;
    return 1'b0;
  endfunction

  // The states that follow from h when the design started the transition of record r with the
  // first k requests in the queue and the raise as given; appended to out. In dynamic mode
  // (dyn_tgt >= 0: the own target at the start, k 0) no request is served (the design's queue is
  // empty; a request the model still holds was written after dynamic mode went off, or is one
  // the flush at the arrival of the write that turned it on drops) and the software target
  // follows the settled mode, unless keep_sw (fixed when dynamic mode went off).
  // hold: the idle mode of a cluster hold in force at the start (-1 none), which lowers the own
  // target; abortable: the transition may be cancelled before its point of no return (ABORTED).
  function void successors(arp_dom_hyp h, arp_dom_record r, int k, bit raise,
                           ref arp_dom_hyp out[$], input int dyn_tgt = -1, input bit keep_sw = 0,
                           input int hold = -1, input bit abortable = 0);
    arp_dom_hyp s;
    int         a;
    int         j;
    int         eff;
    int         head;
    bit         served;
    bit         to_on_denied;
    a = r.from_mode;
    s = h.copy();
    // Requests for the settled mode at the head complete at once while the domain is idle
    j = 0;
    while (j < k && s.q.size() > 0 && s.q[0] == a) begin
      s.sw_tgt = a;
      s.complete(R_DONE);
      j++;
    end
    head = (j < k && s.q.size() > 0) ? s.q[0] : -1;
    eff  = raise ? 3 : ((head >= 0) ? head : s.sw_tgt);
    if (dyn_tgt >= 0) eff = raise ? 3 : dyn_tgt;
    if (!raise && hold >= 0 && eff > hold) eff = hold;
    if (m.doms.emg[r.d]) begin
      // Emergency OFF, above the queue and any raise; the software target follows the settled
      // mode; a denied attempt completes as usual (DENIED) and is retried
      if (a == 0) return;
      if (r.to_mode == a) begin
        if (!r.denied) return;
        s.result_event(R_DENIED);
        s.sw_tgt = a;
        m.doms.add_state(out, s);
        return;
      end
      if (r.to_mode != 0) return;
      s.mode   = 0;
      s.sw_tgt = 0;
      s.result_event(R_DONE);
      m.doms.add_state(out, s);
      return;
    end
    if (eff == a) return;
    served = (head >= 0 && head == eff);
    if (a == 3) begin
      if (r.to_mode == 3 && !r.denied) begin
        // Cancelled before the first switch step: ABORTED, settled ON, software target ON, the
        // abort stage one of those the pins allow (one state each)
        int stg[$];
        if (!abortable || r.tuples.size() != 0 || eff == 3) return;
        abort_stages(r, eff == 2, stg);
        if (served) s.complete(R_ABORTED);
        else s.result_event(R_ABORTED);
        s.sw_tgt = 3;
        s.mode   = 3;
        foreach (stg[i]) begin
          arp_dom_hyp x;
          x             = s.copy();
          x.abort_stage = stg[i];
          m.doms.add_state(out, x);
        end
        return;
      end else if (r.to_mode == 3) begin
        // Leaving ON, denied (a device, bridge or clock deny): back at ON, own target ON
        if (served) s.complete(R_DENIED);
        else s.result_event(R_DENIED);
        s.sw_tgt = 3;
      end else begin
        // A deny flag on a completed transition comes from another domain's use of a shared
        // bridge or from idle gating: not this transition's result
        if (r.to_mode != eff) return;
        if (served) begin
          s.sw_tgt = head;
          s.complete(R_DONE);
        end else s.result_event(R_DONE);
      end
    end else if (r.to_mode == eff) begin
      if (served) begin
        s.sw_tgt = head;
        s.complete(R_DONE);
      end else s.result_event(R_DONE);
    end else if (r.to_mode == 3 && arp_ref_dom_states::via_on(a, eff)) begin
      // A pair through ON whose down half a clock device denied: ON, DENIED, own target ON
      to_on_denied = r.denied || deny_hidden(r.d);
      if (!to_on_denied) return;
      if (served) s.complete(R_DENIED);
      else s.result_event(R_DENIED);
      s.sw_tgt = 3;
    end else begin
      return;
    end
    s.mode = r.to_mode;
    if (dyn_tgt >= 0 && !keep_sw) s.sw_tgt = s.mode;
    m.doms.add_state(out, s);
  endfunction

  // An observed transition of domain d closed. Keeps the states that explain it.
  function void observe(arp_dom_record r, bit fault_clr);
    int unsigned       d;
    arp_dom_hyp        nxt       [     $];
    longint            t_es;
    bit                rs;
    bit                rm;
    bit                need      [NUM_PD];
    logic        [3:0] dyn_outs;
    bit                dyn_on;
    bit                dyn_off;
    bit                keep_sw;
    bit                h_may;
    bit                h_sure;
    logic        [3:0] h_modes;
    int                holds     [     $];
    bit                ab_dyn;
    logic        [3:0] sys_modes;
    bit                sys_may;
    bit                sys_sure;
    bit                sys_fell;
    int                n_ab;
    d    = r.d;
    t_es = m.doms.last_close_t[d];
    if (fault_clr) begin
      if (r.to_mode != 0)
        m.err($sformatf(
              "PD%0d: fault clear ended in %s, not OFF", d, arp_dom_record::mode_name(r.to_mode)));
      foreach (m.doms.hyp[d][j]) begin
        m.doms.hyp[d][j].fault = 1'b0;
        m.doms.hyp[d][j].mode  = r.to_mode;
      end
      // The clear reached OFF: PD_FCLR_DONE and IRQ_RAW bit FCLR_DONE
      if (r.to_mode == 0) m.fclr.clear_done(d);
      closed(r);
      return;
    end
    // After the thermal trip only the transition in progress at the trip may complete: its record
    // opened no later than the cycle after the trip
    if (m.doms.frozen && r.t_open > m.doms.trip_t + 1) begin
      m.err($sformatf(
            "PD%0d: transition %s->%s opened at cycle %0d, after the thermal trip (cycle %0d)",
            d,
            arp_dom_record::mode_name(
                r.from_mode
            ),
            arp_dom_record::mode_name(
                r.to_mode
            ),
            r.t_open,
            m.doms.trip_t
            ));
    end
    m.dep_raise.need_on_maybe(t_es, need);
    rs = m.dep_raise.raise_sure(d, t_es);
    rm = rs || m.dep_raise.raise_maybe(d, t_es, need);
    // Dynamic mode: the own targets the domain may have had from the window's start to the
    // record's first activity, and whether the transition may have started in software mode
    m.dyn.window(d, t_es, r.t_open, dyn_outs, dyn_on, dyn_off);
    keep_sw = m.dyn.keep_sw(d, t_es);
    // Cluster hold at the start: the idle modes it may have lowered the own target to (-1: no
    // hold), and whether the transition may be abortable
    // (a held domain starts within a few cycles of the hold's rise or of the end of what it waits
    // for, and the hold stays high until a member wants up: the last cycles before the record
    // opened decide)
    m.clu.hold_window(d, (r.t_open - HOLD_WIN > t_es) ? r.t_open - HOLD_WIN : t_es, r.t_open, h_may,
                      h_sure, h_modes);
    if (!h_sure) holds.push_back(-1);
    if (h_may) for (int hm = 0; hm < 3; hm++) if (h_modes[hm]) holds.push_back(hm);
    ab_dyn = m.dyn.abort_maybe(d);
    // System target at the start: its modes replace the own target and the hold, the queue is
    // held empty and the software target follows the settled mode (as in dynamic mode)
    m.sys.window(d, t_es, r.t_open, sys_modes, sys_may, sys_sure);
    sys_fell = m.sys.fell_maybe(d, r.t_open);
    foreach (m.doms.hyp[d][j]) begin
      arp_dom_hyp h;
      int         kmin;
      int         kmax;
      h = m.doms.hyp[d][j];
      if (h.mode != r.from_mode || h.fault) continue;
      if (sys_may) begin
        int n0;
        int n1;
        n0 = nxt.size();
        for (int t = 0; t < 4; t++) begin
          if (!sys_modes[t]) continue;
          if (!rs) successors(h, r, 0, 1'b0, nxt, t, 1'b0, -1, ab_dyn);
          if (rm) successors(h, r, 0, 1'b1, nxt, t, 1'b0, -1, ab_dyn);
        end
        // The system target may have fallen during the transition (a release, a reversed entry):
        // the software target is then the settled mode of that cycle, the mode the record left
        n1 = nxt.size();
        for (int i = n0; i < n1 && sys_fell; i++) begin
          arp_dom_hyp y;
          y        = nxt[i].copy();
          y.sw_tgt = r.from_mode;
          m.doms.add_state(nxt, y);
        end
      end
      if (sys_sure) continue;
      if (dyn_off) begin
        kmin = m.doms.n_arrived_sure(h, t_es);
        kmax = m.doms.n_arrived_maybe(h, r.t_open);
        if (kmax < kmin) kmax = kmin;
        for (int k = kmin; k <= kmax; k++) begin
          foreach (holds[x]) begin
            if (!rs) successors(h, r, k, 1'b0, nxt, -1, 1'b0, holds[x], holds[x] >= 0);
            if (rm) successors(h, r, k, 1'b1, nxt, -1, 1'b0, holds[x], holds[x] >= 0);
          end
        end
      end
      if (dyn_on) begin
        for (int t = 0; t < 4; t++) begin
          if (!dyn_outs[t]) continue;
          foreach (holds[x]) begin
            if (!rs) successors(h, r, 0, 1'b0, nxt, t, keep_sw, holds[x], holds[x] >= 0 || ab_dyn);
            if (rm) successors(h, r, 0, 1'b1, nxt, t, keep_sw, holds[x], holds[x] >= 0 || ab_dyn);
          end
        end
      end
    end
    if (nxt.size() == 0) begin
      m.err($sformatf(
            {
              "PD%0d: transition %s->%s%s not explained by the requests, the own target ",
              "(software or dynamic mode) or a dependency raise; model: %s; system target:%s"
            },
            d,
            arp_dom_record::mode_name(
                r.from_mode
            ),
            arp_dom_record::mode_name(
                r.to_mode
            ),
            r.denied ? " (denied)" : "",
            m.doms.hyp_text(
                d
            ),
            m.sys.tl_text(
                d
            )
            ));
      // Continue from the pins: the first state, at the observed mode
      m.doms.hyp[d][0].mode = r.to_mode;
      nxt.push_back(m.doms.hyp[d][0]);
    end
    // An abort explained in every state (2) or in some (1): the cluster counts it; the stage
    // cover point when every state agrees on it
    n_ab = 0;
    foreach (nxt[j]) if (nxt[j].last_result == R_ABORTED) n_ab++;
    stage_pend[d] = 1'b0;
    if (n_ab > 0 && r.from_mode == 3 && r.to_mode == 3 && !r.denied) begin
      stage_pend[d] = !bool_stage_cov(nxt, n_ab == nxt.size());
    end
    m.clu.record_closed(
        r,
        (n_ab == 0 || !(r.from_mode == 3 && r.to_mode == 3)) ? 0 : ((n_ab == nxt.size()) ? 2 : 1));
    m.doms.hyp[d] = nxt;
    if (m.doms.hyp[d].size() > m.max_hyp) m.max_hyp = m.doms.hyp[d].size();
    // Frozen: what was queued behind the transition in progress at the trip is dropped
    if (m.doms.frozen) m.doms.freeze_domain(d);
    closed(r);
  endfunction

  // Counts the abort stage cover point when every state is ABORTED with one stage; returns
  // whether it was counted.
  function bit bool_stage_cov(const ref arp_dom_hyp nxt[$], input bit all_ab);
    int st;
    st = -1;
    if (!all_ab) return 1'b0;
    foreach (nxt[j]) begin
      if (st < 0) st = nxt[j].abort_stage;
      else if (st != nxt[j].abort_stage) st = 0;
    end
    if (st > 0 && st < 6) begin
      cov_abort[st]++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // A PD_STATUS read of d dropped the states it contradicts: an ABORTED record whose stage was
  // left open is counted once the remaining states agree on it (every one still ABORTED).
  function void stage_read(int unsigned d);
    bit all_ab;
    if (!stage_pend[d]) return;
    all_ab = 1'b1;
    foreach (m.doms.hyp[d][j]) if (m.doms.hyp[d][j].last_result != R_ABORTED) all_ab = 1'b0;
    if (bool_stage_cov(m.doms.hyp[d], all_ab)) stage_pend[d] = 1'b0;
  endfunction

  function void closed(arp_dom_record r);
    m.doms.last_close_t[r.d] = m.now;
    m.timing.closed(r);
    m.sys.closed(r);
    m.dyn.closed(r);
    m.cmds.arr_dirty = 1'b1;
    if (r.to_mode == 3 && r.from_mode != 3) m.doms.on_since[r.d] = r.t_open;
    if (r.from_mode == 3 && r.to_mode != 3) m.doms.on_since[r.d] = arp_ref_dom_states::INF;
    if (r.uses_on || r.passed_on || r.from_mode == 3 || r.to_mode == 3) begin
      m.doms.on_use_t[r.d] = m.now;
    end
    m.doms.update_done(r.d);
    m.cmds.update_arrivals();
  endfunction

  // Every aon_clk cycle: a request for the settled mode at the head of a domain idle at the pins
  // completes at once once it has certainly arrived. If a transition can have started unseen
  // before it arrived (a raise, or an own target away from the settled mode), the request may
  // instead wait behind that transition: both states are kept.
  function void tick();
    bit need     [NUM_PD];
    bit any_head;
    // Only a domain idle at the pins with a request for its settled mode at the head has work
    any_head = 1'b0;
    for (int d = 0; d < NUM_PD; d++) begin
      if (m.mon.rec[d] != null) continue;
      foreach (m.doms.hyp[d][j]) begin
        if (m.doms.hyp[d][j].q.size() > 0 && m.doms.hyp[d][j].q[0] == m.doms.hyp[d][j].mode) begin
          any_head = 1'b1;
        end
      end
    end
    if (!any_head) begin
      m.cmds.update_arrivals();
      return;
    end
    m.dep_raise.need_on_maybe(m.now, need);
    for (int d = 0; d < NUM_PD; d++) begin
      arp_dom_hyp o       [$];
      bit         changed;
      bit         rm;
      if (m.mon.rec[d] != null) continue;
      changed = 1'b0;
      rm      = m.dep_raise.raise_maybe(d, m.now, need);
      foreach (m.doms.hyp[d][j]) begin
        arp_dom_hyp h;
        h = m.doms.hyp[d][j];
        if (!h.fault && h.mode >= 0 && h.q.size() > 0 && h.q[0] == h.mode &&
            m.cmds.cmd_hi[h.qn[0]] <= m.now) begin
          if (h.sw_tgt == h.mode && (h.mode == 3 || !rm)) begin
            h.complete(R_DONE);
          end else begin
            arp_dom_hyp x;
            x        = h.copy();
            x.sw_tgt = x.mode;
            x.complete(R_DONE);
            o.push_back(x);
          end
          changed = 1'b1;
        end
        o.push_back(h);
      end
      if (changed) begin
        m.doms.hyp[d].delete();
        foreach (o[j]) m.doms.add_state(m.doms.hyp[d], o[j]);
        m.doms.update_done(d);
      end
    end
    m.cmds.update_arrivals();
  endfunction
endclass
