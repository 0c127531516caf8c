// Pin monitor: samples every always-on pin once per aon_clk cycle (falling edge), keeps the
// current and previous values, derives per-domain state (control tuple, segment, device, clock
// and reset state) and builds one transition record per domain transition. It hands each cycle
// to the scoreboard's invariant checks and each closed record to the scoreboard.
class arp_pin_monitor;

  localparam logic [3:0] TUP_ON = 4'b0101;
  localparam logic [3:0] TUP_FULL_RET = 4'b1010;
  localparam logic [3:0] TUP_MEM_RET = 4'b1110;
  localparam logic [3:0] TUP_OFF = 4'b1111;

  virtual arp_pmu_intf vif;
  arp_reg_model regs;
  arp_scoreboard sb;
  longint t;  // aon_clk cycle
  realtime t_rt;
  realtime t_prev_rt;
  bit active;  // por released: sampling and checks on

  // Current (c_) and previous (p_) pin values
  logic [NUM_PD-1:0][NUM_SLOT-1:0] c_preq, p_preq, c_paccept, p_paccept, c_pdeny, p_pdeny;
  logic [NUM_PD-1:0][NUM_SLOT-1:0] c_qreqn, p_qreqn, c_qacc, p_qacc, c_qdeny, p_qdeny;
  logic [NUM_PD-1:0][NUM_SLOT-1:0][3:0] c_pstate, p_pstate;
  logic [NUM_BRIDGE-1:0] c_bqreqn, p_bqreqn, c_bqacc, p_bqacc, c_bqdeny, p_bqdeny;
  logic [NUM_PD-1:0][3:0] c_tup, p_tup;
  logic [NUM_PD-1:0][NUM_LGC_SEG-1:0] c_lgc_en, p_lgc_en, c_lgc_ack;
  logic [NUM_PD-1:0][NUM_RAM_SEG-1:0] c_ram_en, p_ram_en, c_ram_ack;
  logic [NUM_PD-1:0] c_iso, p_iso, c_save, p_save, c_rest, p_rest;
  logic [NUM_CLK-1:0] c_cqreqn, p_cqreqn, c_cqacc, p_cqacc, c_cqdeny, p_cqdeny, c_cqact;
  logic [NUM_RST-1:0] c_rst, p_rst;
  // Gated clock running: it has toggled within its run window, or it is in its first-edge wait
  logic [NUM_CLK-1:0] c_run;
  // First edge after a QREQn rise (specification: clock controller, exit: QREQn rises only while
  // the generator reports the gate open; the gate enable is registered on the divider output and
  // the first edge through the just opened gate follows one output period after it). A rise seen
  // with no edge in the run window opens a wait, due one period of the clock (clk_per_ps) plus one
  // aon_clk cycle (the sampling grain) after the rise; the first rising edge after the rise
  // closes it. While the wait is open the clock counts as running. c_first_wait: the wait is open
  // and not due; c_first_late: it fell due with no edge, in this cycle (the wait is then closed,
  // and the clock counts as stopped).
  logic [NUM_CLK-1:0] c_first_wait;
  logic [NUM_CLK-1:0] c_first_late;
  logic [NUM_CLK-1:0] first_rest;  // the open wait was opened by a restore strobe, not by QREQn
  realtime first_rise_t[NUM_CLK];
  realtime first_due_t[NUM_CLK];
  // P-Channel state last accepted by each slot (the monitor's own view); the cycle of the last
  // PSTATE change and of the last PREQ fall. A P-Channel request is seen when PREQ rises; it was
  // made in the cycle PSTATE was set for it, if that came after the previous handshake.
  logic [NUM_PD-1:0][NUM_SLOT-1:0][3:0] p_acc_state;
  longint p_pchg_t[NUM_PD][NUM_SLOT];
  longint p_fall_t[NUM_PD][NUM_SLOT];

  // Topology lists
  int unsigned dom_clks[NUM_PD][$];
  int unsigned dom_rsts[NUM_PD][$];
  int unsigned dom_brgs[NUM_PD][$];
  realtime run_win[NUM_CLK];
  int unsigned clk_per_ps[NUM_CLK];  // output period of the run window (the slowest setting known)

  // Per-domain transition tracking
  arp_dom_record rec[NUM_PD];
  int settled[NUM_PD];  // settled mode, -1 inside a transition
  arp_dom_record closed_q[$];  // every closed record, in order
  bit down_phase[NUM_PD];  // isolation rose on the way down from ON, until the record closes

  function new(virtual arp_pmu_intf vif, arp_reg_model regs);
    this.vif  = vif;
    this.regs = regs;
    for (int c = 0; c < NUM_CLK; c++) begin
      dom_clks[clk_pd(c)].push_back(c);
      set_clk_period(c, src_period_ps(0));
    end
    for (int r = 0; r < NUM_RST; r++) dom_rsts[rst_pd(r)].push_back(r);
    for (int b = 0; b < NUM_BRIDGE; b++) begin
      for (int d = 0; d < NUM_PD; d++) if (bridge_pd(b) [d]) dom_brgs[d].push_back(b);
    end
    reset();
  endfunction

  // Run window of a clock: two output periods plus one aon_clk cycle.
  function void set_clk_period(int unsigned c, int unsigned period_ps);
    run_win[c]    = (2.0 * period_ps + AON_PERIOD_PS) / 1000.0;
    clk_per_ps[c] = period_ps;
  endfunction

  // Longest wait for the first edge after a QREQn rise: one period plus one aon_clk cycle (ns).
  function realtime first_edge_win(int unsigned c);
    return (1.0 * clk_per_ps[c] + AON_PERIOD_PS) / 1000.0;
  endfunction

  function void reset();
    active = 1'b0;
    t      = 0;
    for (int d = 0; d < NUM_PD; d++) begin
      rec[d]        = null;
      settled[d]    = 0;
      down_phase[d] = 1'b0;
    end
    p_acc_state  = '0;
    c_first_wait = '0;
    c_first_late = '0;
    first_rest   = '0;
    foreach (p_pchg_t[d, s]) begin
      p_pchg_t[d][s] = -1;
      p_fall_t[d][s] = -1;
    end
  endfunction

  // Slot types and idle auto-gating enables, cached from the register model
  logic        [1:0] slot_t       [ NUM_PD] [NUM_SLOT];
  bit                ag           [NUM_CLK];
  int unsigned       w_lgc        [ NUM_PD];
  int unsigned       w_ram        [ NUM_PD];
  int unsigned       budget;
  bit                rst_sw       [NUM_RST];
  bit                seq_mode     [ NUM_PD];
  int unsigned       regs_version;

  function void refresh_cfg();
    logic [31:0] v;
    if (regs_version == regs.version && regs_version != 0) return;
    regs_version = regs.version;
    for (int d = 0; d < NUM_PD; d++) begin
      v = regs.get_rw(regs.pd_addr(d, PD_SLOT));
      for (int s = 0; s < NUM_SLOT; s++) slot_t[d][s] = v[2*s+:2];
    end
    for (int c = 0; c < NUM_CLK; c++) begin
      v     = regs.get_rw(regs.clk_addr(c, CLK_CFG));
      ag[c] = v[8];
    end
    for (int d = 0; d < NUM_PD; d++) begin
      v           = regs.get_rw(regs.pd_addr(d, PD_WEIGHT));
      w_lgc[d]    = v[7:0];
      w_ram[d]    = v[15:8];
      v           = regs.get_rw(regs.pd_addr(d, PD_CTRL));
      seq_mode[d] = v[1];
    end
    for (int r = 0; r < NUM_RST; r++) begin
      v         = regs.get_rw(regs.rst_addr(r));
      rst_sw[r] = v[8];
    end
    v      = regs.get_rw(REG_INRUSH_BUDGET);
    budget = v[9:0];
  endfunction

  function logic [1:0] slot_type(int unsigned d, int unsigned s);
    return slot_t[d][s];
  endfunction

  function bit autogate(int unsigned c);
    return ag[c];
  endfunction

  static function int tuple_mode(logic [3:0] tup);
    case (tup)
      TUP_ON:       return 3;
      TUP_FULL_RET: return 2;
      TUP_MEM_RET:  return 1;
      TUP_OFF:      return 0;
      default:      return -1;
    endcase
  endfunction

  function void sample ();
    t_prev_rt = t_rt;
    t_rt      = $realtime;
    p_preq    = c_preq;
    p_paccept = c_paccept;
    p_pdeny   = c_pdeny;
    p_qreqn   = c_qreqn;
    p_qacc    = c_qacc;
    p_qdeny   = c_qdeny;
    p_pstate  = c_pstate;
    p_bqreqn  = c_bqreqn;
    p_bqacc   = c_bqacc;
    p_bqdeny  = c_bqdeny;
    p_tup     = c_tup;
    p_lgc_en  = c_lgc_en;
    p_ram_en  = c_ram_en;
    p_iso     = c_iso;
    p_save    = c_save;
    p_rest    = c_rest;
    p_cqreqn  = c_cqreqn;
    p_cqacc   = c_cqacc;
    p_cqdeny  = c_cqdeny;
    p_rst     = c_rst;
    c_preq    = vif.dev_preq;
    c_paccept = vif.dev_paccept;
    c_pdeny   = vif.dev_pdeny;
    c_qreqn   = vif.dev_qreqn;
    c_qacc    = vif.dev_qacceptn;
    c_qdeny   = vif.dev_qdeny;
    c_pstate  = vif.dev_pstate;
    c_bqreqn  = vif.brg_qreqn;
    c_bqacc   = vif.brg_qacceptn;
    c_bqdeny  = vif.brg_qdeny;
    for (int d = 0; d < NUM_PD; d++) begin
      c_tup[d] = {vif.lgcpwrn[d], vif.lgcretn[d], vif.rampwrn[d], vif.ramretn[d]};
    end
    c_lgc_en  = vif.lgc_seg_en;
    c_ram_en  = vif.ram_seg_en;
    c_lgc_ack = vif.lgc_seg_ack;
    c_ram_ack = vif.ram_seg_ack;
    c_iso     = vif.iso_en;
    c_save    = vif.ret_save;
    c_rest    = vif.ret_restore;
    c_cqreqn  = vif.clk_qreqn;
    c_cqacc   = vif.clk_qacceptn;
    c_cqdeny  = vif.clk_qdeny;
    c_cqact   = vif.clk_qactive;
    c_rst     = vif.rst_n;
    for (int c = 0; c < NUM_CLK; c++) c_run[c] = (t_rt - vif.gclk_rise_t[c]) <= run_win[c];
    for (int c = 0; c < NUM_CLK; c++) begin
      c_first_late[c] = 1'b0;
      if (c_first_wait[c] && vif.gclk_rise_t[c] > first_rise_t[c]) c_first_wait[c] = 1'b0;
      if (c_first_wait[c] && t_rt > first_due_t[c]) begin
        c_first_wait[c] = 1'b0;
        c_first_late[c] = 1'b1;
      end
      if (c_cqreqn[c] === 1'b1 && p_cqreqn[c] !== 1'b1 && !c_run[c]) begin
        c_first_wait[c] = 1'b1;
        first_rest[c]   = 1'b0;
        first_rise_t[c] = t_rt;
        first_due_t[c]  = t_rt + first_edge_win(c);
      end
      // The retention restore strobe rises with the domain's gates open (sequences section:
      // clocks open before restore), which may be before the first edge through a just opened
      // gate, as at a QREQn rise: the same wait, opened by the strobe's rise
      if (c_rest[clk_pd(c)] && !p_rest[clk_pd(c)] && !c_run[c]) begin
        c_first_wait[c] = 1'b1;
        first_rest[c]   = 1'b1;
        first_rise_t[c] = t_rt;
        first_due_t[c]  = t_rt + first_edge_win(c);
      end
      if (c_first_wait[c]) c_run[c] = 1'b1;
    end
    for (int d = 0; d < NUM_PD; d++) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (c_paccept[d][s] === 1'b1 && p_paccept[d][s] !== 1'b1)
          p_acc_state[d][s] = c_pstate[d][s];
        if (c_pstate[d][s] != p_pstate[d][s]) p_pchg_t[d][s] = t;
        if (!c_preq[d][s] && p_preq[d][s]) p_fall_t[d][s] = t;
      end
    end
  endfunction

  // ---- Derived per-domain state -------------------------------------------------------------
  function bit segs_on(int unsigned d);
    return (&c_lgc_en[d]) && (&c_lgc_ack[d]) && (&c_ram_en[d]) && (&c_ram_ack[d]);
  endfunction

  // The logic is powered: lgcpwrn 0, lgcretn 1 and every logic segment enabled and acknowledged
  function bit lgc_on(int unsigned d);
    return c_tup[d][3:2] == TUP_ON[3:2] && (&c_lgc_en[d]) && (&c_lgc_ack[d]);
  endfunction

  function bit segs_settled(int unsigned d);
    return (c_lgc_en[d] == c_lgc_ack[d]) && (c_ram_en[d] == c_ram_ack[d]);
  endfunction

  function bit slot_quiesced(int unsigned d, int unsigned s);
    case (slot_type(
        d, s
    ))
      2'd1:
      return c_preq[d][s] == 1'b0 && c_paccept[d][s] == 1'b0 && c_pdeny[d][s] == 1'b0 &&
          p_acc_state[d][s] != 4'h8;
      2'd2: return c_qreqn[d][s] == 1'b0 && c_qacc[d][s] == 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  function bit slot_exited(int unsigned d, int unsigned s);
    case (slot_type(
        d, s
    ))
      2'd1:
      return c_preq[d][s] == 1'b0 && c_paccept[d][s] == 1'b0 && c_pdeny[d][s] == 1'b0 &&
          p_acc_state[d][s] == 4'h8 && c_pstate[d][s] == 4'h8;
      2'd2: return c_qreqn[d][s] == 1'b1 && c_qacc[d][s] == 1'b1 && c_qdeny[d][s] == 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  function bit dev_quiesced(int unsigned d);
    for (int s = 0; s < NUM_SLOT; s++) if (!slot_quiesced(d, s)) return 1'b0;
    return 1'b1;
  endfunction

  function bit dev_exited(int unsigned d);
    for (int s = 0; s < NUM_SLOT; s++) if (!slot_exited(d, s)) return 1'b0;
    return 1'b1;
  endfunction

  // Entry or exit request seen at a slot this cycle
  function bit slot_entry_ev(int unsigned d, int unsigned s);
    case (slot_type(
        d, s
    ))
      2'd1:    return c_preq[d][s] && !p_preq[d][s] && c_pstate[d][s] != 4'h8;
      2'd2:    return !c_qreqn[d][s] && p_qreqn[d][s];
      default: return 1'b0;
    endcase
  endfunction

  function bit slot_exit_ev(int unsigned d, int unsigned s);
    case (slot_type(
        d, s
    ))
      2'd1:    return c_preq[d][s] && !p_preq[d][s] && c_pstate[d][s] == 4'h8;
      2'd2:    return c_qreqn[d][s] && !p_qreqn[d][s];
      default: return 1'b0;
    endcase
  endfunction

  // Cycle a request seen this cycle at slot s was made
  function longint slot_req_t(int unsigned d, int unsigned s);
    if (slot_type(d, s) == 2'd1 && p_pchg_t[d][s] > p_fall_t[d][s]) return p_pchg_t[d][s];
    return t;
  endfunction

  function bit slot_deny_ev(int unsigned d, int unsigned s);
    case (slot_type(
        d, s
    ))
      2'd1:    return c_pdeny[d][s] && !p_pdeny[d][s];
      2'd2:    return c_qdeny[d][s] && !p_qdeny[d][s];
      default: return 1'b0;
    endcase
  endfunction

  function bit slot_accept_ev(int unsigned d, int unsigned s);
    case (slot_type(
        d, s
    ))
      2'd1:    return c_paccept[d][s] && !p_paccept[d][s] && c_pstate[d][s] != 4'h8;
      2'd2:    return !c_qacc[d][s] && p_qacc[d][s];
      default: return 1'b0;
    endcase
  endfunction

  function bit clk_stopped(int unsigned d);
    foreach (dom_clks[d][i]) begin
      if (c_cqreqn[dom_clks[d][i]] || c_cqacc[dom_clks[d][i]]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit clk_run_state(int unsigned d);
    foreach (dom_clks[d][i]) begin
      if (!c_cqreqn[dom_clks[d][i]] || !c_cqacc[dom_clks[d][i]]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Every clock of the domain that is not idle-gated is in RUN (for the settled ON state)
  function bit clk_run_state_ng(int unsigned d);
    foreach (dom_clks[d][i]) begin
      int unsigned c;
      c = dom_clks[d][i];
      if (!autogate(c) && (!c_cqreqn[c] || !c_cqacc[c])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Clocks of d that have not toggled within their run window, as text
  function string clk_stopped_list(int unsigned d);
    string x;
    x = "";
    foreach (dom_clks[d][i]) begin
      int unsigned c;
      c = dom_clks[d][i];
      if (!c_run[c])
        x = {
          x,
          $sformatf(
              " %0d(qreqn %0b qacceptn %0b autogate %0b)", c, c_cqreqn[c], c_cqacc[c], autogate(c)
          )
        };
    end
    return x;
  endfunction

  // Every clock of the domain without idle auto-gating toggles (its gate is open)
  function bit clk_running_ng(int unsigned d);
    foreach (dom_clks[d][i]) if (!autogate(dom_clks[d][i]) && !c_run[dom_clks[d][i]]) return 1'b0;
    return 1'b1;
  endfunction

  // A rising edge of one of d's clocks since the previous sample
  function bit clk_edge(int unsigned d);
    foreach (dom_clks[d][i]) if (vif.gclk_rise_t[dom_clks[d][i]] > t_prev_rt) return 1'b1;
    return 1'b0;
  endfunction

  function bit clk_all_running(int unsigned d);
    foreach (dom_clks[d][i]) if (!c_run[dom_clks[d][i]]) return 1'b0;
    return 1'b1;
  endfunction

  function bit rst_all_low(int unsigned d);
    foreach (dom_rsts[d][i]) if (c_rst[dom_rsts[d][i]] !== 1'b0) return 1'b0;
    return 1'b1;
  endfunction

  function bit rst_all_high(int unsigned d);
    foreach (dom_rsts[d][i]) if (c_rst[dom_rsts[d][i]] !== 1'b1) return 1'b0;
    return 1'b1;
  endfunction

  function bit pin_on(int unsigned d);
    return rec[d] == null && settled[d] == 3;
  endfunction

  function bit pin_needs_on(int unsigned d);
    if (rec[d] != null) return rec[d].uses_on;
    return settled[d] == 3;
  endfunction

  // ---- One cycle ----------------------------------------------------------------------------
  function void tick();
    t++;
    sample ();
    refresh_cfg();
    if (!active) return;
    for (int d = 0; d < NUM_PD; d++) track(d);
    sb.check_cycle(this);
  endfunction

  // Called when por_n is released: the settled state is taken from the pins.
  function void start();
    active = 1'b1;
    sample ();
    sample ();
    p_acc_state  = '0;
    c_first_wait = '0;
    c_first_late = '0;
    first_rest   = '0;
    foreach (p_pchg_t[d, s]) begin
      p_pchg_t[d][s] = -1;
      p_fall_t[d][s] = -1;
    end
    for (int d = 0; d < NUM_PD; d++) begin
      settled[d]    = tuple_mode(c_tup[d]);
      rec[d]        = null;
      down_phase[d] = 1'b0;
    end
  endfunction

  function bit any_activity_from_on(int unsigned d);
    for (int s = 0; s < NUM_SLOT; s++) if (slot_entry_ev(d, s)) return 1'b1;
    foreach (dom_clks[d][i]) begin
      int unsigned c;
      c = dom_clks[d][i];
      if (!autogate(c) && !c_cqreqn[c] && p_cqreqn[c]) return 1'b1;
    end
    if (c_iso[d] != p_iso[d] || c_tup[d] != p_tup[d] || c_save[d] != p_save[d]) return 1'b1;
    if (c_lgc_en[d] != p_lgc_en[d] || c_ram_en[d] != p_ram_en[d]) return 1'b1;
    return 1'b0;
  endfunction

  function bit any_activity_from_low(int unsigned d);
    if (c_iso[d] != p_iso[d] || c_tup[d] != p_tup[d] || c_rest[d] != p_rest[d]) return 1'b1;
    if (c_lgc_en[d] != p_lgc_en[d] || c_ram_en[d] != p_ram_en[d]) return 1'b1;
    foreach (dom_clks[d][i]) if (c_cqreqn[dom_clks[d][i]] != p_cqreqn[dom_clks[d][i]]) return 1'b1;
    return 1'b0;
  endfunction

  function void track(int unsigned d);
    arp_dom_record r;
    if (rec[d] == null) begin
      if (settled[d] == 3 ? any_activity_from_on(d) : any_activity_from_low(d)) begin
        rec[d]     = new(d, settled[d], t);
        settled[d] = -1;
      end
    end
    r = rec[d];
    if (r == null) return;
    // Device slots
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (slot_entry_ev(d, s)) begin
        if (r.t_dev_entry < 0) r.t_dev_entry = t;
        r.entry_order.push_back(s);
        r.entry_t.push_back(slot_req_t(d, s));
      end
      if (slot_deny_ev(d, s)) begin
        r.denied = 1'b1;
        r.deny_slots.push_back(s);
      end
      if (slot_accept_ev(d, s)) r.accepted_slots.push_back(s);
      if (slot_exit_ev(d, s)) begin
        if (r.t_dev_exit_req < 0) r.t_dev_exit_req = t;
        r.backout_order.push_back(s);
        r.backout_t.push_back(slot_req_t(d, s));
      end
    end
    foreach (dom_brgs[d][i]) begin
      if (c_bqdeny[dom_brgs[d][i]] && !p_bqdeny[dom_brgs[d][i]] && r.t_first_step < 0) begin
        r.denied = 1'b1;
        r.deny_slots.push_back(NUM_SLOT + dom_brgs[d][i]);
      end
    end
    if (r.passed_on && r.t_up_run < 0 && clk_run_state_ng(d)) r.t_up_run = t;
    foreach (dom_clks[d][i]) begin
      int unsigned c;
      c = dom_clks[d][i];
      if (!autogate(c) && c_cqdeny[c] && !p_cqdeny[c]) r.denied = 1'b1;
      if (c_cqdeny[c] && !p_cqdeny[c] && r.t_first_step < 0) r.clk_deny = 1'b1;
      // The down half of a pair through ON: the up half ended with every clock in RUN, then the
      // domain's stop request; a deny there, idle auto-gated clocks included, is the domain's
      if (c_cqdeny[c] && !p_cqdeny[c] && r.t_up_run >= 0 && (!autogate(c) || dom_stop_req(d))) begin
        r.denied   = 1'b1;
        r.clk_deny = 1'b1;
      end
      if (sb.trace && (c_cqdeny[c] != p_cqdeny[c] || c_cqreqn[c] != p_cqreqn[c])) begin
        $display("%t TRACE PD%0d clock %0d idle-gated %0b QREQn %0b QACCEPTn %0b QDENY %0b",
                 $realtime, d, c, autogate(c), c_cqreqn[c], c_cqacc[c], c_cqdeny[c]);
      end
      if (!autogate(c) && !c_cqreqn[c] && p_cqreqn[c] && r.t_clk_stop_req < 0) r.t_clk_stop_req = t;
    end
    if (r.t_dev_quiesced < 0 && dev_quiesced(d)) r.t_dev_quiesced = t;
    if (r.t_clk_stopped < 0 && r.t_clk_stop_req >= 0 && clk_stopped(d)) r.t_clk_stopped = t;
    if (c_iso[d] && !p_iso[d]) begin
      if (r.t_iso_on < 0) r.t_iso_on = t;
      down_phase[d] = 1'b1;
    end
    if (!c_iso[d] && p_iso[d]) r.t_iso_off = t;
    // A down leg cancelled before its switch steps (sequences, "Abort of a down leg and its
    // undo"): once isolation is on (the clocks stopped) the undo opens them again with isolation
    // still on, as on the way up; the first edge of any of the domain's clocks from then on, with
    // no save strobe, is that reopening, and from it the clocks may run. No switch step may follow
    // (the scoreboard), and a record that reopens must close at ON as an abort the model allows.
    if (r.from_mode == 3 && r.tuples.size() == 0 && down_phase[d] && r.t_clk_open < 0 &&
        !c_save[d] && clk_edge(
            d
        )) begin
      r.t_clk_open  = t;
      down_phase[d] = 1'b0;
    end
    if (c_save[d] && !p_save[d]) begin
      r.n_save++;
      r.t_save_rise = t;
    end
    if (!c_save[d] && p_save[d]) r.t_save_fall = t;
    if (c_rest[d] && !p_rest[d]) begin
      r.n_restore++;
      r.t_restore_rise = t;
    end
    if (!c_rest[d] && p_rest[d]) r.t_restore_fall = t;
    if (rst_all_low(d) && r.t_rst_assert < 0 && !sb.sys_rst_active) r.t_rst_assert = t;
    if (c_tup[d] != p_tup[d]) begin
      if (r.tuples.size() == 0 && r.from_mode != 3) begin
        r.uses_on = (p_tup[d][3] && !c_tup[d][3]) || (p_tup[d][1] && !c_tup[d][1]);
      end
      r.tuples.push_back(c_tup[d]);
      if (r.t_first_step < 0) r.t_first_step = t;
      r.t_last_step = t;
      if (c_tup[d] == TUP_ON && r.from_mode != 3) r.passed_on = 1'b1;
    end
    if (r.t_clk_open < 0 && r.tuples.size() > 0 && c_tup[d] == TUP_ON && clk_all_running(d)) begin
      r.t_clk_open = t;
    end
    if (rst_all_high(
            d
        ) && !(p_rst_all_high(
            d
        )) && (r.tuples.size() > 0 || r.t_rst_assert >= 0)) begin
      r.t_rst_release = t;
    end
    if (clk_run_state(d) && r.tuples.size() > 0 && r.t_clk_run < 0) r.t_clk_run = t;
    // Closure
    // (The transition in progress at the thermal trip closes at ON with its resets held by the
    // thermal cause: the scoreboard's trip_hold)
    if (c_tup[d] == TUP_ON && segs_on(
            d
        ) && !c_iso[d] && (rst_all_high(
            d
        ) || sb.trip_hold(
            this, d
        )) && clk_run_state_ng(
            d
        ) && dev_exited(
            d
        ) && (r.from_mode == 3 || r.tuples.size() > 0)) begin
      close(d, 3);
    end else if (tuple_mode(
            c_tup[d]
        ) inside {0, 1, 2} && segs_settled(
            d
        ) && r.tuples.size() > 0) begin
      close(d, tuple_mode(c_tup[d]));
    end
  endfunction

  // A stop request of the domain is in progress: a clock without idle auto-gating has QREQn low.
  // With only idle auto-gated clocks in the domain a stop cannot be told from idle gating at the
  // pins: no deny counts here, and the model tells a denied pair from its targets.
  function bit dom_stop_req(int unsigned d);
    foreach (dom_clks[d][i]) begin
      if (!autogate(dom_clks[d][i]) && !c_cqreqn[dom_clks[d][i]]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit p_rst_all_high(int unsigned d);
    foreach (dom_rsts[d][i]) if (p_rst[dom_rsts[d][i]] !== 1'b1) return 1'b0;
    return 1'b1;
  endfunction

  function void close(int unsigned d, int m);
    arp_dom_record r;
    r              = rec[d];
    r.to_mode      = m;
    r.t_close      = t;
    r.t_dev_exited = (m == 3) ? t : -1;
    rec[d]         = null;
    settled[d]     = m;
    down_phase[d]  = 1'b0;
    closed_q.push_back(r);
    sb.record_closed(this, r);
  endfunction
endclass
