// Transaction-level reference model of the PMU, from the specification: register effects and
// expected responses, per-domain request queues, own and effective targets, the dependency table
// with its cycle check, request results and the event registers, and the expected settled state
// (mode, reset and clock state) of every domain. Observed transitions (pin monitor records)
// advance it; it never reads the design.
class arp_ref_model;

  localparam logic [31:0] ID_VALUE = 32'h4152_0100;
  localparam logic [31:0] SYS_RST_KEY = 32'h5AFE_0001;
  localparam int R_NONE = 0;
  localparam int R_DONE = 1;
  localparam int R_DENIED = 2;
  localparam int R_FAULT = 3;

  arp_reg_model regs;
  // Domains
  int mode[NUM_PD];  // settled mode; -1 in FAULT
  int queue[NUM_PD][$];  // requests not yet completed, oldest first
  longint queue_t[NUM_PD][$];  // aon_clk cycle each was written
  longint now;  // current aon_clk cycle (kept by the scoreboard)
  int sw_tgt[NUM_PD];  // own target once the queue is empty
  int last_result[NUM_PD];
  bit fault[NUM_PD];
  int fault_step[NUM_PD];  // arp_step_e value of the step that timed out
  int fault_code[NUM_PD];  // arp_fault_e value
  bit raise_grace[NUM_PD];  // an up-transition may come from a table just changed
  int n_req_done[NUM_PD];
  int n_req_deny[NUM_PD];
  // Dependency table: parents[c] bit p: p is a parent of c
  logic [31:0] parents[NUM_PD];
  bit dep_refused;
  // Event registers
  logic [31:0] pd_done;
  logic [31:0] pd_deny;
  logic [31:0] pd_fault;
  logic [10:0] irq_raw;
  int unsigned n_errors;

  function new(arp_reg_model regs);
    this.regs = regs;
    reset();
  endfunction

  function void reset();
    regs.reset();
    for (int d = 0; d < NUM_PD; d++) begin
      mode[d] = 0;
      queue[d].delete();
      queue_t[d].delete();
      sw_tgt[d]      = 0;
      last_result[d] = R_NONE;
      fault[d]       = 1'b0;
      fault_step[d]  = 0;
      fault_code[d]  = 0;
      raise_grace[d] = 1'b0;
      parents[d]     = '0;
      n_req_done[d]  = 0;
      n_req_deny[d]  = 0;
    end
    dep_refused = 1'b0;
    pd_done     = '0;
    pd_deny     = '0;
    pd_fault    = '0;
    irq_raw     = '0;
    n_errors    = 0;
  endfunction

  function void err(string msg);
    n_errors++;
    $error("MODEL: %s", msg);
  endfunction

  // ---- Dependency table ---------------------------------------------------------------------
  // True when a is an ancestor of b (a reachable from b through parent links).
  function bit is_ancestor(int unsigned a, int unsigned b);
    logic [31:0] seen;
    logic [31:0] front;
    logic [31:0] nxt;
    seen  = '0;
    front = parents[b];
    while (front != '0) begin
      if (front[a]) return 1'b1;
      seen = seen | front;
      nxt  = '0;
      for (int p = 0; p < NUM_PD; p++) if (front[p]) nxt = nxt | parents[p];
      front = nxt & ~seen;
    end
    return 1'b0;
  endfunction

  function bit dep_row_refused(int unsigned c, logic [31:0] row);
    if (row[c]) return 1'b1;
    for (int p = 0; p < NUM_PD; p++) begin
      if (row[p] && is_ancestor(c, p)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function logic [31:0] children_of(int unsigned p);
    logic [31:0] m;
    m = '0;
    for (int c = 0; c < NUM_PD; c++) if (parents[c][p]) m[c] = 1'b1;
    return m;
  endfunction

  // ---- Register writes ----------------------------------------------------------------------
  // Expected PSLVERR of a write, and its effect on the model when it is taken.
  function bit write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    arp_reg_model::cls_e         c;
    arp_reg_model::kind_e        k;
    int unsigned                 i;
    logic                 [31:0] bm;
    regs.decode(addr, c, k, i);
    bm = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    case (c)
      arp_reg_model::C_UNMAPPED, arp_reg_model::C_RO: return 1'b1;
      arp_reg_model::C_RW: begin
        regs.put_rw(addr, data, strb);
        return 1'b0;
      end
      arp_reg_model::C_W1C: begin
        case (k)
          arp_reg_model::K_IRQ_RAW:  irq_raw = irq_raw & ~(11'(data & bm));
          arp_reg_model::K_PD_DONE:  pd_done = pd_done & ~(data & bm);
          arp_reg_model::K_PD_DENY:  pd_deny = pd_deny & ~(data & bm);
          arp_reg_model::K_PD_FAULT: pd_fault = pd_fault & ~(data & bm);
          default:                   ;
        endcase
        return 1'b0;
      end
      arp_reg_model::C_CMD: begin
        if (strb != 4'hF) return 1'b1;
        case (k)
          arp_reg_model::K_PD_REQ: begin
            if (data[2:0] > 3'd3) return 1'b1;
            push(i, int'(data[1:0]));
          end
          arp_reg_model::K_SYS_RST: if (data != SYS_RST_KEY) return 1'b1;
          default:                  ;
        endcase
        return 1'b0;
      end
      arp_reg_model::C_CHECKED: begin
        if (strb != 4'hF) return 1'b1;
        if (dep_row_refused(i, data)) begin
          dep_refused = 1'b1;
          irq_raw[3]  = 1'b1;
          return 1'b1;
        end
        // Transitions already started under the old table complete: every old and new ancestor
        // of the child may still rise once because of it
        for (int p = 0; p < NUM_PD; p++) if (is_ancestor(p, i) || data[p]) raise_grace[p] = 1'b1;
        parents[i]  = data & 32'((64'd1 << NUM_PD) - 1);
        dep_refused = 1'b0;
        for (int p = 0; p < NUM_PD; p++) if (is_ancestor(p, i)) raise_grace[p] = 1'b1;
        return 1'b0;
      end
      default:                                        return 1'b1;
    endcase
  endfunction

  static function bit via_on(int from_m, int to_m);
    return (from_m == 0 && to_m == 1) || (from_m == 0 && to_m == 2) || (from_m == 1 && to_m == 2);
  endfunction

  // ---- Requests and results -----------------------------------------------------------------
  function void push(int unsigned d, int m);
    queue[d].push_back(m);
    queue_t[d].push_back(now);
  endfunction

  function void complete(int unsigned d, int result);
    void'(queue[d].pop_front());
    void'(queue_t[d].pop_front());
    result_event(d, result);
  endfunction

  // Result of a completed transition: last result, event register and interrupt.
  function void result_event(int unsigned d, int result);
    last_result[d] = result;
    case (result)
      R_DONE: begin
        pd_done[d] = 1'b1;
        irq_raw[0] = 1'b1;
        n_req_done[d]++;
      end
      R_DENIED: begin
        pd_deny[d] = 1'b1;
        irq_raw[1] = 1'b1;
        n_req_deny[d]++;
      end
      R_FAULT: begin
        pd_fault[d] = 1'b1;
        irq_raw[2]  = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // Requests equal to the settled mode complete at once while the domain is idle. min_age: only
  // requests pushed at least that many aon_clk cycles ago (they have reached the design, and any
  // transition they might wait behind would have shown at the pins).
  function void drain_same(int unsigned d, longint min_age = 0);
    if (fault[d]) return;
    while (queue[d].size() > 0 && queue[d][0] == mode[d] && now - queue_t[d][0] >= min_age) begin
      sw_tgt[d] = mode[d];
      complete(d, R_DONE);
    end
  endfunction

  function int own_target(int unsigned d);
    if (queue[d].size() > 0) return queue[d][0];
    return sw_tgt[d];
  endfunction

  // A descendant of d wants ON now or may want it soon (a raise of d is possible).
  function bit raise_possible(int unsigned d, bit [NUM_PD-1:0] open_uses_on);
    bit          want[NUM_PD];
    logic [31:0] ch;
    for (int c = 0; c < NUM_PD; c++) begin
      want[c] = (mode[c] == 3) || open_uses_on[c] || (sw_tgt[c] == 3);
      foreach (queue[c][i]) if (queue[c][i] != 0) want[c] = 1'b1;
    end
    for (int it = 0; it < NUM_PD; it++) begin
      for (int c = 0; c < NUM_PD; c++) begin
        for (int p = 0; p < NUM_PD; p++) if (parents[c][p] && want[c]) want[p] = 1'b1;
      end
    end
    ch = children_of(d);
    for (int c = 0; c < NUM_PD; c++) if (ch[c] && want[c]) return 1'b1;
    return 1'b0;
  endfunction

  // Request mode m can be the one that started transition r.
  static function bit explains(arp_dom_record r, int m);
    if (r.denied && r.to_mode == r.from_mode) return m != r.from_mode;
    if (r.denied && r.to_mode == 3) return via_on(r.from_mode, m);
    return m == r.to_mode;
  endfunction

  // An observed transition of domain d closed. Checks it against the model and advances it.
  function void observe(arp_dom_record r, bit [NUM_PD-1:0] open_uses_on, bit fault_clr);
    int unsigned d;
    int          h;
    int          hb;
    bit          g;
    d = r.d;
    if (fault_clr) begin
      if (r.to_mode != 0)
        err($sformatf(
            "PD%0d: fault clear ended in %s, not OFF", d, arp_dom_record::mode_name(r.to_mode)));
      fault[d] = 1'b0;
      mode[d]  = r.to_mode;
      return;
    end
    if (r.from_mode != mode[d]) begin
      err($sformatf(
          "PD%0d: transition from %s but the model holds %s",
          d,
          arp_dom_record::mode_name(
              r.from_mode
          ),
          arp_dom_record::mode_name(
              mode[d]
          )
          ));
    end
    // Requests for the old mode written well before the transition started completed at once;
    // one written after it started waits behind it
    drain_same(d, now - r.t_open + 10);
    // A request for the old mode at the head, followed by one written before the transition
    // started that explains it, with the own target at the old mode and no raise possible (a
    // denied transition or one below ON): only that second request can have started the
    // transition, and since commands reach the queue in order and a head equal to the settled
    // mode of an idle domain pops at once, the first one completed before the start
    while (queue[d].size() > 1 && queue[d][0] == mode[d] && queue_t[d][1] < r.t_open &&
           sw_tgt[d] == mode[d] && (r.denied || r.to_mode != 3) && explains(
        r, queue[d][1]
    )) begin
      sw_tgt[d] = mode[d];
      complete(d, R_DONE);
    end
    h  = (queue[d].size() > 0) ? queue[d][0] : -1;
    // The head as it was when the transition started at the pins (a request written after that
    // cannot have started it)
    hb = (h >= 0 && queue_t[d][0] < r.t_open) ? h : -1;
    g  = raise_grace[d];
    if (r.to_mode == 3) raise_grace[d] = 1'b0;
    // A pair through ON ends at ON only when its down half was denied: the deny is seen at the
    // pins, or (a domain whose clocks all have idle auto-gating, where a stop cannot be told from
    // idle gating) follows from a pair target with no raise possible
    if (r.to_mode == 3 && r.from_mode != 3 && via_on(
            r.from_mode, (hb >= 0) ? hb : sw_tgt[d]
        ) && (r.denied || !(raise_possible(
            d, open_uses_on
        ) || g))) begin
      // A pair through ON whose down half was denied by a clock device: the domain stays ON with
      // its devices exited, the transition completes DENIED (popping the head if it served it)
      // and the own target becomes ON
      mode[d] = 3;
      if (hb >= 0) complete(d, R_DENIED);
      else result_event(d, R_DENIED);
      sw_tgt[d] = 3;
    end else if (r.denied && r.to_mode == r.from_mode) begin
      // A denial rolls back to the old mode: the own target becomes the old mode, whether the
      // transition came from a request or from following the own target after a raise
      if (hb >= 0) complete(d, R_DENIED);
      else result_event(d, R_DENIED);
      sw_tgt[d] = mode[d];
    end else begin
      if (r.to_mode == r.from_mode) begin
        err($sformatf(
            "PD%0d: transition returned to %s without a deny",
            d,
            arp_dom_record::mode_name(
                r.to_mode
            )
            ));
      end
      mode[d] = r.to_mode;
      if (h == r.to_mode) begin
        sw_tgt[d] = h;
        complete(d, R_DONE);
      end else if ((r.to_mode == 3 && (raise_possible(
              d, open_uses_on
          ) || g)) || (hb < 0 && r.to_mode == sw_tgt[d])) begin
        // A transition without a request of its own (a raise, or following the own target)
        // completes DONE like any other
        result_event(d, R_DONE);
      end else begin
        err($sformatf(
            "PD%0d: transition to %s not explained by its queue head %0d, own target %s%s",
            d,
            arp_dom_record::mode_name(
                r.to_mode
            ),
            h,
            arp_dom_record::mode_name(
                sw_tgt[d]
            ),
            " or a dependency raise"
            ));
      end
    end
    drain_same(d);
  endfunction

  // A request of domain d ended in FAULT (seen by the test): the domain waits for a clear.
  function void enter_fault(int unsigned d, int step, int code);
    drain_same(d);
    // Every transition reports its result: one that served no request pops nothing
    if (queue[d].size() == 0) result_event(d, R_FAULT);
    else complete(d, R_FAULT);
    fault[d]      = 1'b1;
    fault_step[d] = step;
    fault_code[d] = code;
    sw_tgt[d]     = 0;
    mode[d]       = -1;
  endfunction

  // ---- Expected settled state ---------------------------------------------------------------
  // Settled mode of every domain once all queued requests are done with no further deny: own
  // target (last queued request, else the last target), raised to ON by any child that is ON.
  function void final_modes(output int fm[NUM_PD]);
    bit changed;
    for (int d = 0; d < NUM_PD; d++) begin
      fm[d] = (queue[d].size() > 0) ? queue[d][$] : sw_tgt[d];
      if (fault[d]) fm[d] = -1;
    end
    do begin
      changed = 1'b0;
      for (int c = 0; c < NUM_PD; c++) begin
        if (fm[c] != 3) continue;
        for (int p = 0; p < NUM_PD; p++) begin
          if (parents[c][p] && fm[p] != 3 && fm[p] >= 0) begin
            fm[p]   = 3;
            changed = 1'b1;
          end
        end
      end
    end while (changed);
  endfunction

  // Every queue is empty, except the queue of a parent held ON by a child, whose request for a
  // lower mode waits until no child needs it.
  function bit queues_empty();
    int fm[NUM_PD];
    final_modes(fm);
    for (int d = 0; d < NUM_PD; d++) begin
      if (queue[d].size() == 0) continue;
      if (!(fm[d] == 3 && mode[d] == 3 && queue[d][0] != 3 && raised(d, fm))) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit raised(int unsigned d, int fm[NUM_PD]);
    for (int c = 0; c < NUM_PD; c++) if (parents[c][d] && fm[c] == 3) return 1'b1;
    return 1'b0;
  endfunction

  // Expected PD_STATUS in the settled state; mask: the bits that are compared.
  function void pd_status(int unsigned d, output logic [31:0] v, output logic [31:0] mask);
    int   fm    [NUM_PD];
    logic raise;
    logic prdy;
    final_modes(fm);
    raise = 1'b0;
    prdy  = 1'b1;
    for (int c = 0; c < NUM_PD; c++) if (parents[c][d] && fm[c] == 3) raise = 1'b1;
    for (int p = 0; p < NUM_PD; p++) if (parents[d][p] && fm[p] != 3) prdy = 1'b0;
    v       = '0;
    v[1:0]  = 2'(fm[d] < 0 ? 0 : fm[d]);
    v[3:2]  = 2'(fm[d] < 0 ? 0 : fm[d]);
    v[4]    = 1'b0;
    v[5]    = fault[d];
    v[7:6]  = 2'(last_result[d]);
    v[11:8] = 4'(queue[d].size());
    v[12]   = 1'b0;
    v[13]   = raise;
    v[14]   = prdy;
    mask    = 32'h0000_7FFF;
    // A request for the settled mode that arrives as a raise starts may complete at once or wait
    // behind the raise: the queue level of a raised domain is not compared
    if (raise) mask[11:8] = 4'h0;
    if (fault[d]) begin
      // In FAULT the settled mode, target and busy bit are not specified: not compared
      v[22:16] = {3'(fault_code[d]), 4'(fault_step[d])};
      mask     = 32'h007F_0FE0;
    end
  endfunction

  // Expected read data; mask 0 bits are not compared (values that depend on pins or timing).
  function bit read(logic [15:0] addr, output logic [31:0] v, output logic [31:0] mask);
    arp_reg_model::cls_e  c;
    arp_reg_model::kind_e k;
    int unsigned          i;
    int                   fm[NUM_PD];
    regs.decode(addr, c, k, i);
    v    = '0;
    mask = 32'hFFFF_FFFF;
    if (c == arp_reg_model::C_UNMAPPED) begin
      mask = '0;
      return 1'b1;
    end
    final_modes(fm);
    case (k)
      arp_reg_model::K_ID: v = ID_VALUE;
      arp_reg_model::K_CONFIG0: v = {8'(NUM_RST), 8'(NUM_CLK), 8'(NUM_SLOT), 8'(NUM_PD)};
      arp_reg_model::K_CONFIG1:
      v = {
        4'd0, 4'(QDEPTH), 8'(NUM_WAKE), 4'(NUM_BRIDGE), 4'(NUM_SENSOR), 4'(NUM_DVFS), 4'(NUM_PLL)
      };
      arp_reg_model::K_IRQ_RAW: v = 32'(irq_raw);
      arp_reg_model::K_IRQ_STATUS: v = 32'(irq_raw) & regs.get_rw(16'h0014);
      arp_reg_model::K_PD_DONE: v = pd_done;
      arp_reg_model::K_PD_DENY: v = pd_deny;
      arp_reg_model::K_PD_FAULT: v = pd_fault;
      arp_reg_model::K_PD_WAKE: v = '0;
      arp_reg_model::K_WAKE_IN: mask = '0;
      arp_reg_model::K_INRUSH_STATUS: v = '0;
      arp_reg_model::K_DEP_STATUS: v = {30'd0, dep_refused, 1'b0};
      arp_reg_model::K_RST_REASON: v = 32'h1;
      arp_reg_model::K_RST_STATUS: begin
        for (int r = 0; r < NUM_RST; r++) begin
          v[r] = (fm[rst_pd(r)] == 3) && !regs.get_rw(regs.rst_addr(r)) [8];
        end
      end
      arp_reg_model::K_SYS_RST, arp_reg_model::K_PD_REQ, arp_reg_model::K_PD_FAULT_CLR: v = '0;
      arp_reg_model::K_PD_STATUS: pd_status(i, v, mask);
      arp_reg_model::K_PD_DEP: v = parents[i];
      arp_reg_model::K_CLK_STATUS: begin
        logic [31:0] cfg;
        cfg     = regs.get_rw(regs.clk_addr(i, 0));
        v[0]    = (fm[clk_pd(i)] == 3);
        v[1]    = (fm[clk_pd(i)] == 3);
        v[2]    = 1'b0;
        v[7:4]  = (cfg[3:0] > NUM_PLL) ? 4'd0 : cfg[3:0];
        v[11:8] = cfg[7:4];
        mask    = 32'h0000_0FF7;
      end
      arp_reg_model::K_RST_CFG: begin
        v     = regs.get_rw(addr);
        v[16] = (fm[rst_pd(i)] == 3) && !v[8];
      end
      default: v = regs.get_rw(addr);
    endcase
    return 1'b0;
  endfunction
endclass
