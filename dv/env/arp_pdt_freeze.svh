// Check at the pins of the thermal trip freeze (specification: thermal manager, emergency
// sequence, after the trip): no switch, isolation, retention, clock channel or device channel
// request of a new transition begins later than the cycle after thermtrip_o rises. A domain whose
// pins are not settled in the cycle of the rise or the next one, or whose requests change in one
// of them, has a transition in progress: its requests may change until its pins settle again
// (the transition, its rollback included, has completed); any later change of its requests, and
// any change of the requests of a domain settled at the trip, is a new transition and fails. A
// bridge request may change while a domain the bridge joins has its transition in progress.
// Clocks with idle auto-gating are left out (their Q-Channel follows idleness, not a transition).
// Sampled once per aon_clk cycle, 1 ns after the rising edge, by the unit checker.
class arp_pdt_freeze;
  localparam logic [3:0] TUP_ON = 4'b0101;
  localparam logic [3:0] PS_ON = 4'h8;

  virtual arp_pmu_intf vif;
  arp_pin_monitor mon;  // slot types and auto-gating flags of the current configuration
  longint t_trip;  // cycle thermtrip_o was first seen high (-1: not yet)
  bit inflight[NUM_PD];  // transition in progress at the trip, not yet settled
  bit at_trip[NUM_PD];  // a transition was in progress at the trip
  longint t_settled[NUM_PD];  // cycle that transition settled at the pins (-1: not yet)
  string req_q[NUM_PD];  // requests of the previous cycle
  logic [NUM_BRIDGE-1:0] brg_q;
  int unsigned n_errors;
  int unsigned n_checked;  // cycles checked after the trip
  bit reported[NUM_PD];

  function new(virtual arp_pmu_intf vif, arp_pin_monitor mon);
    this.vif = vif;
    this.mon = mon;
    reset();
  endfunction

  function void reset();
    t_trip    = -1;
    n_errors  = 0;
    n_checked = 0;
    brg_q     = '0;
    for (int d = 0; d < NUM_PD; d++) begin
      inflight[d]  = 1'b0;
      at_trip[d]   = 1'b0;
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
  // retention save and restore, QREQn of its clocks without idle auto-gating, and per present
  // device slot PREQ and PSTATE (P-Channel) or QREQn (Q-Channel)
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

  // The pins of domain d are settled in a mode: ON (powered, isolation off, clocks in RUN, every
  // device exited) or OFF, MEM_RET or FULL_RET (segments settled, no retention strobe, clocks
  // stopped, every device quiescent), with no handshake open, its bridges' included (a bridge
  // between domains that are all ON in RUN)
  function bit settled(int unsigned d);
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
      if (mon.autogate(c)) continue;
      if (on && !(vif.clk_qreqn[c] === 1'b1 && vif.clk_qacceptn[c] === 1'b1)) return 1'b0;
      if (!on && !(vif.clk_qreqn[c] === 1'b0 && vif.clk_qacceptn[c] === 1'b0)) return 1'b0;
    end
    // Bridges of the domain: in RUN when every domain the bridge joins is powered ON, else no
    // handshake open
    foreach (mon.dom_brgs[d][i]) begin
      int unsigned b;
      bit          all_on;
      b      = mon.dom_brgs[d][i];
      all_on = 1'b1;
      for (int e = 0; e < NUM_PD; e++) begin
        if (bridge_pd(
                b
            ) [e] && {vif.lgcpwrn[e], vif.lgcretn[e], vif.rampwrn[e], vif.ramretn[e]} !== TUP_ON)
          all_on = 1'b0;
      end
      if (vif.brg_qreqn[b] !== vif.brg_qacceptn[b] || vif.brg_qdeny[b] !== 1'b0) return 1'b0;
      if (on && all_on && vif.brg_qreqn[b] !== 1'b1) return 1'b0;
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

  function void sample (longint t);
    string cur[NUM_PD];
    for (int d = 0; d < NUM_PD; d++) cur[d] = req_pins(d);
    if (t_trip < 0 && vif.thermtrip === 1'b1) t_trip = t;
    if (t_trip >= 0 && t <= t_trip + 1) begin
      // The cycle of the rise and the next: a transition may still begin; one that has begun or
      // has not settled is in progress
      for (int d = 0; d < NUM_PD; d++) begin
        if (!settled(d) || cur[d] != req_q[d]) begin
          inflight[d] = 1'b1;
          at_trip[d]  = 1'b1;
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
    brg_q = vif.brg_qreqn;
  endfunction

  // Domains with a transition in progress at the trip, as text (for the log)
  function string at_trip_text();
    string s;
    s = "";
    for (int d = 0; d < NUM_PD; d++) begin
      if (at_trip[d]) s = {s, $sformatf(" PD%0d(settled %0d)", d, t_settled[d])};
    end
    return (s == "") ? " none" : s;
  endfunction
endclass
