// Scoreboard of the switch sequencer: compares the monitor's event batches, cycle by cycle,
// with the reference model's expected groups (order, values, same-cycle groups), and checks for
// each event its minimum delay in ticks, the wait it depends on (seen in the responders'
// history, with the synchronizer latency for segment acknowledges) and an upper bound on its
// latency. Handles the FAULT path of a withheld acknowledge (code, step, timeout timing,
// isolation, release of a held weight, outputs held) and the clear to OFF: the switches drop
// only once the clocks are requested and reported STOP; a clear whose clocks do not report STOP
// within the acknowledge timeout is abandoned (FAULT kept, nothing dropped, the report
// STEP_LGC_OFF with FLT_CLK), and a later clear tries again.
class seq_scoreboard;
  typedef enum {
    S_IDLE,
    S_SEQ,
    S_RUNW,   // acknowledged to ON; rsp.mode reads ON once every clock reports RUN
    S_FAULT,
    S_CLEAR
  } st_e;

  localparam int unsigned SLACK = 4;

  virtual seq_if vif;
  seq_monitor mon;
  seq_ctx ctx;
  seq_ref_model model;
  int unsigned prescale = 0;
  int unsigned timeout = 0;

  st_e st = S_IDLE;
  int cur_mode = 0;  // settled hardware mode
  int from_mode;
  int to_mode;
  seq_grp exp[$];
  int gi;
  seq_exp_t rem[$];
  longint grp_first;
  longint grp_last;
  longint prev_last;
  longint last_ev[int];  // cycle of the last event per kind * 256 + value
  longint areq_c[2][2] = '{'{-1, -1}, '{-1, -1}};  // per chain: cycles of the last two requests
  // fault plan of the current request
  bit f_on;
  seq_wait_e f_wkind;
  int unsigned f_warg;
  int f_key;
  int f_dly;  // delay ticks before the withheld wait starts
  longint clr_cycle;
  longint clr_stop;  // first cycle of the clear from which STOP is requested and reported
  bit clr_checked;
  bit clr_pre_stop;  // at the clear the clocks were already requested and reported STOP
  bit clr_abandoned;  // the last clear was abandoned (clocks never reported STOP)
  // statistics
  int unsigned n_req = 0;
  int unsigned n_events = 0;
  int unsigned n_faults = 0;
  int unsigned n_denied = 0;
  int unsigned n_clr_abandoned = 0;
  int unsigned n_pairs[4][4];

  function new(virtual seq_if vif, seq_monitor mon, seq_ctx ctx, seq_ref_model model);
    this.vif   = vif;
    this.mon   = mon;
    this.ctx   = ctx;
    this.model = model;
  endfunction

  function string exp_str(input seq_exp_t e);
    return seq_monitor::ev_str(e.kind, e.val);
  endfunction

  function string rem_str();
    string s = "";
    foreach (rem[i]) s = {s, " ", exp_str(rem[i])};
    return s;
  endfunction

  // waits of the expected list that a responder can withhold (for fault tests)
  function void waits(ref seq_wait_e k[$], ref int unsigned a[$]);
    k.delete();
    a.delete();
    foreach (exp[g]) begin
      foreach (exp[g].evs[i]) begin
        seq_wait_e w = exp[g].evs[i].wkind;
        if (w == W_ACK_HI || w == W_CHAIN_LO || w == W_CLK || w == W_RST) begin
          bit dup = 0;
          foreach (k[j]) if (k[j] == w && a[j] == exp[g].evs[i].warg) dup = 1;
          if (!dup) begin
            k.push_back(w);
            a.push_back(exp[g].evs[i].warg);
          end
        end
      end
    end
  endfunction

  // Load the expected list of a request; `plan` selects a withheld wait (fault), see waits().
  function void start(int from, int to, bit deny, longint req_cycle);
    model.build(exp, from, to, deny);
    from_mode = from;
    to_mode   = to;
    gi        = -1;
    rem.delete();
    prev_last = req_cycle;
    grp_last  = req_cycle;
    f_on      = 0;
    st        = S_SEQ;
    n_req++;
    n_pairs[from][to]++;
  endfunction

  // Replace the list from the group that depends on the withheld wait with the FAULT group.
  function void plan_fault(seq_wait_e wk, int unsigned wa);
    int     cut = -1;
    bit     iso;
    int     step = arp_pkg::STEP_ISO;
    int     code;
    seq_grp g;
    foreach (exp[i]) if (cut < 0 && exp[i].has_wait(wk, wa)) cut = i;
    if (cut < 0) $fatal(1, "bench: no group waits on the planned wait");
    iso = (from_mode != 3);
    for (int i = 0; i < cut; i++) begin
      foreach (exp[i].evs[j]) begin
        if (exp[i].evs[j].kind == EV_ISO) iso = exp[i].evs[j].val;
        if ((wk == W_ACK_HI && exp[i].evs[j].kind == EV_SEG_ON && exp[i].evs[j].val == wa) ||
            (wk == W_CHAIN_LO && exp[i].evs[j].kind == EV_CHAIN_OFF && exp[i].evs[j].val == wa))
          step = exp[i].step;
      end
    end
    case (wk)
      W_ACK_HI: begin
        code  = (wa >= 8) ? arp_pkg::FLT_SW_RAM : arp_pkg::FLT_SW_LGC;
        f_key = EV_SEG_ON * 256 + wa;
      end
      W_CHAIN_LO: begin
        code  = (wa != 0) ? arp_pkg::FLT_SW_RAM : arp_pkg::FLT_SW_LGC;
        f_key = EV_CHAIN_OFF * 256 + wa;
      end
      W_CLK: begin
        code  = arp_pkg::FLT_CLK;
        f_key = EV_CLK * 256 + wa;
      end
      default: begin
        code  = arp_pkg::FLT_RST;
        f_key = EV_RST * 256 + wa;
      end
    endcase
    // a wait whose request came earlier (CLKD_OPEN at the first RAM step) starts only once the
    // sequencer waits for it, after the delay of the group it cut
    f_dly = 0;
    foreach (exp[cut].evs[j]) if (exp[cut].evs[j].dly > f_dly) f_dly = exp[cut].evs[j].dly;
    while (exp.size() > cut) void'(exp.pop_back());
    g          = new($sformatf("FAULT (withheld %s %0d)", wk.name(), wa));
    g.no_bound = 1;
    g.add(EV_FAULT, code * 16 + step);
    g.add(EV_ACK, arp_pkg::RES_FAULT * 4, -1, W_NONE, 0, 32'hFFFF_FFFC);
    if (!iso) g.add(EV_ISO, 1);
    if (wk == W_ACK_HI) g.add(EV_REL, 0);
    exp.push_back(g);
    f_on    = 1;
    f_wkind = wk;
    f_warg  = wa;
  endfunction

  function bit ev_match(input seq_exp_t e, input seq_ev_t a);
    return (e.kind == a.kind) && ((e.val & e.mask) == (a.val & e.mask));
  endfunction

  // First cycle after the last arbiter request of chain a rose, up to cycle k, with a grant
  // pulse; -1 if none.
  function longint gnt_since_areq(int unsigned a, longint k);
    longint t;
    t = (areq_c[a][1] <= k) ? areq_c[a][1] : areq_c[a][0];
    if (t < 0) return -1;
    for (longint j = t + 1; j <= k && j > k - longint'(seq_monitor::HLEN); j++) begin
      if (mon.h_gnt[j%seq_monitor::HLEN]) return j;
    end
    return -1;
  endfunction

  function bit wait_true(seq_wait_e w, int unsigned a, longint k);
    int unsigned i = k % seq_monitor::HLEN;
    int unsigned j = (k - 1) % seq_monitor::HLEN;
    case (w)
      W_GNT:      return mon.h_gnt[i];
      W_ACK_HI:   return mon.h_ack[a/8][i][a%8] && mon.h_ack[a/8][j][a%8];
      W_CHAIN_LO: return mon.h_ack[a][i] == 0 && mon.h_ack[a][j] == 0;
      W_CLK:      return mon.h_clk[i] == a && !mon.h_den[i];
      W_DENIED:   return mon.h_den[i];
      W_RST:      return mon.h_rst[i] == a[0];
      W_CLK_RUN:  return mon.h_clk[i] == arp_pkg::CLKD_RUN && !mon.h_den[i];
      W_GNT_HELD: return gnt_since_areq(a, k) >= 0;
      default:    return 1;
    endcase
  endfunction

  function void check_event(input seq_exp_t e, input seq_ev_t a, input longint c);
    longint ref_c = prev_last;
    string  what = {exp[gi].what, ": ", exp_str(e)};
    longint ws = prev_last - 1;  // first cycle whose tick may count towards the delay
    if (exp[gi].same_cycle && grp_first >= 0 && c != grp_first)
      seq_util::fail($sformatf("%s: not in the same cycle as the rest of its group", what));
    if (grp_first < 0) grp_first = c;
    grp_last = c;
    // the wait it depends on
    if (e.wkind != W_NONE) begin
      longint ct = c - 1;
      if (!wait_true(e.wkind, e.warg, c - 1)) begin
        seq_util::fail($sformatf("%s: came before %s %0d was seen", what, e.wkind.name(), e.warg));
      end else begin
        while (ct > c - 1000 && ct > prev_last && wait_true(e.wkind, e.warg, ct - 1)) ct--;
        if (e.wkind == W_ACK_HI || e.wkind == W_CHAIN_LO) ct--;  // first cycle of the pin level
        if (ct > ref_c) ref_c = ct;
        // a delay that follows a wait starts once the wait is over: after the synchronizer for
        // the segment acknowledges (seen two cycles after the pin), at once for the reset
        // acknowledge; one cycle of tolerance as above
        if (e.wkind == W_CHAIN_LO && ct + 1 > ws) ws = ct + 1;
        if (e.wkind == W_RST && ct - 1 > ws) ws = ct - 1;
      end
    end
    // a second wait: the grant of a segment requested while the previous one charged
    if (e.w2kind == W_GNT_HELD) begin
      longint tg = gnt_since_areq(e.w2arg, c - 1);
      if (tg < 0) seq_util::fail($sformatf("%s: came before its grant", what));
      else if (tg > ref_c) ref_c = tg;
    end
    // minimum delay in ticks: the delay ends with its last tick and the next event may be in
    // that tick's cycle (the specification's sequences section), so the window ends at the event
    // cycle; it starts one cycle after ws, which keeps the one cycle of tolerance at the start
    // described above
    if (e.dly > 0) begin
      int unsigned t = 0;
      for (longint k = ws + 1; k <= c; k++) t += mon.h_tick[k%seq_monitor::HLEN];
      if (t < e.dly)
        seq_util::fail(
            $sformatf(
            "%s: %0d ticks in cycles %0d to %0d, delay is %0d ticks", what, t, ws + 1, c, e.dly));
    end
    // latency bound (a grant is followed in the very next cycle, checked above)
    if (e.wkind != W_GNT && !exp[gi].no_bound) begin
      longint base = (e.dly > 0) ? longint'((e.dly + 1) * (prescale + 1)) : 0;
      longint sl = (e.wkind == W_ACK_HI || e.wkind == W_CHAIN_LO) ? SLACK + 2 : SLACK;
      if (c - ref_c > base + sl)
        seq_util::fail($sformatf("%s: %0d cycles late (bound %0d)", what, c - ref_c, base + sl));
    end
    if (a.kind == EV_FAULT) begin
      longint st_c = last_ev.exists(f_key) ? last_ev[f_key] : -1;
      longint st_hi = st_c;
      longint late = 6;
      // the wait for a clock state requested ahead (CLKD_OPEN) starts at the latest after the
      // previous group and its delay
      if (f_wkind == W_CLK && prev_last > st_hi) begin
        st_hi = prev_last;
        late  = 6 + longint'(f_dly + 1) * (prescale + 1);
      end
      if (timeout != 0 && (c - st_c < timeout - 1 || c - st_hi > timeout + late))
        seq_util::fail($sformatf(
                       "FAULT %0d cycles after its request, %0d after its wait began (timeout %0d)",
                       c - st_c,
                       c - st_hi,
                       timeout
                       ));
    end
  endfunction

  function void next_group();
    if (gi >= 0) prev_last = grp_last;
    gi++;
    rem       = exp[gi].evs;
    grp_first = -1;
  endfunction

  function void group_done();
    if (gi == exp.size() - 1) begin
      if (f_on) begin
        st = S_FAULT;
        n_faults++;
      end else begin
        st = S_IDLE;
        if (exp[gi].evs[0].val / 4 == arp_pkg::RES_DENIED) begin
          n_denied++;
        end else begin
          cur_mode = to_mode;
          // a transition to ON is answered before the clocks run; the hardware mode follows
          if (to_mode == 3 && from_mode != 3) st = S_RUNW;
        end
      end
    end
  endfunction

  // One cycle: the batch of events seen in cycle c.
  function void process(ref seq_ev_t b[$], input longint c);
    n_events += b.size();
    // the hardware mode is the old one until the acknowledge (a pair through ON may show ON
    // while it passes through it: the hardware is in ON then)
    if (st == S_SEQ && !vif.cb.rsp.ack && vif.cb.rsp.mode != from_mode && !(seq_ref_model::via_on(
            from_mode, to_mode
        ) && vif.cb.rsp.mode == 3))
      seq_util::fail($sformatf(
                     "rsp.mode %0d during the sequence from %0d", vif.cb.rsp.mode, from_mode));
    if (st == S_RUNW) begin
      if (vif.cb.rsp.mode == 3) st = S_IDLE;
      else if (vif.cb.rsp.mode != from_mode)
        seq_util::fail($sformatf(
                       "rsp.mode %0d after the answer to ON from %0d", vif.cb.rsp.mode, from_mode));
      else if (vif.cb.rsp.fault) seq_util::fail("FAULT while the clocks go to RUN");
    end
    if (st == S_IDLE && vif.cb.rsp.mode != cur_mode)
      seq_util::fail($sformatf("rsp.mode %0d while settled in %0d", vif.cb.rsp.mode, cur_mode));
    foreach (b[i]) last_ev[b[i].kind*256+b[i].val] = c;
    foreach (b[i]) begin
      if (b[i].kind == EV_AREQ && b[i].val < 2) begin
        areq_c[b[i].val][0] = areq_c[b[i].val][1];
        areq_c[b[i].val][1] = c;
      end
    end
    case (st)
      S_IDLE, S_FAULT, S_RUNW: begin
        foreach (b[i])
        seq_util::fail($sformatf(
                       "%s with no sequence running%s",
                       seq_monitor::ev_str(
                           b[i].kind, b[i].val
                       ),
                       (st == S_FAULT) ? " (domain in FAULT: outputs must hold)" : ""
                       ));
      end
      S_CLEAR: begin
        if (c == clr_cycle) begin
          clr_pre_stop = vif.cb.clk_req.state == arp_pkg::CLKD_STOP &&
              mon.h_clk[c%seq_monitor::HLEN] == arp_pkg::CLKD_STOP;
        end
        foreach (b[i]) begin
          if (b[i].kind == EV_SEG_ON || b[i].kind == EV_AREQ)
            seq_util::fail("segment or grant request while clearing a FAULT");
          // the switches and controls stay as they are until the clocks report STOP
          if ((b[i].kind == EV_CHAIN_OFF || b[i].kind == EV_CTRL || b[i].kind == EV_SEG_BAD) &&
              !clr_pre_stop && clr_stop < 0)
            seq_util::fail($sformatf(
                           "%s in a fault clear before the clocks reported STOP",
                           seq_monitor::ev_str(
                               b[i].kind, b[i].val
                           )
                           ));
          if (b[i].kind == EV_FAULT_CLR) check_clear(c);
        end
        // the enables and controls drop once the clock state reads STOP, then within 6 cycles
        // the outputs are at their OFF values
        if (vif.cb.clk_req.state == arp_pkg::CLKD_STOP &&
            mon.h_clk[c%seq_monitor::HLEN] == arp_pkg::CLKD_STOP) begin
          if (clr_stop < 0) clr_stop = c;
        end else begin
          clr_stop = -1;
        end
        if (st == S_CLEAR && !clr_checked && clr_stop >= 0 && c == clr_stop + 6) begin
          check_off_outputs("6 cycles after fault_clr with the clocks stopped");
          clr_checked = 1;
        end
        // clocks not reported STOP within the acknowledge timeout: the clear is abandoned
        if (st == S_CLEAR && !clr_pre_stop && clr_stop < 0 && timeout != 0 &&
            c == clr_cycle + timeout + SLACK)
          check_abandoned(c);
      end
      default: begin
        seq_ev_t pend         [$] = b;
        bit      progress = 1;
        while (pend.size() != 0 && progress) begin
          progress = 0;
          if (gi >= 0 && rem.size() == 0) begin
            if (gi == exp.size() - 1) break;
            if (!exp[gi+1].may_share && grp_last == c) break;
            next_group();
          end
          if (gi < 0) next_group();
          for (int i = 0; i < pend.size(); i++) begin
            for (int j = 0; j < rem.size(); j++) begin
              if (ev_match(rem[j], pend[i])) begin
                check_event(rem[j], pend[i], c);
                rem.delete(j);
                pend.delete(i);
                i--;
                progress = 1;
                break;
              end
            end
          end
          if (rem.size() == 0) begin
            group_done();
            if (st != S_SEQ) break;
          end
        end
        foreach (pend[i])
        seq_util::fail($sformatf(
                       "unexpected %s; expected (%s):%s",
                       seq_monitor::ev_str(
                           pend[i].kind, pend[i].val
                       ),
                       (gi >= 0 && gi < exp.size()) ? exp[gi].what : "-",
                       rem_str()
                       ));
        if (st == S_SEQ && rem.size() == 0 && gi == exp.size() - 1) group_done();
      end
    endcase
  endfunction

  function void fault_cleared_start(longint c);
    if (st != S_FAULT) seq_util::fail("bench: fault clear outside FAULT");
    st            = S_CLEAR;
    clr_cycle     = c;
    clr_stop      = -1;
    clr_checked   = 0;
    clr_pre_stop  = 0;
    clr_abandoned = 0;
  endfunction

  // A clear whose clocks never reported STOP, the acknowledge timeout after it: still in FAULT,
  // reported at STEP_LGC_OFF with FLT_CLK, isolation on, reset requested, clocks requested STOP;
  // the outputs hold from now on (S_FAULT) until the next clear.
  function void check_abandoned(longint c);
    if (!vif.cb.rsp.fault) seq_util::fail("abandoned fault clear: rsp.fault low");
    if (vif.cb.rsp.fault_step != arp_pkg::STEP_LGC_OFF || vif.cb.rsp.fault_code != arp_pkg::FLT_CLK)
      seq_util::fail($sformatf(
                     "abandoned fault clear: step %0d code %0d, expected STEP_LGC_OFF / FLT_CLK",
                     vif.cb.rsp.fault_step,
                     vif.cb.rsp.fault_code
                     ));
    if (!vif.cb.iso_en) seq_util::fail("abandoned fault clear: isolation off");
    if (!vif.cb.rst_req) seq_util::fail("abandoned fault clear: reset not requested");
    if (vif.cb.clk_req.state != arp_pkg::CLKD_STOP)
      seq_util::fail("abandoned fault clear: clocks not requested STOP");
    st            = S_FAULT;
    clr_abandoned = 1;
    n_clr_abandoned++;
  endfunction

  // The OFF values of the specification's reset state and FAULT clear.
  function void check_off_outputs(string when);
    if (!vif.cb.iso_en) seq_util::fail({when, ": isolation off"});
    if (!vif.cb.rst_req) seq_util::fail({when, ": reset not requested"});
    if (vif.cb.clk_req.state != arp_pkg::CLKD_STOP) seq_util::fail({when, ": clocks not STOP"});
    if (mon.cur_ctrl() != 4'b1111) seq_util::fail({when, ": controls not all high"});
    if ((vif.cb.lgc_seg_en | vif.cb.ram_seg_en) != 0) seq_util::fail({when, ": segment enabled"});
    if (vif.cb.ret_save || vif.cb.ret_restore) seq_util::fail({when, ": save or restore high"});
    if (vif.cb.arb_req.req) seq_util::fail({when, ": arbiter request high"});
  endfunction

  function void check_clear(longint c);
    check_off_outputs("fault cleared");
    if (!wait_true(W_CHAIN_LO, 0, c - 1) || !wait_true(W_CHAIN_LO, 1, c - 1))
      seq_util::fail("fault cleared before every segment acknowledge was low");
    if (vif.cb.rsp.mode != 0) seq_util::fail("mode not OFF after the fault clear");
    st       = S_IDLE;
    cur_mode = 0;
  endfunction
endclass
