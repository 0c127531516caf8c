// Scoreboard: compares what the pins show with the specification and the reference model.
// Every aon_clk cycle it checks the ordering invariants of the power sequences (quiescence before
// clock stop, clocks stopped before isolation, save, reset and steps; steps only under isolation
// and reset; clocks open before restore and reset release; isolation off after reset release;
// devices exit last), segment order and the inrush budget at the pins, bridges quiesced before
// either domain leaves ON, the dependency rule, and that the outputs of the units not yet built
// stay at reset. For every closed transition record it checks the step list, save and restore
// strobes, device entry, deny and back-out order, and hands the record to the model.
class arp_scoreboard;

  localparam logic [3:0] TUP_ON = 4'b0101;

  arp_ref_model model;
  arp_coverage cov;
  int unsigned n_errors;
  int unsigned n_records;
  int unsigned max_errors_print;
  // Controls set by tests
  bit sys_rst_active;  // a system or power-on reset is in progress
  bit fault_expect[NUM_PD];  // a fault is provoked on this domain
  bit fault_clr_pend[NUM_PD];  // next record of the domain is the fault clear
  longint rec_timeout;  // cycles a record may stay open
  bit dep_inflight[NUM_PD];  // a dependency row write of this child is open
  bit dep_hold[NUM_PD][NUM_PD];  // [child][parent] grandfathered
  // Previous-cycle state for the clock checks
  bit must_stop_prev[NUM_PD];
  // A retention save was followed by the reset assertion: the logic's state is in the retention
  // flops only, so the reset may be released only after a restore (cleared by the restore, or
  // when the domain settles where its logic is not retained)
  bit restore_owed[NUM_PD];
  // A software reset (RST_CFG [8]) holds this reset domain, or its release has not yet reached
  // the pin: the sequencer's reset order does not apply to its edges (exempt from the register
  // write of the assertion until the release edge at the pin, or the release latency's end)
  bit sw_exempt[NUM_RST];
  // Statistics for the log
  int unsigned n_deny_records;
  int unsigned n_abort_records;  // records back at ON that may be aborted transitions
  int unsigned max_charging;
  bit trace;  // +SB_TRACE: print every closed record
  // The PLL, regulator, sensor and thermal-trip outputs stay at their reset values (while the
  // PLL manager, DVFS controller and thermal manager are not wired in)
  bit chk_unbuilt_outputs;
  // Thermal trip (specification: thermal manager, emergency sequence, after the trip): monitor
  // cycle thermtrip_o was first seen high, -1 before
  longint trip_t;
  // A record from below ON that closed at ON is a pair to ON, or a pair through ON denied in its
  // down half where the pins do not show the deny (idle auto-gated clocks): the mode pair is
  // counted once the model's states decide it. From mode of the undecided record (-1: none) and
  // the states in which it was a pair to ON.
  int pair_pend[NUM_PD];
  arp_dom_hyp pair_done_states[NUM_PD][$];

  function new(arp_ref_model model, arp_coverage cov);
    this.model          = model;
    this.cov            = cov;
    n_errors            = 0;
    n_records           = 0;
    max_errors_print    = 200;
    rec_timeout         = 20000;
    trace               = $test$plusargs("SB_TRACE");
    chk_unbuilt_outputs = 1'b0;
    reset();
  endfunction

  function void reset();
    sys_rst_active = 1'b0;
    trip_t         = -1;
    for (int d = 0; d < NUM_PD; d++) begin
      fault_expect[d]   = 1'b0;
      fault_clr_pend[d] = 1'b0;
      dep_inflight[d]   = 1'b0;
      must_stop_prev[d] = 1'b1;
      restore_owed[d]   = 1'b0;
      for (int p = 0; p < NUM_PD; p++) dep_hold[d][p] = 1'b0;
      pair_pend[d] = -1;
      pair_done_states[d].delete();
    end
    foreach (sw_exempt[r]) sw_exempt[r] = 1'b0;
    n_deny_records  = 0;
    n_abort_records = 0;
    max_charging    = 0;
  endfunction

  int unsigned msg_count[string];

  // Every failure counts; an identical message is printed at most three times.
  function void fail(string msg);
    n_errors++;
    if (!msg_count.exists(msg)) msg_count[msg] = 0;
    msg_count[msg]++;
    if (n_errors <= max_errors_print && msg_count[msg] <= 3) $error("SCOREBOARD: %s", msg);
  endfunction

  // ---- Expected step tuples (from the specification's step table) ---------------------------
  // Step names as strings: <LGC|RAM>_<from>_<to> or <LGC|RAM>_<ON|OFF>; the switch state after the
  // step: ON {pwrn 0, retn 1}, ONRET {0, 0}, RET {1, 0}, OFF {1, 1}.
  static function logic [3:0] apply_step(logic [3:0] tup, string step);
    bit          ram;
    string       st;
    logic  [1:0] v;
    int          u;
    ram = (step.substr(0, 2) == "RAM");
    u   = -1;
    for (int i = step.len() - 1; i >= 0; i--) begin
      if (step[i] == "_") begin
        u = i;
        break;
      end
    end
    st = step.substr(u + 1, step.len() - 1);
    case (st)
      "ON":    v = 2'b01;
      "ONRET": v = 2'b00;
      "RET":   v = 2'b10;
      default: v = 2'b11;
    endcase
    if (ram) tup[1:0] = v;
    else tup[3:2] = v;
    return tup;
  endfunction

  static function void step_names(int from_m, int to_m, ref string s[$]);
    s.delete();
    case ({
      from_m[1:0], to_m[1:0]
    })
      {2'd0, 2'd3} : s = '{"LGC_ON", "RAM_ON"};
      {2'd2, 2'd3} : s = '{"LGC_RET_ONRET", "LGC_ONRET_ON", "RAM_RET_ONRET", "RAM_ONRET_ON"};
      {2'd1, 2'd3} : s = '{"LGC_ON", "RAM_RET_ONRET", "RAM_ONRET_ON"};
      {2'd3, 2'd0} : s = '{"RAM_OFF", "LGC_OFF"};
      {2'd3, 2'd2} : s = '{"RAM_ON_ONRET", "RAM_ONRET_RET", "LGC_ON_ONRET", "LGC_ONRET_RET"};
      {2'd3, 2'd1} : s = '{"RAM_ON_ONRET", "RAM_ONRET_RET", "LGC_OFF"};
      {2'd2, 2'd1} : s = '{"LGC_OFF"};
      {2'd2, 2'd0} : s = '{"RAM_OFF", "LGC_OFF"};
      {2'd1, 2'd0} : s = '{"RAM_OFF"};
      default:       ;
    endcase
  endfunction

  static function logic [3:0] mode_tuple(int m);
    case (m)
      3:       return 4'b0101;
      2:       return 4'b1010;
      1:       return 4'b1110;
      default: return 4'b1111;
    endcase
  endfunction

  static function bit via_on(int from_m, int to_m);
    return (from_m == 0 && to_m == 1) || (from_m == 0 && to_m == 2) || (from_m == 1 && to_m == 2);
  endfunction

  // Expected control tuples after each step of a transition (pairs through ON included).
  static function void expected_tuples(int from_m, int to_m, ref logic [3:0] q[$]);
    string       s   [$];
    logic  [3:0] tup;
    q.delete();
    tup = mode_tuple(from_m);
    if (via_on(from_m, to_m)) begin
      step_names(from_m, 3, s);
      foreach (s[i]) begin
        tup = apply_step(tup, s[i]);
        q.push_back(tup);
      end
      step_names(3, to_m, s);
    end else begin
      step_names(from_m, to_m, s);
    end
    foreach (s[i]) begin
      tup = apply_step(tup, s[i]);
      q.push_back(tup);
    end
  endfunction

  // ---- Per-cycle invariants -----------------------------------------------------------------
  function void check_cycle(arp_pin_monitor m);
    int unsigned              charging;
    int unsigned              budget;
    bit                       fits;
    bit          [NUM_PD-1:0] open_on;
    if (chk_unbuilt_outputs && (m.vif.pll_en !== '0 || m.vif.pll_cfg !== '0 ||
                                m.vif.vreg_req !== '0 || m.vif.vreg_code !== '0 ||
                                m.vif.ts_req !== '0 || m.vif.thermtrip !== 1'b0)) begin
      fail("PLL, regulator, sensor or thermal-trip output left its reset value");
    end
    // The thermal trip: two cycles later (a transition may still begin in the cycle after the
    // rise) the model freezes every domain
    if (trip_t < 0 && m.vif.thermtrip === 1'b1) trip_t = m.t;
    if (trip_t >= 0 && m.t == trip_t + 2) model.freeze(trip_t);
    for (int d = 0; d < NUM_PD; d++) if (pair_pend[d] >= 0) pair_resolve(d, 1'b0);
    // The model completes requests for the settled mode of idle domains
    model.now = m.t;
    model.tick();
    sw_reset_track(m);
    charging = 0;
    budget   = m.budget;
    fits     = 1'b1;
    for (int d = 0; d < NUM_PD; d++) begin
      logic [31:0] w;
      w = {16'd0, 8'(m.w_ram[d]), 8'(m.w_lgc[d])};
      if (w[7:0] > budget || w[15:8] > budget) fits = 1'b0;
      for (int k = 0; k < NUM_LGC_SEG; k++)
      if (m.c_lgc_en[d][k] && !m.c_lgc_ack[d][k]) charging += w[7:0];
      for (int k = 0; k < NUM_RAM_SEG; k++)
      if (m.c_ram_en[d][k] && !m.c_ram_ack[d][k]) charging += w[15:8];
      check_domain(m, d);
    end
    if (charging > max_charging) max_charging = charging;
    if (fits && charging > budget) begin
      fail($sformatf(
           "inrush: segments charging at the pins weigh %0d, above the budget %0d", charging, budget
           ));
    end
    cov.sample_inrush(charging, budget);
    // Bridges: a bridge runs only while every domain it joins is powered ON, out of isolation
    // and with its gates open. A bridge slot exits with its domain's device exit, which the
    // specification runs in parallel with the clock Q-Channel exit (the rule of the device
    // slots below), so a domain's clock Q-Channels need not have reached RUN yet.
    for (int b = 0; b < NUM_BRIDGE; b++) begin
      if (m.c_bqacc[b] && m.p_bqacc[b]) begin
        for (int d = 0; d < NUM_PD; d++) begin
          if (!bridge_pd(b) [d]) continue;
          if (m.c_tup[d] != TUP_ON || !m.segs_on(d) || m.c_iso[d] || !m.clk_running_ng(d)) begin
            fail($sformatf(
                 {
                   "bridge %0d is not quiescent while PD%0d is not ON with its gates ",
                   "open (iso %0b clocks toggling %0b)"
                 },
                 b,
                 d,
                 m.c_iso[d],
                 m.clk_running_ng(
                     d
                 )
                 ));
          end
        end
      end
    end
    // Dependency rule at the pins
    for (int c = 0; c < NUM_PD; c++) begin
      for (int p = 0; p < NUM_PD; p++) begin
        m.vif.dep_rule[c][p] = model.deps.parents[c][p] && !dep_hold[c][p] && !dep_inflight[c];
      end
    end
    for (int c = 0; c < NUM_PD; c++) begin
      if (dep_inflight[c] || !m.pin_needs_on(c)) continue;
      for (int p = 0; p < NUM_PD; p++) begin
        if (!model.deps.parents[c][p]) continue;
        if (dep_hold[c][p]) begin
          if (m.pin_on(p)) dep_hold[c][p] = 1'b0;
          continue;
        end
        if (!m.pin_on(p)) begin
          fail($sformatf(
               {
                 "dependency: PD%0d is ON or in a transition through ON ",
                 "while its parent PD%0d is not ON"
               },
               c,
               p
               ));
        end
      end
    end
    // Record watchdog
    for (int d = 0; d < NUM_PD; d++) begin
      if (m.rec[d] != null && !fault_expect[d] && m.t - m.rec[d].t_open > rec_timeout) begin
        fail($sformatf("PD%0d: transition open for %0d cycles (stuck)", d, rec_timeout));
        m.rec[d].t_open = m.t;
      end
    end
  endfunction

  // Software reset of a reset domain r (reset controller: held = system reset OR sw_assert OR
  // the sequencer's request). Exempt from the sequencer's order from the assertion's register
  // write on. After the release write, its edge at the pin must come once the write has executed
  // and within the release latency (the model's rst_rel_due), with the power domain powered ON
  // (else the sequencer holds r and the edge is not the software release's). If the domain is ON
  // and settled at the pins and no edge came in that time, nothing else holds r: the release is
  // late. Once the edge has come, or the latency has passed, the order checks apply again.
  function void sw_reset_track(arp_pin_monitor m);
    if (sys_rst_active) return;
    for (int unsigned r = 0; r < NUM_RST; r++) begin
      int unsigned d;
      longint      due;
      longint      lo;
      d = rst_pd(r);
      if (m.rst_sw[r]) begin
        sw_exempt[r] = 1'b1;
        continue;
      end
      if (!sw_exempt[r]) continue;
      due = model.reads.rst_rel_due(r, 1'b0);
      lo  = (model.reads.rst_rel_cmd[r] >= 0) ? model.cmd_lo(model.reads.rst_rel_cmd[r]) : -1;
      if (m.c_rst[r] && !m.p_rst[r]) begin
        if (m.t < lo) begin
          fail($sformatf("reset domain %0d released at the pin before its release write executed", r
               ));
        end
        if (!(m.c_tup[d] == TUP_ON && m.segs_on(d))) begin
          fail($sformatf(
               "PD%0d: reset domain %0d released by software while the domain is not powered ON",
               d,
               r
               ));
        end
        // Exempt through this cycle (the release edge itself)
        continue;
      end
      if (m.p_rst[r] && !m.c_rst[r]) continue;
      if (m.p_rst[r] && m.c_rst[r] && due >= 0) begin
        // Released at the pin in an earlier cycle of the exemption
        sw_exempt[r] = 1'b0;
        continue;
      end
      if (due >= 0 && due < arp_ref_cmd_arrival::INF && m.t > due) begin
        if (m.rec[d] == null && m.settled[d] == 3 && !m.c_rst[r]) begin
          fail($sformatf(
               {
                 "PD%0d: reset domain %0d not released at the pin %0d cycles after its software ",
                 "release could execute (domain ON, the release latency's bound)"
               },
               d,
               r,
               m.t - lo
               ));
        end
        sw_exempt[r] = 1'b0;
      end
    end
  endfunction

  function void check_domain(arp_pin_monitor m, int unsigned d);
    bit step_ev;
    bit must_stop;
    bit fx;
    bit reopen;  // the undo of a cancelled down leg reopens the domain's clocks in this cycle
    fx = fault_expect[d];
    reopen = m.rec[d] != null && m.rec[d].t_clk_open == m.t && m.rec[d].tuples.size() == 0;
    step_ev = (m.c_tup[d] != m.p_tup[d]) || (m.c_lgc_en[d] != m.p_lgc_en[d]) ||
        (m.c_ram_en[d] != m.p_ram_en[d]);
    // Segment chains: in index order, pwrn with the first enable, off all together
    check_chain(d, 1'b0, m.c_lgc_en[d], m.p_lgc_en[d], m.c_lgc_ack[d], m.c_tup[d][3], fx);
    check_chain(d, 1'b1, m.c_ram_en[d], m.p_ram_en[d], m.c_ram_ack[d], m.c_tup[d][1], fx);
    if (fx) begin
      must_stop_prev[d] = 1'b1;
      return;
    end
    // A down leg whose clocks ran again after isolation on (an undo's reopening, at the pins)
    // must not switch
    if (step_ev && m.rec[d] != null && m.rec[d].from_mode == 3 && m.rec[d].tuples.size() == 1 &&
        m.rec[d].t_first_step == m.t && m.rec[d].t_clk_open >= 0) begin
      fail($sformatf(
           "PD%0d: switch step after the domain's clocks ran again (cycle %0d)",
           d,
           m.rec[d].t_clk_open
           ));
    end
    if (step_ev && !(m.c_iso[d] && m.rst_all_low(
            d
        ) && m.clk_stopped(
            d
        ) && m.dev_quiesced(
            d
        ) && !m.c_save[d] && !m.c_rest[d])) begin
      fail($sformatf(
           {
             "PD%0d: switch step without isolation on, reset asserted, clocks stopped and devices ",
             "quiesced (iso %0b rst_low %0b clk_stopped %0b dev_q %0b save %0b restore %0b)"
           },
           d,
           m.c_iso[d],
           m.rst_all_low(
               d
           ),
           m.clk_stopped(
               d
           ),
           m.dev_quiesced(
               d
           ),
           m.c_save[d],
           m.c_rest[d]
           ));
    end
    if (m.c_save[d] && !(m.c_iso[d] && m.clk_stopped(
            d
        ) && m.c_tup[d] == TUP_ON && m.segs_on(
            d
        ) && m.dev_quiesced(
            d
        ) && (m.rst_all_high(
            d
        ) || sys_rst_active))) begin
      fail($sformatf(
           "PD%0d: retention save outside isolation on, clocks stopped, powered, before reset", d));
    end
    if (m.c_rest[d] && !(m.c_iso[d] && m.c_tup[d] == TUP_ON && m.segs_on(
            d
        ) && m.clk_all_running(
            d
        ) && m.rst_all_low(
            d
        ))) begin
      fail($sformatf(
           {
             "PD%0d: retention restore outside isolation on, powered, clocks open, reset held ",
             "(iso %0b tuple %b resets low %0b stopped clocks:%s)"
           },
           d,
           m.c_iso[d],
           m.c_tup[d],
           m.rst_all_low(
               d
           ),
           m.clk_stopped_list(
               d
           )
           ));
    end
    // Retention restore owed (sequences: restore before the reset release, also in the undo of a
    // cancelled down leg): a save completed in this transition, then the reset assertion
    if (m.c_rest[d] && !m.p_rest[d]) restore_owed[d] = 1'b0;
    if (!sys_rst_active) begin
      foreach (m.dom_rsts[d][i]) begin
        int unsigned r;
        r = m.dom_rsts[d][i];
        if (sw_exempt[r]) continue;
        if (!m.c_rst[r] && m.p_rst[r] && m.rec[d] != null && m.rec[d].t_save_fall >= 0) begin
          restore_owed[d] = 1'b1;
        end
        if (m.c_rst[r] && !m.p_rst[r] && restore_owed[d]) begin
          fail($sformatf(
               "PD%0d: reset domain %0d released after a retention save and reset with no restore",
               d,
               r
               ));
        end
        if (!m.c_rst[r] && m.p_rst[r] && !(m.c_iso[d] && m.clk_stopped(
                d
            ) && !m.c_save[d] && m.dev_quiesced(
                d
            ))) begin
          fail($sformatf(
               "PD%0d: reset domain %0d asserted before isolation, clock stop, save or quiescence",
               d,
               r
               ));
        end
        // The undo of a cancelled down leg releases the reset as the way up does
        // (sequences, "Abort of a down leg and its undo")
        if (m.c_rst[r] && !m.p_rst[r] && !(m.c_tup[d] == TUP_ON && m.segs_on(
                d
            ) && m.c_iso[d] && !m.c_rest[d] && m.clk_all_running(
                d
            ))) begin
          fail($sformatf(
               {
                 "PD%0d: reset domain %0d released before power, clocks open and restore, ",
                 "or after isolation off (tuple %b segments on %0b iso %0b restore %0b ",
                 "stopped clocks:%s)"
               },
               d,
               r,
               m.c_tup[d],
               m.segs_on(
                   d
               ),
               m.c_iso[d],
               m.c_rest[d],
               m.clk_stopped_list(
                   d
               )
               ));
        end
      end
    end
    // Isolation off only with power, the reset released and the clocks running, on the way up
    // and in the undo of a cancelled down leg alike
    if (!m.c_iso[d] && m.p_iso[d] && !(m.c_tup[d] == TUP_ON && m.segs_on(
            d
        ) && m.rst_all_high(
            d
        ) && m.clk_all_running(
            d
        ))) begin
      fail($sformatf(
           {
             "PD%0d: isolation off before power, reset release and clocks running ",
             "(tuple %b resets released %0b stopped clocks:%s)"
           },
           d,
           m.c_tup[d],
           m.rst_all_high(
               d
           ),
           m.clk_stopped_list(
               d
           )
           ));
    end
    if (m.c_iso[d] && !m.p_iso[d] && !(m.clk_stopped(d) && m.dev_quiesced(d))) begin
      fail($sformatf("PD%0d: isolation on before its clocks stopped and devices quiesced", d));
    end
    // Device exit: gates open, reset released, isolation off (in parallel with the clock
    // Q-Channel exit, which need not have finished); in the transition in progress at the thermal
    // trip, the reset may instead be held by the thermal cause (trip_hold)
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (m.slot_exit_ev(
              d, s
          ) && !(!m.c_iso[d] && m.clk_running_ng(
              d
          ) && (m.rst_all_high(
              d
          ) || trip_hold(
              m, d
          )))) begin
        fail($sformatf(
             {
               "PD%0d: device slot %0d exit before isolation off, gates open and reset ",
               "released (iso %0b clocks toggling %0b resets released %0b)"
             },
             d,
             s,
             m.c_iso[d],
             m.clk_running_ng(
                 d
             ),
             m.rst_all_high(
                 d
             )
             ));
      end
    end
    foreach (m.dom_clks[d][i]) begin
      int unsigned c;
      c = m.dom_clks[d][i];
      if (!m.autogate(c) && !m.c_cqreqn[c] && m.p_cqreqn[c] && !m.dev_quiesced(d)) begin
        fail($sformatf("PD%0d: clock %0d stop requested while a device is not quiescent", d, c));
      end
      if (!m.autogate(c) && !m.c_cqreqn[c] && m.p_cqreqn[c]) begin
        foreach (m.dom_brgs[d][j]) begin
          if (m.c_bqacc[m.dom_brgs[d][j]]) begin
            fail($sformatf(
                 "PD%0d: clock %0d stop requested while bridge %0d is not quiescent",
                 d,
                 c,
                 m.dom_brgs[d][j]
                 ));
          end
        end
      end
      // QREQn rises only with the gate open: the generator opens the gate before the controller
      // raises QREQn, and the first edge through the gate follows within one period of the
      // clock, so a rise with no edge in the run window fails only if no edge comes within one
      // period plus one aon_clk cycle of it (the pin monitor's first-edge wait, in which the
      // clock counts as running in every check that reads its run state)
      if (m.c_first_late[c]) begin
        fail($sformatf(
             "clock %0d: %s while its gate is closed (no edge within %.1f ns of the rise)",
             c,
             m.first_rest[c] ? "retention restore raised" : "QREQn raised",
             m.first_edge_win(
                 c
             )
             ));
      end
      if (m.c_cqreqn[c] && m.c_cqacc[c] && m.p_cqreqn[c] && m.p_cqacc[c] && !m.c_run[c]) begin
        fail($sformatf("clock %0d: gated while its Q-Channel is in RUN (QREQn and QACCEPTn high)", c
             ));
      end
      // (the first edge of the undo of a cancelled down leg reopens its clocks: the pin
      // monitor's t_clk_open, with isolation on and no save)
      if (must_stop_prev[d] && m.vif.gclk_rise_t[c] > m.t_prev_rt && !reopen) begin
        fail($sformatf("PD%0d: clock %0d toggled while the domain's clocks must be stopped", d, c));
      end
    end
    // Clocks may run once the logic is powered (the up path opens them while the RAM steps run);
    // going down they stay stopped from isolation on until the record closes
    must_stop         = !m.lgc_on(d) || m.c_save[d] || m.down_phase[d];
    must_stop_prev[d] = must_stop;
  endfunction

  // The one case in which a device exit may come with the domain's reset asserted
  // (specification: thermal manager, emergency sequence, after the trip): the transition in
  // progress at the trip (its record open at the pins no later than the cycle after thermtrip_o
  // rose) completes while thermtrip_o is high and every reset domain is held by the thermal cause
  function bit trip_hold(arp_pin_monitor m, int unsigned d);
    return trip_t >= 0 && m.vif.thermtrip === 1'b1 && m.c_rst === '0 && m.rec[d] != null &&
        m.rec[d].t_open <= trip_t + 1;
  endfunction

  function void check_chain(int unsigned d, bit is_ram, logic [3:0] en, logic [3:0] pen,
                            logic [3:0] ack, logic pwrn, bit fx);
    int n;
    int rises;
    n     = is_ram ? NUM_RAM_SEG : NUM_LGC_SEG;
    rises = 0;
    if (pwrn !== ~en[0])
      fail($sformatf(
           "PD%0d: %s pwrn %0b with first segment enable %0b",
           d,
           is_ram ? "RAM" : "logic",
           pwrn,
           en[0]
           ));
    for (int k = 0; k < n; k++) begin
      if (k > 0 && en[k] && !en[k-1])
        fail($sformatf("PD%0d: %s segment %0d on before %0d", d, is_ram ? "RAM" : "logic", k, k - 1
             ));
      if (en[k] && !pen[k]) begin
        rises++;
        if (k > 0 && !ack[k-1]) begin
          fail($sformatf(
               "PD%0d: %s segment %0d enabled before segment %0d acknowledged",
               d,
               is_ram ? "RAM" : "logic",
               k,
               k - 1
               ));
        end
      end
      if (!en[k] && pen[k] && !fx) begin
        for (int j = 0; j < n; j++) begin
          if (en[j])
            fail($sformatf(
                 "PD%0d: %s chain not turned off in one cycle", d, is_ram ? "RAM" : "logic"));
        end
      end
    end
    if (rises > 1)
      fail($sformatf(
           "PD%0d: %0d %s segments enabled in one cycle", d, rises, is_ram ? "RAM" : "logic"));
  endfunction

  // ---- Closed records -----------------------------------------------------------------------
  function void record_closed(arp_pin_monitor m, arp_dom_record r);
    logic [       3:0] exp_t      [$];
    int                pres       [$];
    bit                seqm;
    bit   [NUM_PD-1:0] open_on;
    bit                fclr;
    bit                abort_cand;
    n_records++;
    abort_cand = 1'b0;
    if (trace) begin
      string x;
      x = "";
      foreach (r.entry_order[i]) x = {x, $sformatf(" e%0d@%0d", r.entry_order[i], r.entry_t[i])};
      foreach (r.backout_order[i]) begin
        x = {x, $sformatf(" x%0d@%0d", r.backout_order[i], r.backout_t[i])};
      end
      $display("%t RECORD %s |%s iso_on %0d rst %0d clk_open %0d rst_rel %0d iso_off %0d",
               $realtime, r.sprint(), x, r.t_iso_on, r.t_rst_assert, r.t_clk_open, r.t_rst_release,
               r.t_iso_off);
    end
    for (int d = 0; d < NUM_PD; d++) open_on[d] = m.pin_needs_on(d);
    // Settled where the logic is neither powered nor retained: no retained state to restore
    if (r.to_mode inside {0, 1}) restore_owed[r.d] = 1'b0;
    fclr = fault_clr_pend[r.d];
    seqm = model.regs.get_rw(model.regs.pd_addr(r.d, PD_CTRL)) [1];
    for (int s = 0; s < NUM_SLOT; s++)
    if (m.slot_type(r.d, s) inside {2'd1, 2'd2}) pres.push_back(s);
    if (pair_pend[r.d] >= 0) pair_resolve(r.d, 1'b1);
    if (fclr) begin
      fault_clr_pend[r.d] = 1'b0;
      fault_expect[r.d]   = 1'b0;
      model.observe(r, 1'b1);
      return;
    end
    // Back at ON with nothing switched: only a deny explains it. A clock with idle auto-gating
    // that denies during the domain's stop counts (its deny cannot be told from an idle one).
    // A transition that may have been cancelled before its point of no return (a cluster hold
    // or the abort enable at its start) may come back without a deny: every slot that entered
    // exits, nothing is switched, at most one save, and one restore exactly when the reset was
    // asserted after a completed save (sequences, "Abort of a down leg and its undo"), between
    // the assertion and the release; the model decides whether ABORTED explains it.
    if (r.to_mode == 3 && r.from_mode == 3 && r.tuples.size() == 0 && !r.denied) begin
      if (r.clk_deny) r.denied = 1'b1;
      else if (model.may_abort(r)) begin
        n_abort_records++;
        abort_cand = 1'b1;
        if (r.n_save > 1 || r.n_restore != ((r.n_save == 1 && r.t_save_fall >= 0 &&
                                             r.t_rst_assert >= r.t_save_fall) ? 1 : 0)) begin
          fail($sformatf(
               "%s: retention strobes in a cancelled transition (saves %0d restores %0d)",
               r.sprint(),
               r.n_save,
               r.n_restore
               ));
        end else if (r.n_restore == 1 && !(r.t_restore_rise > r.t_rst_assert &&
                                            r.t_rst_release > r.t_restore_fall)) begin
          fail($sformatf(
               "%s: cancelled transition's restore %0d..%0d not between reset %0d and release %0d",
               r.sprint(),
               r.t_restore_rise,
               r.t_restore_fall,
               r.t_rst_assert,
               r.t_rst_release
               ));
        end
        if (pres.size() > 0) begin
          check_entry_order(r, pres, seqm);
          check_exit_order(r, pres, seqm);
        end
      end else
        fail($sformatf("%s: returned to ON without a deny at any slot, bridge or clock", r.sprint()
             ));
    end
    if (abort_cand) begin
      // Checked above
    end else if (r.denied && r.to_mode == r.from_mode) begin
      n_deny_records++;
      check_denied(r, pres, seqm);
    end else if (r.denied && r.to_mode == 3 && r.from_mode != 3) begin
      // A pair through ON denied in its down half: the up half's steps, then back to ON
      n_deny_records++;
      expected_tuples(r.from_mode, 3, exp_t);
      if (exp_t != r.tuples) fail($sformatf("%s: steps of a denied pair through ON", r.sprint()));
      if (r.n_save != 0) fail($sformatf("%s: save strobe in a denied transition", r.sprint()));
    end else begin
      expected_tuples(r.from_mode, r.to_mode, exp_t);
      if (exp_t.size() == 0) begin
        fail($sformatf("%s: not a transition of the step table", r.sprint()));
      end else if (exp_t != r.tuples) begin
        string e;
        e = "";
        foreach (exp_t[i]) e = {e, $sformatf(" %b", exp_t[i])};
        fail($sformatf("%s: step tuples differ from the table:%s", r.sprint(), e));
      end
      if (r.n_save != ((r.to_mode == 2) ? 1 : 0)) begin
        fail($sformatf("%s: %0d retention save strobes", r.sprint(), r.n_save));
      end
      if (r.n_restore != ((r.from_mode == 2 && r.to_mode == 3) ? 1 : 0)) begin
        fail($sformatf("%s: %0d retention restore strobes", r.sprint(), r.n_restore));
      end
      if (r.from_mode == 3 && pres.size() > 0) check_entry_order(r, pres, seqm);
      if (r.to_mode == 3 && r.from_mode != 3 && pres.size() > 0) check_exit_order(r, pres, seqm);
      if (r.to_mode != 3) cov.sample_pair(r.d, r.from_mode, r.to_mode);
    end
    model.observe(r, 1'b0);
    if (r.to_mode == 3 && r.from_mode != 3) pair_to_on(r.d, r.from_mode);
  endfunction

  // A record from below ON closed at ON and the model has taken it: the states whose last result
  // is DONE took it as a pair to ON, those with DENIED as a pair through ON denied in its down
  // half. The pair is counted when every state says DONE, now or once reads and later records
  // have dropped the others.
  function void pair_to_on(int unsigned d, int from_mode);
    pair_done_states[d].delete();
    foreach (model.doms.hyp[d][j]) begin
      arp_dom_hyp h;
      h = model.doms.hyp[d][j];
      if (h.last_result == RESULT_DONE) pair_done_states[d].push_back(h);
    end
    pair_pend[d] = from_mode;
    pair_resolve(d, 1'b0);
  endfunction

  // Counts the undecided pair of domain d once every state of the model is one that took it as a
  // pair to ON; drops it once none is, or (last) when the domain's next record closes undecided.
  function void pair_resolve(int unsigned d, bit last);
    int n_done;
    n_done = 0;
    foreach (model.doms.hyp[d][j]) begin
      foreach (pair_done_states[d][i]) begin
        if (pair_done_states[d][i] == model.doms.hyp[d][j]) begin
          n_done++;
          break;
        end
      end
    end
    if (n_done == model.doms.hyp[d].size() && n_done > 0) begin
      cov.sample_pair(d, pair_pend[d], 3);
    end else if (n_done != 0 && !last) begin
      return;
    end else if (n_done != 0) begin
      cov.pair_undecided++;
    end
    pair_pend[d] = -1;
    pair_done_states[d].delete();
  endfunction

  function void check_entry_order(arp_dom_record r, int pres[$], bit seqm);
    if (r.entry_order.size() != pres.size()) begin
      fail($sformatf(
           "%s: %0d device entry requests for %0d slots",
           r.sprint(),
           r.entry_order.size(),
           pres.size()
           ));
      return;
    end
    if (seqm) begin
      foreach (pres[i]) begin
        if (r.entry_order[i] != pres[i] || (i > 0 && r.entry_t[i] <= r.entry_t[i-1])) begin
          fail($sformatf(
               "%s: sequencer mode entry not in chain order, one slot at a time", r.sprint()));
          return;
        end
      end
    end else begin
      foreach (r.entry_t[i]) begin
        if (r.entry_t[i] != r.entry_t[0]) begin
          fail($sformatf("%s: expander mode entry requests not in one cycle", r.sprint()));
          return;
        end
      end
    end
  endfunction

  function void check_exit_order(arp_dom_record r, int pres[$], bit seqm);
    if (r.backout_order.size() != pres.size()) begin
      fail($sformatf(
           "%s: %0d device exit requests for %0d slots",
           r.sprint(),
           r.backout_order.size(),
           pres.size()
           ));
      return;
    end
    if (seqm) begin
      foreach (pres[i]) begin
        int j;
        j = pres.size() - 1 - i;
        if (r.backout_order[i] != pres[j] || (i > 0 && r.backout_t[i] <= r.backout_t[i-1])) begin
          fail($sformatf("%s: sequencer mode exit not in reverse chain order", r.sprint()));
          return;
        end
      end
    end else begin
      foreach (r.backout_t[i]) begin
        if (r.backout_t[i] != r.backout_t[0]) begin
          fail($sformatf("%s: expander mode exit requests not in one cycle", r.sprint()));
          return;
        end
      end
    end
  endfunction

  function void check_denied(arp_dom_record r, int pres[$], bit seqm);
    int acc_exit[$];
    int pos;
    if (r.tuples.size() != 0 || r.n_save != 0 || r.t_iso_on >= 0) begin
      fail($sformatf("%s: denied request switched something (steps, save or isolation)", r.sprint()
           ));
    end
    foreach (r.accepted_slots[i]) begin
      int f[$];
      f = r.backout_order.find_first_index(x) with (x == r.accepted_slots[i]);
      if (f.size() == 0)
        fail($sformatf("%s: accepted slot %0d not backed out", r.sprint(), r.accepted_slots[i]));
    end
    pos = (r.deny_slots.size() > 0) ? r.deny_slots[0] : -1;
    if (seqm) begin
      // The walk stops at the denying slot; accepted slots back out in reverse order
      foreach (r.entry_order[i]) begin
        if (i >= pres.size() || r.entry_order[i] != pres[i]) begin
          fail($sformatf("%s: sequencer mode entry walk out of chain order", r.sprint()));
          break;
        end
      end
      if (pos >= 0 && pos < NUM_SLOT && r.entry_order.size() > 0 && r.entry_order[$] != pos) begin
        fail($sformatf("%s: sequencer mode walk went past the denying slot %0d", r.sprint(), pos));
      end
      foreach (r.backout_order[i]) begin
        int f[$];
        f = r.accepted_slots.find_first_index(x) with (x == r.backout_order[i]);
        if (f.size() > 0) acc_exit.push_back(r.backout_order[i]);
      end
      foreach (acc_exit[i]) begin
        if (acc_exit[i] != r.accepted_slots[r.accepted_slots.size()-1-i]) begin
          fail($sformatf("%s: sequencer mode back-out not in reverse order", r.sprint()));
          break;
        end
      end
    end
    cov.sample_deny(r.d, seqm, pos, r.accepted_slots.size());
  endfunction
endclass
