// Check at the pins of the thermal trip freeze (specification: thermal manager, emergency
// sequence, after the trip): no switch, isolation, retention, clock channel or device channel
// request of a new transition begins later than the cycle after thermtrip_o rises.
// - A domain whose own pins (switches, segments, isolation, retention strobes, clock channels and
//   device slots, its bridges left out) are not settled in the cycle of the rise or the next one,
//   or whose own requests change in one of them, has a transition in progress: its requests may
//   change until its pins, bridges included, settle again (the transition, its rollback
//   included, has completed). Any later change of its requests, and any change of the requests of
//   a domain not in progress at the trip, is a new transition and fails.
// - A bridge handshake open at the trip belongs to a transition of a domain the bridge joins; it
//   makes no domain in progress by itself when one of those domains is in progress by its own
//   pins. Only when none is, the handshake is the first or last part of a transition whose own
//   pins show nothing (a chain that starts with a bridge slot: a domain with no external slot
//   present), and the domains it joins that have no external slot present count as in progress.
//   A bridge request may change while a domain the bridge joins has its transition in progress.
// - A clock with idle auto-gating is watched too: while its domain is not in progress and its
//   own pins show ON, its QREQn may fall only after QACTIVE has been low at the pin for the
//   clock's hysteresis (idle gating) and rise only with QACTIVE or QDENY high at the pin in the
//   last ACT_WIN cycles (the return from idle gating, a denied idle stop); in any other mode
//   it must not change at all. A domain stop request with QACTIVE low for the hysteresis cannot
//   be told from idle gating at the pins.
// Sampled once per aon_clk cycle, 1 ns after the rising edge, by the unit checker.
class arp_pdt_freeze;
  localparam logic [3:0] TUP_ON = 4'b0101;
  localparam logic [3:0] PS_ON = 4'h8;
  // Cycles after QACTIVE or QDENY was last high in which QREQn may rise: the gate opens through
  // the output clock domain first, a few of its periods at the slowest ratio
  localparam int unsigned ACT_WIN = 200;

  virtual arp_pmu_intf vif;
  arp_pin_monitor mon;  // slot types and auto-gating flags of the current configuration
  longint t_trip;  // cycle thermtrip_o was first seen high (-1: not yet)
  bit inflight[NUM_PD];  // transition in progress at the trip, not yet settled
  bit at_trip[NUM_PD];  // a transition was in progress at the trip
  bit by_bridge[NUM_PD];  // counted in progress only for a bridge handshake (no external slot)
  longint t_settled[NUM_PD];  // cycle that transition settled at the pins (-1: not yet)
  string req_q[NUM_PD];  // requests of the previous cycle
  logic [NUM_BRIDGE-1:0] brg_q;
  bit brg_moved[NUM_BRIDGE];  // bridge open or its request changed in the trip cycles
  logic [NUM_CLK-1:0] cqreqn_q;  // clock QREQn of the previous cycle
  int unsigned act_low[NUM_CLK];  // consecutive cycles of QACTIVE low at the pin
  longint t_act_hi[NUM_CLK];  // last cycle with QACTIVE or QDENY high at the pin
  int unsigned n_errors;
  int unsigned n_checked;  // cycles checked after the trip
  int unsigned n_idle_moves;  // QREQn changes of idle-gated clocks accepted after the trip
  bit reported[NUM_PD];

  function new(virtual arp_pmu_intf vif, arp_pin_monitor mon);
    this.vif = vif;
    this.mon = mon;
    reset();
  endfunction

  function void reset();
    t_trip       = -1;
    n_errors     = 0;
    n_checked    = 0;
    n_idle_moves = 0;
    brg_q        = '0;
    cqreqn_q     = '0;
    for (int b = 0; b < NUM_BRIDGE; b++) brg_moved[b] = 1'b0;
    for (int c = 0; c < NUM_CLK; c++) begin
      act_low[c]  = 0;
      t_act_hi[c] = -1000;
    end
    for (int d = 0; d < NUM_PD; d++) begin
      inflight[d]  = 1'b0;
      at_trip[d]   = 1'b0;
      by_bridge[d] = 1'b0;
      t_settled[d] = -1;
      req_q[d]     = "";
      reported[d]  = 1'b0;
    end
  endfunction

  function void fail(string msg);
    n_errors++;
    $error("PDT FREEZE: %s", msg);
  endfunction

  // The request outputs of domain d as text: switch controls and segment enables, isolation,
  // retention save and restore, QREQn of its clocks without idle auto-gating (the others are
  // watched by idle_gating_ok), and per present device slot PREQ and PSTATE (P-Channel) or QREQn
  // (Q-Channel)
  function string req_pins(int unsigned d);
    string s;
    s = $sformatf(
        "switch %b%b%b%b seg %b/%b iso %b save %b restore %b clk",
        vif.lgcpwrn[d],
        vif.lgcretn[d],
        vif.rampwrn[d],
        vif.ramretn[d],
        vif.lgc_seg_en[d],
        vif.ram_seg_en[d],
        vif.iso_en[d],
        vif.ret_save[d],
        vif.ret_restore[d]
    );
    foreach (mon.dom_clks[d][i]) begin
      int unsigned c;
      c = mon.dom_clks[d][i];
      if (!mon.autogate(c)) s = {s, $sformatf(" %0d:%b", c, vif.clk_qreqn[c])};
    end
    s = {s, " dev"};
    for (int sl = 0; sl < NUM_SLOT; sl++) begin
      case (mon.slot_type(
          d, sl
      ))
        2'd1:    s = {s, $sformatf(" P%0d:%b/%h", sl, vif.dev_preq[d][sl], vif.dev_pstate[d][sl])};
        2'd2:    s = {s, $sformatf(" Q%0d:%b", sl, vif.dev_qreqn[d][sl])};
        default: ;
      endcase
    end
    return s;
  endfunction

  function bit pins_on(int unsigned d);
    return {vif.lgcpwrn[d], vif.lgcretn[d], vif.rampwrn[d], vif.ramretn[d]} === TUP_ON;
  endfunction

  // Domain d has an external device slot present (P-Channel or Q-Channel)
  function bit has_slot(int unsigned d);
    for (int sl = 0; sl < NUM_SLOT; sl++) if (mon.slot_type(d, sl) inside {2'd1, 2'd2}) return 1'b1;
    return 1'b0;
  endfunction

  // The own pins of domain d are settled in a mode: ON (powered, isolation off, clocks without
  // idle auto-gating in RUN, every device exited) or OFF, MEM_RET or FULL_RET (segments settled,
  // no retention strobe, every clock stopped, every device quiescent), with no handshake of its
  // own open. Its bridges are left out.
  function bit own_settled(int unsigned d);
    logic [3:0] tup;
    bit         on;
    tup = {vif.lgcpwrn[d], vif.lgcretn[d], vif.rampwrn[d], vif.ramretn[d]};
    on  = (tup === TUP_ON);
    if (vif.lgc_seg_en[d] !== vif.lgc_seg_ack[d] || vif.ram_seg_en[d] !== vif.ram_seg_ack[d])
      return 1'b0;
    if (vif.ret_save[d] !== 1'b0 || vif.ret_restore[d] !== 1'b0) return 1'b0;
    if (on) begin
      if (!(&vif.lgc_seg_en[d]) || !(&vif.ram_seg_en[d]) || vif.iso_en[d] !== 1'b0) return 1'b0;
    end else if (!(tup inside {4'b1010, 4'b1110, 4'b1111})) begin
      return 1'b0;
    end
    foreach (mon.dom_clks[d][i]) begin
      int unsigned c;
      c = mon.dom_clks[d][i];
      // An ON domain's idle auto-gated clock may be gated or in an idle handshake
      if (on && mon.autogate(c)) continue;
      if (on && !(vif.clk_qreqn[c] === 1'b1 && vif.clk_qacceptn[c] === 1'b1)) return 1'b0;
      if (!on && !(vif.clk_qreqn[c] === 1'b0 && vif.clk_qacceptn[c] === 1'b0)) return 1'b0;
    end
    for (int sl = 0; sl < NUM_SLOT; sl++) begin
      case (mon.slot_type(
          d, sl
      ))
        2'd1: begin
          if (vif.dev_preq[d][sl] !== 1'b0 || vif.dev_paccept[d][sl] !== 1'b0 ||
              vif.dev_pdeny[d][sl] !== 1'b0)
            return 1'b0;
          if (on && vif.dev_pstate[d][sl] !== PS_ON) return 1'b0;
        end
        2'd2: begin
          if (on && !(vif.dev_qreqn[d][sl] === 1'b1 && vif.dev_qacceptn[d][sl] === 1'b1 &&
                      vif.dev_qdeny[d][sl] === 1'b0))
            return 1'b0;
          if (!on && !(vif.dev_qreqn[d][sl] === 1'b0 && vif.dev_qacceptn[d][sl] === 1'b0))
            return 1'b0;
        end
        default: ;
      endcase
    end
    return 1'b1;
  endfunction

  // Bridge b has no handshake open
  function bit brg_quiet(int unsigned b);
    return vif.brg_qreqn[b] === vif.brg_qacceptn[b] && vif.brg_qdeny[b] === 1'b0;
  endfunction

  // The bridges of domain d are settled: no handshake open, and in RUN when d and every domain
  // the bridge joins are powered ON
  function bit brg_settled(int unsigned d);
    foreach (mon.dom_brgs[d][i]) begin
      int unsigned b;
      bit          all_on;
      b      = mon.dom_brgs[d][i];
      all_on = 1'b1;
      for (int e = 0; e < NUM_PD; e++) if (bridge_pd(b) [e] && !pins_on(e)) all_on = 1'b0;
      if (!brg_quiet(b)) return 1'b0;
      if (pins_on(d) && all_on && vif.brg_qreqn[b] !== 1'b1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The pins of domain d are settled, its bridges included
  function bit settled(int unsigned d);
    return own_settled(d) && brg_settled(d);
  endfunction

  // A QREQn change of idle auto-gated clock c of a domain with no transition in progress: only
  // idle gating in ON (see the header); anything else fails
  function bit idle_gating_ok(int unsigned c, bit rise, longint t, output string why);
    int unsigned hyst;
    hyst = mon.regs.get_rw(mon.regs.clk_addr(c, CLK_CFG)) [23:16];
    if (!pins_on(clk_pd(c))) begin
      why = "its domain is not ON";
      return 1'b0;
    end
    if (!rise && act_low[c] < hyst) begin
      why = $sformatf("QACTIVE low for %0d cycles only, hysteresis %0d", act_low[c], hyst);
      return 1'b0;
    end
    if (rise && t - t_act_hi[c] > ACT_WIN) begin
      why = "neither QACTIVE nor QDENY high in the last cycles";
      return 1'b0;
    end
    why = "";
    return 1'b1;
  endfunction

  function void sample (longint t);
    string cur[NUM_PD];
    for (int d = 0; d < NUM_PD; d++) cur[d] = req_pins(d);
    // QACTIVE history of every clock, this cycle's pins included
    for (int c = 0; c < NUM_CLK; c++) begin
      if (vif.clk_qactive[c] === 1'b1) act_low[c] = 0;
      else if (act_low[c] < 1000) act_low[c]++;
      if (vif.clk_qactive[c] === 1'b1 || vif.clk_qdeny[c] === 1'b1) t_act_hi[c] = t;
    end
    if (t_trip < 0 && vif.thermtrip === 1'b1) t_trip = t;
    if (t_trip >= 0 && t <= t_trip + 1) begin
      // The cycle of the rise and the next: a transition may still begin; one that has begun or
      // has not settled is in progress (by the domain's own pins, then by its bridges)
      for (int d = 0; d < NUM_PD; d++) begin
        if (!own_settled(d) || cur[d] != req_q[d]) begin
          inflight[d] = 1'b1;
          at_trip[d]  = 1'b1;
        end
        foreach (mon.dom_clks[d][i]) begin
          int unsigned c;
          c = mon.dom_clks[d][i];
          if (mon.autogate(c) && !pins_on(d) && vif.clk_qreqn[c] !== cqreqn_q[c]) begin
            inflight[d] = 1'b1;
            at_trip[d]  = 1'b1;
          end
        end
      end
      for (int b = 0; b < NUM_BRIDGE; b++) begin
        if (!brg_quiet(b) || vif.brg_qreqn[b] !== brg_q[b]) brg_moved[b] = 1'b1;
      end
      if (t == t_trip + 1) begin
        for (int b = 0; b < NUM_BRIDGE; b++) begin
          bit owned;
          if (!brg_moved[b]) continue;
          owned = 1'b0;
          for (int d = 0; d < NUM_PD; d++) if (bridge_pd(b) [d] && at_trip[d]) owned = 1'b1;
          if (owned) continue;
          for (int d = 0; d < NUM_PD; d++) begin
            if (!bridge_pd(b) [d] || has_slot(d)) continue;
            inflight[d]  = 1'b1;
            at_trip[d]   = 1'b1;
            by_bridge[d] = 1'b1;
          end
        end
      end
    end else if (t_trip >= 0) begin
      bit busy[NUM_PD];  // in progress at the start of this cycle
      n_checked++;
      for (int d = 0; d < NUM_PD; d++) begin
        busy[d] = inflight[d];
        if (inflight[d]) begin
          if (settled(d)) begin
            inflight[d]  = 1'b0;
            t_settled[d] = t;
          end
        end else if (cur[d] != req_q[d]) begin
          if (!reported[d]) begin
            fail($sformatf(
                 "PD%0d: a request of a new transition %0d cycles after thermtrip_o rose: %s -> %s",
                 d,
                 t - t_trip,
                 req_q[d],
                 cur[d]
                 ));
          end else begin
            n_errors++;
          end
          reported[d] = 1'b1;
        end
      end
      // Idle auto-gated clocks of the domains with no transition in progress
      for (int c = 0; c < NUM_CLK; c++) begin
        string why;
        bit    rise;
        if (!mon.autogate(c) || busy[clk_pd(c)] || vif.clk_qreqn[c] === cqreqn_q[c]) continue;
        rise = vif.clk_qreqn[c] === 1'b1;
        if (idle_gating_ok(c, rise, t, why)) begin
          n_idle_moves++;
        end else begin
          fail($sformatf(
               "PD%0d: idle auto-gated clock %0d QREQn %b -> %b %0d cycles after %s: %s",
               clk_pd(
                   c
               ),
               c,
               cqreqn_q[c],
               vif.clk_qreqn[c],
               t - t_trip,
               "thermtrip_o rose, not idle gating",
               why
               ));
        end
      end
      for (int b = 0; b < NUM_BRIDGE; b++) begin
        bit ok;
        if (vif.brg_qreqn[b] === brg_q[b]) continue;
        ok = 1'b0;
        for (int d = 0; d < NUM_PD; d++) if (bridge_pd(b) [d] && busy[d]) ok = 1'b1;
        if (!ok) begin
          fail($sformatf(
               "bridge %0d: QREQn %b -> %b %0d cycles after thermtrip_o rose, %s",
               b,
               brg_q[b],
               vif.brg_qreqn[b],
               t - t_trip,
               "with no transition of its domains in progress since the trip"
               ));
        end
      end
    end
    foreach (cur[d]) req_q[d] = cur[d];
    brg_q    = vif.brg_qreqn;
    cqreqn_q = vif.clk_qreqn;
  endfunction

  // Domains with a transition in progress at the trip, as text (for the log)
  function string at_trip_text();
    string s;
    s = "";
    for (int d = 0; d < NUM_PD; d++) begin
      string how;
      how = by_bridge[d] ? ", by its bridge" : "";
      if (at_trip[d]) s = {s, $sformatf(" PD%0d(settled %0d%s)", d, t_settled[d], how)};
    end
    return (s == "") ? " none" : s;
  endfunction
endclass
