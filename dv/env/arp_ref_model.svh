// Transaction-level reference model of the PMU, from the specification: register effects and
// expected responses, per-domain request queues, own and effective targets, the dependency table
// with its cycle check, request results and the event registers, the expected settled state and
// the register read values.
//
// It predicts from its own state. Each domain holds the set of states the specification allows
// (arp_dom_hyp). Timing is bounded by the specification only: a posted command reaches the
// aon_clk side between ARR_MIN and ARR_MAX cycles after its APB completion, behind every earlier
// command (one per cycle, a PD_REQ to a full queue waits until that queue pops), and before any
// later read completes; a transition starts in the design after the previous one completed (not
// before the previous record closed at the pins) and before its first pin activity. When a
// transition closes, every way the design could have started it (which requests had reached the
// queue, whether a child's dependency raise was present) is tried against the record; the states
// that explain it are kept, the others dropped, and register reads drop the states whose value
// they contradict. A record that no state explains, or a read that matches none, is an error.
class arp_ref_model;

  localparam int R_NONE = 0;
  localparam int R_DONE = 1;
  localparam int R_DENIED = 2;
  localparam int R_FAULT = 3;
  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  // A posted command's effect at the aon_clk side: the specification's 4 (5 with a late
  // synchronizer) aon_clk edges after the FIFO push, with the monitor's sampling on either side
  localparam int ARR_MIN = 2;
  localparam int ARR_MAX = 8;
  // Design completion after a record closes at the pins: acknowledge synchronizers and
  // handshakes (LAG_BASE), plus the delay of the transition's last step when a delay follows the
  // close (a down leg: the specification's N (P + 1) cycles at most for a delay of N ticks at a
  // prescale P). The specification gives no single figure for the first part: after an ON
  // record closes (devices exited at the pins) the device channel may still wait for a bridge
  // exit, whose length is the bridge model's; 16 covers the synchronizers, the acknowledges, the
  // policy unit's completion and the tests' bridge latencies.
  localparam int LAG_BASE = 16;
  // After a PD_REQ stalled on a full queue is taken, the longest time until the APB side sees
  // room in the command FIFO: the register block's figure for a push to be seen freed (write
  // pointer synchronizer, pop, read pointer synchronizer: 27.5 ns), 6 aon_clk cycles; writes that
  // keep coming in that time extend it (each one may find the FIFO full again)
  localparam int FIFO_DRAIN = 6;
  localparam int MAX_HYP = 64;

  arp_reg_model regs;
  arp_pin_monitor mon;
  longint now;  // current aon_clk cycle (kept by the scoreboard)
  int unsigned n_errors;
  int unsigned n_hyp_drop;  // states dropped at the MAX_HYP limit
  int unsigned max_hyp;  // largest number of states of one domain

  // Domains: every state the observations allow
  arp_dom_hyp hyp[NUM_PD][$];
  longint last_close_t[NUM_PD];  // last record close at the pins (a start comes after it)
  longint on_since[NUM_PD];  // open time of the record that took the domain ON; INF while not ON
  longint on_use_t[NUM_PD];  // close time of the last record that used ON
  int n_req[NUM_PD];  // requests written to the domain since reset
  int req_cmd[NUM_PD][$];  // command number of each request of the domain
  longint req_done_t[NUM_PD][$];  // cycle no state holds that request any more; INF before

  // Commands in APB order: issue and completion cycles, latest arrival, and for a PD_REQ the
  // domain and the request that must have left the queue before it fits
  longint cmd_issue[$];
  longint cmd_done[$];
  longint cmd_hi[$];
  longint cmd_cap[$];  // a later read completed at this cycle: the command arrived before
  int cmd_dom[$];
  int cmd_dep[$];  // request index of the domain that must have popped first; -1 none
  bit cmd_stall[$];  // a PD_REQ that may have found its queue full
  int first_open_cmd;  // commands before it have a final latest arrival
  longint busy_until;  // the command FIFO may be full until this cycle (a queue was full)
  int cur_cmd;  // number of the command in progress on APB, -1 none
  int n_wait_err;

  // Dependency table: parents[c] bit p: p is a parent of c; the row before the last write and
  // the cycle the last write completed (INF while in flight)
  logic [31:0] parents[NUM_PD];
  // Earlier rows of each child and the cycle each stopped governing (INF while its replacing
  // write is in flight)
  logic [31:0] old_rows[NUM_PD][$];
  longint old_row_end[NUM_PD][$];
  bit dep_refused;
  // Emergency OFF of the thermal manager (step 2 of its emergency sequence), per domain
  bit emg[NUM_PD];
  // Thermal trip: from the trip no transition starts and queue writes are dropped (frozen), from
  // monitor cycle trip_t on
  bit frozen;
  longint trip_t;
  // Interrupt bits that do not come from domains
  logic [NUM_IRQ-1:0] irq_other;
  bit irq_clr_pend[3];  // a clear of IRQ_RAW bit 0, 1 or 2 is in flight
  // Wake events (PD_WAKE, IRQ_RAW bit 5)
  arp_wake_model wake;
  // DEVCH_TIMEOUT was written non-zero since reset: device channel timeouts may have been
  // reported (PD_DEVCH_TO, PD_TO_SLOT, IRQ_RAW bit 12 are then not predicted)
  bit devto_armed;
  // Predictors of IRQ_RAW bits 6 to 11 (the PLL, DVFS and thermal models)
  arp_irq_src irq_srcs[$];

  function new(arp_reg_model regs);
    this.regs = regs;
    wake      = new(this);
    reset();
  endfunction

  function void add_irq_src(arp_irq_src src);
    irq_srcs.push_back(src);
  endfunction

  function void reset();
    arp_dom_hyp h;
    regs.reset();
    for (int d = 0; d < NUM_PD; d++) begin
      hyp[d].delete();
      h = new();
      hyp[d].push_back(h);
      last_close_t[d] = now;
      lag_c[d]        = LAG_BASE;
      dly_cmd[d]      = -1;
      for (int k = 0; k < 16; k++) dly_prev[d][k] = '0;
      on_since[d] = INF;
      on_use_t[d] = -1;
      n_req[d]    = 0;
      req_cmd[d].delete();
      req_done_t[d].delete();
      parents[d] = '0;
      old_rows[d].delete();
      old_row_end[d].delete();
      emg[d] = 1'b0;
    end
    frozen = 1'b0;
    trip_t = -1;
    cmd_issue.delete();
    cmd_done.delete();
    cmd_hi.delete();
    cmd_cap.delete();
    cmd_dom.delete();
    cmd_dep.delete();
    cmd_stall.delete();
    first_open_cmd = 0;
    busy_until     = -1;
    cur_cmd        = -1;
    dep_refused    = 1'b0;
    irq_other      = '0;
    n_errors       = 0;
    devto_armed    = 1'b0;
    pre_prev       = '0;
    pre_cmd        = -1;
    wake.reset();
  endfunction

  function void err(string msg);
    n_errors++;
    $error("MODEL: %s", msg);
  endfunction

  static function bit via_on(int from_m, int to_m);
    return (from_m == 0 && to_m == 1) || (from_m == 0 && to_m == 2) || (from_m == 1 && to_m == 2);
  endfunction

  static function bit uses_on(int from_m, int to_m);
    return from_m == 3 || to_m == 3 || via_on(from_m, to_m);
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

  // Edge child c -> parent p: in force at some time since cycle t0 (maybe), or all the time since.
  function bit edge_maybe(int unsigned c, int unsigned p, longint t0);
    if (parents[c][p]) return 1'b1;
    foreach (old_rows[c][i]) if (old_rows[c][i][p] && old_row_end[c][i] >= t0) return 1'b1;
    return 1'b0;
  endfunction

  function bit edge_sure(int unsigned c, int unsigned p, longint t0);
    if (!parents[c][p]) return 1'b0;
    foreach (old_rows[c][i]) if (!old_rows[c][i][p] && old_row_end[c][i] >= t0) return 1'b0;
    return 1'b1;
  endfunction

  // ---- Commands and their arrival -----------------------------------------------------------
  function int new_cmd(int dom);
    int n;
    n = cmd_issue.size();
    cmd_issue.push_back(now);
    cmd_done.push_back(INF);
    cmd_hi.push_back(INF);
    cmd_cap.push_back(INF);
    cmd_dom.push_back(dom);
    cmd_dep.push_back(-1);
    cmd_stall.push_back(1'b0);
    cur_cmd   = n;
    arr_dirty = 1'b1;
    return n;
  endfunction

  function longint cmd_lo(int n);
    return cmd_issue[n] + ARR_MIN;
  endfunction

  // Cycles after the last record of domain d closed within which the design completes it.
  longint       lag_c    [NUM_PD];
  // Step delays and prescale a step may have sampled: the values before the last write, kept
  // while that write may not have arrived (command numbers, -1 none)
  logic   [7:0] dly_prev [NUM_PD] [16];
  int           dly_cmd  [NUM_PD];
  logic   [7:0] pre_prev;
  int           pre_cmd;

  function longint lag(int unsigned d);
    return lag_c[d];
  endfunction

  // A delay or prescale write (command n) replaced old_v.
  function void dly_written(arp_reg_model::kind_e k, int unsigned d, logic [15:0] addr,
                            logic [31:0] old_v, int n);
    if (k == arp_reg_model::K_DLY_PRESCALE) begin
      if (pre_cmd >= 0 && cmd_hi[pre_cmd] >= now && old_v[7:0] < pre_prev) old_v[7:0] = pre_prev;
      pre_prev = old_v[7:0];
      pre_cmd  = n;
      return;
    end
    for (int w = 0; w < 4; w++) begin
      if (addr != regs.pd_addr(d, PD_DLY0 + 4 * w)) continue;
      for (int b = 0; b < 4; b++) begin
        logic [7:0] o;
        o = old_v[8*b+:8];
        if (dly_cmd[d] >= 0 && cmd_hi[dly_cmd[d]] >= now && dly_prev[d][4*w+b] > o)
          o = dly_prev[d][4*w+b];
        dly_prev[d][4*w+b] = o;
      end
    end
    dly_cmd[d] = n;
  endfunction

  // Delay of step idx of domain d in cycles, at most: ticks N at a prescale P last up to
  // N (P + 1) cycles; a value written while the transition (opened at t0) ran may be either.
  function longint step_delay(int unsigned d, int idx, longint t0);
    logic   [31:0] v;
    longint        n;
    longint        p;
    v = regs.get_rw(regs.pd_addr(d, PD_DLY0 + 4 * (idx / 4)));
    n = v[8*(idx%4)+:8];
    if (dly_cmd[d] >= 0 && cmd_hi[dly_cmd[d]] >= t0 && dly_prev[d][idx] > n) n = dly_prev[d][idx];
    v = regs.get_rw(REG_DLY_PRESCALE);
    p = v[7:0];
    if (pre_cmd >= 0 && cmd_hi[pre_cmd] >= t0 && pre_prev > p) p = pre_prev;
    return n * (p + 1);
  endfunction

  // Last switch step of a record's transition when a delay follows the record's close (a
  // transition ending below ON: the step table's last step), else -1 (a transition to ON closes
  // after every delay, at the device exit; a deny switches nothing).
  static function int last_step(arp_dom_record r);
    if (r.tuples.size() == 0 || r.to_mode == 3) return -1;
    case (r.to_mode)
      0: return (r.from_mode == 1) ? int'(arp_pkg::STEP_RAM_OFF) : int'(arp_pkg::STEP_LGC_OFF);
      1: return int'(arp_pkg::STEP_LGC_OFF);
      default: return int'(arp_pkg::STEP_LGC_ONRET_RET);
    endcase
  endfunction

  function longint lag_calc(arp_dom_record r);
    int k;
    k = last_step(r);
    return LAG_BASE + ((k < 0) ? 0 : step_delay(r.d, k, r.t_open));
  endfunction

  // The command in progress on APB completed (posted, read or checked): its FIFO push.
  function void cmd_completed(int unsigned waits, bit posted, bit is_read);
    int n;
    n = cur_cmd;
    if (n < 0) return;
    cur_cmd     = -1;
    cmd_done[n] = now;
    arr_dirty   = 1'b1;
    update_arrivals();
    if (!is_read) begin
      if (posted && waits > 0 && cmd_issue[n] > busy_until) begin
        n_wait_err++;
        err($sformatf(
            "posted write (command %0d) took %0d APB wait states while every queue had room",
            n,
            waits
            ));
      end
    end else begin
      // A read or checked write executes after every earlier command left the FIFO
      for (int m = first_open_cmd; m < n; m++) if (cmd_cap[m] > now) cmd_cap[m] = now;
      arr_dirty = 1'b1;
    end
    if (cmd_issue[n] <= busy_until && busy_until < INF && now + FIFO_DRAIN > busy_until) begin
      busy_until = now + FIFO_DRAIN;
    end
    update_arrivals();
  endfunction

  // The command in progress was abandoned by an APB reset: it may or may not have been pushed.
  function void cmd_aborted();
    if (cur_cmd < 0) return;
    cmd_done[cur_cmd] = now;
    cur_cmd           = -1;
    arr_dirty         = 1'b1;
    update_arrivals();
  endfunction

  // Latest arrival of every open command, in APB order, recomputed when an input changed.
  bit arr_dirty;

  function void update_arrivals();
    if (arr_dirty) begin
      arr_dirty = 1'b0;
      recompute_arrivals();
    end
    while (first_open_cmd < cmd_issue.size() && cmd_hi[first_open_cmd] != INF &&
           cmd_hi[first_open_cmd] < now) begin
      first_open_cmd++;
    end
  endfunction

  function void recompute_arrivals();
    longint prev;
    prev = (first_open_cmd > 0) ? cmd_hi[first_open_cmd-1] : -1;
    for (int n = first_open_cmd; n < cmd_issue.size(); n++) begin
      longint hi;
      hi = (cmd_done[n] == INF) ? INF : cmd_done[n] + ARR_MAX;
      if (prev >= hi) hi = (prev == INF) ? INF : prev + 1;
      if (cmd_dep[n] >= 0 && cmd_dom[n] >= 0) begin
        longint dt;
        dt = req_done_t[cmd_dom[n]][cmd_dep[n]];
        dt = (dt == INF) ? INF : dt + lag(cmd_dom[n]) + 1;
        if (dt > hi) hi = dt;
        // The request may have found the queue full: the FIFO may fill behind it
        if (dt != INF && dt >= cmd_lo(n)) cmd_stall[n] = 1'b1;
        if (dt == INF) cmd_stall[n] = 1'b1;
      end
      if (cmd_cap[n] < hi) hi = cmd_cap[n];
      cmd_hi[n] = hi;
      if (cmd_stall[n]) begin
        if (hi == INF) busy_until = INF;
        else if (busy_until == INF || hi + FIFO_DRAIN > busy_until) busy_until = hi + FIFO_DRAIN;
      end
      prev = hi;
    end
    if (busy_until == INF) begin
      // Recompute the bound once no stalled command is open any more
      bit open_stall;
      open_stall = 1'b0;
      for (int n = first_open_cmd; n < cmd_issue.size(); n++) begin
        if (cmd_stall[n] && cmd_hi[n] == INF) open_stall = 1'b1;
      end
      if (!open_stall) begin
        busy_until = -1;
        for (int n = 0; n < cmd_issue.size(); n++) begin
          if (cmd_stall[n] && cmd_hi[n] + FIFO_DRAIN > busy_until)
            busy_until = cmd_hi[n] + FIFO_DRAIN;
          if (cmd_issue[n] <= busy_until && cmd_done[n] != INF &&
              cmd_done[n] + FIFO_DRAIN > busy_until) begin
            busy_until = cmd_done[n] + FIFO_DRAIN;
          end
        end
      end
    end
  endfunction

  function longint req_hi(int n);
    return cmd_hi[n];
  endfunction

  // ---- Register writes ----------------------------------------------------------------------
  // Expected PSLVERR of a write, and its effect on the model when it is taken. Every write is a
  // command; cmd_completed() follows when it completes on APB.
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
        logic [31:0] old_v;
        int          n;
        old_v = regs.get_rw(addr);
        n     = new_cmd(-1);
        regs.put_rw(addr, data, strb);
        if (k == arp_reg_model::K_PD_WAKE_MASK) wake.mask_written(i, old_v, regs.get_rw(addr), n);
        if (k == arp_reg_model::K_PD_DLY || k == arp_reg_model::K_DLY_PRESCALE) begin
          dly_written(k, i, addr, old_v, n);
        end
        if (k == arp_reg_model::K_DEVCH_TIMEOUT && regs.get_rw(addr) [15:0] != 0) begin
          devto_armed = 1'b1;
        end
        return 1'b0;
      end
      arp_reg_model::C_W1C: begin
        int n;
        n = new_cmd(-1);
        if (k == arp_reg_model::K_PD_WAKE) begin
          for (int d = 0; d < NUM_PD; d++) if ((data & bm) >> d & 1) wake.cleared(d, n);
        end
        if (k == arp_reg_model::K_IRQ_RAW) begin
          if ((data & bm) >> IRQ_WAKE & 1) wake.cleared(NUM_PD, n);
          foreach (irq_srcs[x]) irq_srcs[x].irq_clear(data & bm);
        end
        for (int d = 0; d < NUM_PD; d++) begin
          foreach (hyp[d][j]) begin
            case (k)
              arp_reg_model::K_IRQ_RAW: begin
                if (data[0] && strb[0]) hyp[d][j].irq_done = 1'b0;
                if (data[1] && strb[0]) hyp[d][j].irq_deny = 1'b0;
                if (data[2] && strb[0]) hyp[d][j].irq_fault = 1'b0;
              end
              arp_reg_model::K_PD_DONE:  if ((data & bm) >> d & 1) hyp[d][j].ev_done = 1'b0;
              arp_reg_model::K_PD_DENY:  if ((data & bm) >> d & 1) hyp[d][j].ev_deny = 1'b0;
              arp_reg_model::K_PD_FAULT: if ((data & bm) >> d & 1) hyp[d][j].ev_fault = 1'b0;
              default:                   ;
            endcase
          end
        end
        if (k == arp_reg_model::K_IRQ_RAW) irq_other = irq_other & ~(NUM_IRQ'(data & bm));
        return 1'b0;
      end
      arp_reg_model::C_CMD: begin
        if (strb != 4'hF) return 1'b1;
        case (k)
          arp_reg_model::K_PD_REQ: begin
            if (data[2:0] > 3'd3) return 1'b1;
            push(i, int'(data[1:0]));
          end
          arp_reg_model::K_SYS_RST: begin
            if (data != SYS_RST_KEY) return 1'b1;
            void'(new_cmd(-1));
          end
          arp_reg_model::K_DVFS_REQ: begin
            if (data[3:0] >= NUM_OPP || data[31:4] != 0) return 1'b1;
            void'(new_cmd(-1));
          end
          arp_reg_model::K_TH_TRIG: begin
            if (data != TH_TRIG_KEY) return 1'b1;
            void'(new_cmd(-1));
          end
          default: void'(new_cmd(-1));
        endcase
        return 1'b0;
      end
      arp_reg_model::C_CHECKED: begin
        if (strb != 4'hF) return 1'b1;
        void'(new_cmd(-1));
        if (dep_row_refused(i, data)) begin
          dep_refused  = 1'b1;
          irq_other[3] = 1'b1;
          return 1'b1;
        end
        old_rows[i].push_back(parents[i]);
        old_row_end[i].push_back(INF);
        parents[i]  = data & 32'((64'd1 << NUM_PD) - 1);
        dep_refused = 1'b0;
        return 1'b0;
      end
      default:                                        return 1'b1;
    endcase
  endfunction

  // A dependency row write of child c completed on APB: the new row governs from then on.
  function void dep_write_done(int unsigned c);
    foreach (old_row_end[c][i]) if (old_row_end[c][i] == INF) old_row_end[c][i] = now;
  endfunction

  // ---- Requests -----------------------------------------------------------------------------
  function void push(int unsigned d, int m);
    int n;
    n = new_cmd(d);
    // Frozen after the thermal trip: the push is accepted and dropped (the queue never fills)
    if (frozen) return;
    cmd_dep[n] = (n_req[d] >= QDEPTH) ? n_req[d] - QDEPTH : -1;
    req_cmd[d].push_back(n);
    req_done_t[d].push_back(INF);
    n_req[d]++;
    foreach (hyp[d][j]) begin
      hyp[d][j].q.push_back(m);
      hyp[d][j].qn.push_back(n);
    end
  endfunction

  // Request index (per domain) of command number n.
  function int req_index(int unsigned d, int n);
    foreach (req_cmd[d][i]) if (req_cmd[d][i] == n) return i;
    return -1;
  endfunction

  // Earliest request still held by some state; every earlier one has left the queue.
  function void update_done(int unsigned d);
    int oldest;
    oldest = n_req[d];
    foreach (hyp[d][j]) begin
      if (hyp[d][j].qn.size() > 0) begin
        int r;
        r = req_index(d, hyp[d][j].qn[0]);
        if (r >= 0 && r < oldest) oldest = r;
      end
    end
    for (int r = 0; r < oldest; r++) begin
      if (req_done_t[d][r] == INF) begin
        req_done_t[d][r] = now;
        arr_dirty        = 1'b1;
      end
    end
  endfunction

  // Number of leading requests of h that have certainly (hi <= t) or possibly (lo <= t) arrived.
  function int n_arrived_sure(arp_dom_hyp h, longint t);
    int k;
    k = 0;
    while (k < h.qn.size() && cmd_hi[h.qn[k]] <= t) k++;
    return k;
  endfunction

  function int n_arrived_maybe(arp_dom_hyp h, longint t);
    int k;
    k = 0;
    while (k < h.qn.size() && cmd_lo(h.qn[k]) <= t) k++;
    return k;
  endfunction

  // ---- Dependency raise ---------------------------------------------------------------------
  // Domains that may have needed ON at some time since t0: their own state, or a raise of
  // their own by a child that may have.
  function void need_on_maybe(longint t0, output bit need[NUM_PD]);
    bit changed;
    for (int c = 0; c < NUM_PD; c++) begin
      need[c] = (mon.rec[c] != null || mon.settled[c] == 3);
      // need_on lasts until the design completes a transition that used ON
      if (on_use_t[c] >= 0 && on_use_t[c] + lag(c) >= t0) need[c] = 1'b1;
      foreach (hyp[c][j]) begin
        if (hyp[c][j].mode < 0) continue;
        if (uses_on(hyp[c][j].mode, hyp[c][j].sw_tgt)) need[c] = 1'b1;
        foreach (hyp[c][j].q[i]) if (uses_on(hyp[c][j].mode, hyp[c][j].q[i])) need[c] = 1'b1;
      end
    end
    do begin
      changed = 1'b0;
      for (int c = 0; c < NUM_PD; c++) begin
        if (need[c]) continue;
        for (int g = 0; g < NUM_PD; g++) begin
          if (need[g] && edge_maybe(g, c, t0)) begin
            need[c] = 1'b1;
            changed = 1'b1;
            break;
          end
        end
      end
    end while (changed);
  endfunction

  // Domain d may have been raised at some time since t0, given need_on_maybe().
  function bit raise_maybe(int unsigned d, longint t0, const ref bit need[NUM_PD]);
    for (int c = 0; c < NUM_PD; c++) if (need[c] && edge_maybe(c, d, t0)) return 1'b1;
    return 1'b0;
  endfunction

  function bit raise_sure(int unsigned d, longint t0);
    for (int c = 0; c < NUM_PD; c++) begin
      if (edge_sure(
              c, d, t0
          ) && on_since[c] + 2 <= t0 &&
              (mon.settled[c] == 3 || (mon.rec[c] != null && mon.rec[c].from_mode == 3)))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A clock of the domain has idle auto-gating: a deny of the domain's stop in the down half of a
  // pair through ON cannot always be told at the pins from an idle-gating deny (it may come
  // before the other clocks' QREQn falls), so a pair ending at ON may have been denied unseen.
  function bit deny_hidden(int unsigned d);
    foreach (mon.dom_clks[d][i]) if (mon.autogate(mon.dom_clks[d][i])) return 1'b1;
    return 1'b0;
  endfunction

  // ---- Observed transitions -----------------------------------------------------------------
  // The states that follow from h when the design started the transition of record r with the
  // first k requests in the queue and the raise as given; appended to out.
  function void successors(arp_dom_hyp h, arp_dom_record r, int k, bit raise,
                           ref arp_dom_hyp out[$]);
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
    if (emg[r.d]) begin
      // Emergency OFF, above the queue and any raise; the software target follows the settled
      // mode; a denied attempt completes as usual (DENIED) and is retried
      if (a == 0) return;
      if (r.to_mode == a) begin
        if (!r.denied) return;
        s.result_event(R_DENIED);
        s.sw_tgt = a;
        add_state(out, s);
        return;
      end
      if (r.to_mode != 0) return;
      s.mode   = 0;
      s.sw_tgt = 0;
      s.result_event(R_DONE);
      add_state(out, s);
      return;
    end
    if (eff == a) return;
    served = (head >= 0 && head == eff);
    if (a == 3) begin
      if (r.to_mode == 3) begin
        // Leaving ON, denied (a device, bridge or clock deny): back at ON, own target ON
        if (!r.denied) return;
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
    end else if (r.to_mode == 3 && via_on(a, eff)) begin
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
    add_state(out, s);
  endfunction

  function void add_state(ref arp_dom_hyp out[$], input arp_dom_hyp s);
    foreach (out[i]) if (out[i].same(s)) return;
    if (out.size() >= MAX_HYP) begin
      // The model can no longer follow every allowed state: a check that cannot run fails
      n_hyp_drop++;
      n_errors++;
      if (n_hyp_drop == 1) $error("MODEL: more than %0d allowed states of one domain", MAX_HYP);
      return;
    end
    out.push_back(s);
    if (out.size() > max_hyp) max_hyp = out.size();
  endfunction

  // An observed transition of domain d closed. Keeps the states that explain it.
  function void observe(arp_dom_record r, bit fault_clr);
    int unsigned d;
    arp_dom_hyp  nxt  [     $];
    longint      t_es;
    bit          rs;
    bit          rm;
    bit          need [NUM_PD];
    d    = r.d;
    t_es = last_close_t[d];
    if (fault_clr) begin
      if (r.to_mode != 0)
        err($sformatf(
            "PD%0d: fault clear ended in %s, not OFF", d, arp_dom_record::mode_name(r.to_mode)));
      foreach (hyp[d][j]) begin
        hyp[d][j].fault = 1'b0;
        hyp[d][j].mode  = r.to_mode;
      end
      closed(r);
      return;
    end
    // After the thermal trip only the transition in progress at the trip may complete: its record
    // opened no later than the cycle after the trip
    if (frozen && r.t_open > trip_t + 1) begin
      err($sformatf(
          "PD%0d: transition %s->%s opened at cycle %0d, after the thermal trip (cycle %0d)",
          d,
          arp_dom_record::mode_name(
              r.from_mode
          ),
          arp_dom_record::mode_name(
              r.to_mode
          ),
          r.t_open,
          trip_t
          ));
    end
    need_on_maybe(t_es, need);
    rs = raise_sure(d, t_es);
    rm = rs || raise_maybe(d, t_es, need);
    foreach (hyp[d][j]) begin
      arp_dom_hyp h;
      int         kmin;
      int         kmax;
      h = hyp[d][j];
      if (h.mode != r.from_mode || h.fault) continue;
      kmin = n_arrived_sure(h, t_es);
      kmax = n_arrived_maybe(h, r.t_open);
      if (kmax < kmin) kmax = kmin;
      for (int k = kmin; k <= kmax; k++) begin
        if (!rs) successors(h, r, k, 1'b0, nxt);
        if (rm) successors(h, r, k, 1'b1, nxt);
      end
    end
    if (nxt.size() == 0) begin
      err($sformatf(
          {
            "PD%0d: transition %s->%s%s not explained by the requests, the own target or a ",
            "dependency raise; model: %s"
          },
          d,
          arp_dom_record::mode_name(
              r.from_mode
          ),
          arp_dom_record::mode_name(
              r.to_mode
          ),
          r.denied ? " (denied)" : "",
          hyp_text(
              d
          )
          ));
      // Continue from the pins: the first state, at the observed mode
      hyp[d][0].mode = r.to_mode;
      nxt.push_back(hyp[d][0]);
    end
    hyp[d] = nxt;
    if (hyp[d].size() > max_hyp) max_hyp = hyp[d].size();
    // Frozen: what was queued behind the transition in progress at the trip is dropped
    if (frozen) freeze_domain(d);
    closed(r);
  endfunction

  function void closed(arp_dom_record r);
    last_close_t[r.d] = now;
    lag_c[r.d]        = lag_calc(r);
    arr_dirty         = 1'b1;
    if (r.to_mode == 3 && r.from_mode != 3) on_since[r.d] = r.t_open;
    if (r.from_mode == 3 && r.to_mode != 3) on_since[r.d] = INF;
    if (r.uses_on || r.passed_on || r.from_mode == 3 || r.to_mode == 3) on_use_t[r.d] = now;
    update_done(r.d);
    update_arrivals();
  endfunction

  function string hyp_text(int unsigned d);
    string s;
    s = "";
    foreach (hyp[d][j]) s = {s, $sformatf("[%s] ", hyp[d][j].sprint())};
    return s;
  endfunction

  // Every aon_clk cycle: a request for the settled mode at the head of a domain idle at the pins
  // completes at once once it has certainly arrived. If a transition can have started unseen
  // before it arrived (a raise, or an own target away from the settled mode), the request may
  // instead wait behind that transition: both states are kept.
  function void tick();
    bit need     [NUM_PD];
    bit any_head;
    wake.tick(now, 32'(mon.vif.wake));
    // Only a domain idle at the pins with a request for its settled mode at the head has work
    any_head = 1'b0;
    for (int d = 0; d < NUM_PD; d++) begin
      if (mon.rec[d] != null) continue;
      foreach (hyp[d][j]) begin
        if (hyp[d][j].q.size() > 0 && hyp[d][j].q[0] == hyp[d][j].mode) any_head = 1'b1;
      end
    end
    if (!any_head) begin
      update_arrivals();
      return;
    end
    need_on_maybe(now, need);
    for (int d = 0; d < NUM_PD; d++) begin
      arp_dom_hyp o       [$];
      bit         changed;
      bit         rm;
      if (mon.rec[d] != null) continue;
      changed = 1'b0;
      rm      = raise_maybe(d, now, need);
      foreach (hyp[d][j]) begin
        arp_dom_hyp h;
        h = hyp[d][j];
        if (!h.fault && h.mode >= 0 && h.q.size() > 0 && h.q[0] == h.mode &&
            cmd_hi[h.qn[0]] <= now) begin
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
        hyp[d].delete();
        foreach (o[j]) add_state(hyp[d], o[j]);
        update_done(d);
      end
    end
    update_arrivals();
  endfunction

  function void dedupe(int unsigned d);
    arp_dom_hyp o[$];
    foreach (hyp[d][j]) add_state(o, hyp[d][j]);
    hyp[d] = o;
  endfunction

  // A request of domain d ended in FAULT (seen by the test): the domain waits for a clear.
  function void enter_fault(int unsigned d, int step, int code);
    foreach (hyp[d][j]) begin
      arp_dom_hyp h;
      h = hyp[d][j];
      while (h.q.size() > 0 && h.q[0] == h.mode) begin
        h.sw_tgt = h.mode;
        h.complete(R_DONE);
      end
      // Every transition reports its result: one that served no request pops nothing
      if (h.q.size() == 0) h.result_event(R_FAULT);
      else h.complete(R_FAULT);
      h.fault      = 1'b1;
      h.fault_step = step;
      h.fault_code = code;
      h.sw_tgt     = 0;
      h.mode       = -1;
    end
    dedupe(d);
    update_done(d);
  endfunction

  // A software fault clear of domain d was refused because a device denied the entry that comes
  // first (a FAULT after the device exit): the domain stays in FAULT, the clear reports DENIED
  // with the deny event.
  function void fault_clear_refused(int unsigned d);
    foreach (hyp[d][j]) hyp[d][j].result_event(R_DENIED);
    dedupe(d);
  endfunction

  // A software fault clear of domain d was abandoned because its clocks did not report STOP
  // within the acknowledge timeout: still in FAULT, the report becomes step / code.
  function void fault_report(int unsigned d, int step, int code);
    foreach (hyp[d][j]) begin
      hyp[d][j].fault_step = step;
      hyp[d][j].fault_code = code;
    end
    dedupe(d);
  endfunction

  // ---- Expected settled state ---------------------------------------------------------------
  // Own final target of a state: its last queued request, else its software target.
  static function int final_own(arp_dom_hyp h);
    if (h.fault) return -1;
    return (h.q.size() > 0) ? h.q[$] : h.sw_tgt;
  endfunction

  // A child of d is ON at the pins (d is held ON).
  function bit raised_at_pins(int unsigned d);
    for (int c = 0; c < NUM_PD; c++) if (parents[c][d] && mon.settled[c] == 3) return 1'b1;
    return 1'b0;
  endfunction

  // State h of domain d is settled with the pins idle: every request arrived and served (or,
  // held ON by a child, waiting for a lower mode), and the pins show the mode it expects.
  function bit hyp_settled(int unsigned d, arp_dom_hyp h);
    int f;
    bit rz;
    if (h.fault) return 1'b1;
    foreach (h.qn[i]) if (cmd_hi[h.qn[i]] > now) return 1'b0;
    // The design completes a transition after its last step's delay, which follows the close of
    // its record at the pins
    if (now < last_close_t[d] + lag(d)) return 1'b0;
    rz = raised_at_pins(d);
    f  = final_own(h);
    if (emg[d]) f = 0;
    if (mon.rec[d] != null) return 1'b0;
    // Frozen after the thermal trip: the domain stays in the mode it is in
    if (frozen) return h.q.size() == 0 && h.mode == mon.settled[d];
    if (h.q.size() == 0) return mon.settled[d] == (rz ? 3 : f) && h.mode == mon.settled[d];
    return rz && h.mode == 3 && mon.settled[d] == 3 && h.q[0] != 3;
  endfunction

  // Expected settled mode of every domain (the first state's own target, raised by the children
  // that end ON), for tests that want to know where the domains go.
  function void final_modes(output int fm[NUM_PD]);
    bit changed;
    for (int d = 0; d < NUM_PD; d++) fm[d] = final_own(hyp[d][0]);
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

  // Every domain has a state that is settled at the pins.
  function bit queues_empty();
    for (int d = 0; d < NUM_PD; d++) begin
      bit ok;
      ok = 1'b0;
      foreach (hyp[d][j]) if (hyp_settled(d, hyp[d][j])) ok = 1'b1;
      if (!ok) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Domain d may end up held ON by a child: a request below ON in its queue may then wait for
  // good, and a further request to its full queue would stall the register port until a later
  // write (which can never come) lets it through.
  function bit may_be_held_on(int unsigned d);
    bit need[NUM_PD];
    // A child may end ON even with a lower request queued: a deny keeps it ON (or brings a pair
    // through ON back to ON), so every child that may need ON now or later counts
    need_on_maybe(now, need);
    for (int c = 0; c < NUM_PD; c++) if (parents[c][d] && need[c]) return 1'b1;
    return 1'b0;
  endfunction

  // The thermal manager's emergency sequence reached its OFF step with this mask (TH_EMG_MASK
  // sampled at the step's start): each masked domain's queue is emptied and later requests are
  // dropped; it goes OFF above its queue, dynamic mode and any raise, a denied attempt completing
  // DENIED and being retried (policy unit, emergency OFF). Called by the test that models the
  // thermal manager.
  function void emergency_off(logic [31:0] mask);
    for (int d = 0; d < NUM_PD; d++) begin
      if (!mask[d]) continue;
      emg[d] = 1'b1;
      foreach (hyp[d][j]) begin
        hyp[d][j].q.delete();
        hyp[d][j].qn.delete();
      end
      dedupe(d);
      update_done(d);
    end
  endfunction

  // The thermal trip froze the policy units (thermal manager, emergency sequence, after the trip;
  // policy unit, emergency OFF): called by the scoreboard two cycles after it first sees
  // thermtrip_o high, when no transition can begin any more. The queues of the domains idle at the
  // pins are flushed; a domain with a transition in progress is flushed when its record closes.
  // From now on pushes are dropped, a record opened after the cycle after the trip is an error and
  // every domain is expected to stay in the mode it settles in.
  function void freeze(longint t);
    if (frozen) return;
    frozen = 1'b1;
    trip_t = t;
    for (int d = 0; d < NUM_PD; d++) if (mon.rec[d] == null) freeze_domain(d);
  endfunction

  function void freeze_domain(int unsigned d);
    foreach (hyp[d][j]) begin
      hyp[d][j].q.delete();
      hyp[d][j].qn.delete();
      if (!hyp[d][j].fault && hyp[d][j].mode >= 0) hyp[d][j].sw_tgt = hyp[d][j].mode;
    end
    dedupe(d);
    update_done(d);
  endfunction

  // Drops every queued request of domain d (the design discards a dynamic-mode domain's pushes).
  function void flush_queue(int unsigned d);
    foreach (hyp[d][j]) begin
      hyp[d][j].q.delete();
      hyp[d][j].qn.delete();
    end
    dedupe(d);
    update_done(d);
  endfunction

  // A test that predicts a domain's own target itself (dynamic mode, not modelled here) sets it.
  function void set_own_target(int unsigned d, int m);
    foreach (hyp[d][j]) hyp[d][j].sw_tgt = m;
    dedupe(d);
  endfunction

  // Last requested mode of domain d in its first state (its own final target).
  function int last_target(int unsigned d);
    return final_own(hyp[d][0]);
  endfunction

  // Requests queued in the first state of domain d (for tests that pace their writes).
  function int queued(int unsigned d);
    int n;
    n = 0;
    foreach (hyp[d][j]) if (hyp[d][j].q.size() > n) n = hyp[d][j].q.size();
    return n;
  endfunction

  // Expected PD_STATUS of state h in the settled state; mask: the bits that are compared.
  function void pd_status(int unsigned d, arp_dom_hyp h, output logic [31:0] v,
                          output logic [31:0] mask);
    logic raise;
    logic prdy;
    int   m;
    raise = raised_at_pins(d);
    prdy  = 1'b1;
    for (int p = 0; p < NUM_PD; p++) if (parents[d][p] && mon.settled[p] != 3) prdy = 1'b0;
    m                      = (h.mode < 0) ? 0 : h.mode;
    v                      = '0;
    v[PD_ST_CUR_LSB+:2]    = 2'(m);
    v[PD_ST_TGT_LSB+:2]    = 2'(raise ? 3 : (h.q.size() > 0 ? h.q[0] : h.sw_tgt));
    v[PD_ST_BUSY]          = 1'b0;
    v[PD_ST_FAULT]         = h.fault;
    v[PD_ST_RESULT_LSB+:2] = 2'(h.last_result);
    v[PD_ST_QLEVEL_LSB+:4] = 4'(h.q.size());
    v[PD_ST_CLK_IDLE]      = 1'b0;
    v[PD_ST_RAISE]         = raise;
    v[PD_ST_PARENTS_RDY]   = prdy;
    mask                   = 32'h0000_7FFF;
    if (h.fault) begin
      // In FAULT the settled mode, target and busy bit are not specified: not compared
      v[PD_ST_FSTEP_LSB+:4] = 4'(h.fault_step);
      v[PD_ST_FCODE_LSB+:3] = 3'(h.fault_code);
      mask                  = 32'h007F_0FE0;
    end
    // Frozen after the thermal trip: the effective target of a domain is not specified (only the
    // flushed queue is): not compared
    if (frozen) mask[PD_ST_TGT_LSB+:2] = 2'b00;
  endfunction

  // Value of a per-domain event bit over the states: 0 or 1 when they agree, -1 when not.
  function int dom_bit(int unsigned d, int which);
    int v;
    v = -2;
    foreach (hyp[d][j]) begin
      int b;
      case (which)
        0:       b = hyp[d][j].ev_done;
        1:       b = hyp[d][j].ev_deny;
        2:       b = hyp[d][j].ev_fault;
        3:       b = hyp[d][j].irq_done;
        4:       b = hyp[d][j].irq_deny;
        default: b = hyp[d][j].irq_fault;
      endcase
      if (v == -2) v = b;
      else if (v != b) v = -1;
    end
    return v;
  endfunction

  function bit hyp_bit(arp_dom_hyp h, int which);
    case (which)
      0:       return h.ev_done;
      1:       return h.ev_deny;
      2:       return h.ev_fault;
      3:       return h.irq_done;
      4:       return h.irq_deny;
      default: return h.irq_fault;
    endcase
  endfunction

  // Expected IRQ_RAW and the bits the states agree on. Bit 5 (wake) is predicted after the read
  // completes (read_post); bits 6 to 11 (PLL, DVFS, thermal, sensor) come from the sources
  // added with add_irq_src(); bit 12 (device channel timeout) is zero while no timeout was ever
  // programmed.
  function void irq_raw_exp(output logic [31:0] v, output logic [31:0] mask);
    v    = 32'(irq_other);
    mask = 32'h0000_001F;
    if (!devto_armed) begin
      v[IRQ_DEVCH_TO]    = 1'b0;
      mask[IRQ_DEVCH_TO] = 1'b1;
    end
    foreach (irq_srcs[x]) begin
      logic [31:0] sv;
      logic [31:0] sm;
      irq_srcs[x].irq_exp(sv, sm);
      sm   = sm & 32'h0000_0FC0;
      v    = (v & ~sm) | (sv & sm);
      mask = mask | sm;
    end
    for (int b = 0; b < 3; b++) begin
      bit any1;
      bit all0;
      any1 = 1'b0;
      all0 = 1'b1;
      for (int d = 0; d < NUM_PD; d++) begin
        int x;
        x = dom_bit(d, 3 + b);
        if (x == 1) any1 = 1'b1;
        if (x != 0) all0 = 1'b0;
      end
      v[b] = any1;
      if (!any1 && !all0) mask[b] = 1'b0;
    end
  endfunction

  // Expected read data; mask 0 bits are not compared (values that depend on pins or timing, or on
  // which of several allowed states the design is in).
  function bit read(logic [15:0] addr, output logic [31:0] v, output logic [31:0] mask);
    arp_reg_model::cls_e  c;
    arp_reg_model::kind_e k;
    int unsigned          i;
    regs.decode(addr, c, k, i);
    v    = '0;
    mask = 32'hFFFF_FFFF;
    if (c == arp_reg_model::C_UNMAPPED) begin
      mask = '0;
      return 1'b1;
    end
    case (k)
      arp_reg_model::K_ID: v = ID_VALUE;
      arp_reg_model::K_CONFIG0: v = {8'(NUM_RST), 8'(NUM_CLK), 8'(NUM_SLOT), 8'(NUM_PD)};
      arp_reg_model::K_CONFIG1:
      v = {
        4'd0, 4'(QDEPTH), 8'(NUM_WAKE), 4'(NUM_BRIDGE), 4'(NUM_SENSOR), 4'(NUM_DVFS), 4'(NUM_PLL)
      };
      arp_reg_model::K_IRQ_RAW: irq_raw_exp(v, mask);
      arp_reg_model::K_IRQ_STATUS: begin
        irq_raw_exp(v, mask);
        v = v & regs.get_rw(REG_IRQ_EN);
      end
      arp_reg_model::K_PD_DONE, arp_reg_model::K_PD_DENY, arp_reg_model::K_PD_FAULT: begin
        int w;
        w = (k == arp_reg_model::K_PD_DONE) ? 0 : ((k == arp_reg_model::K_PD_DENY) ? 1 : 2);
        for (int d = 0; d < NUM_PD; d++) begin
          int x;
          x = dom_bit(d, w);
          if (x < 0) mask[d] = 1'b0;
          else v[d] = x[0];
        end
      end
      arp_reg_model::K_PD_WAKE: mask = '0;  // predicted after the read completes (read_post)
      arp_reg_model::K_WAKE_IN: mask = '0;
      arp_reg_model::K_INRUSH_STATUS: v = '0;
      arp_reg_model::K_DEP_STATUS: v = {30'd0, dep_refused, 1'b0};
      arp_reg_model::K_RST_REASON: v = 32'h1;
      arp_reg_model::K_RST_STATUS: begin
        for (int r = 0; r < NUM_RST; r++) begin
          v[r] = (hyp[rst_pd(r)][0].mode == 3) &&
              !regs.get_rw(regs.rst_addr(r)) [RST_CFG_SW_ASSERT];
          // In FAULT the reset holds its level at the timeout, which the model does not know
          if (hyp[rst_pd(r)][0].fault) mask[r] = 1'b0;
        end
      end
      arp_reg_model::K_SYS_RST, arp_reg_model::K_PD_REQ, arp_reg_model::K_PD_FAULT_CLR,
      arp_reg_model::K_PLL_CMD, arp_reg_model::K_DVFS_REQ, arp_reg_model::K_DVFS_CMD,
      arp_reg_model::K_TH_TRIG:
      v = '0;
      arp_reg_model::K_PD_STATUS: begin
        // Bits on which every state agrees are compared; the others drop states after the read
        logic [31:0] v0;
        logic [31:0] m0;
        pd_status(i, hyp[i][0], v0, m0);
        v    = v0;
        mask = m0;
        foreach (hyp[i][j]) begin
          logic [31:0] vj;
          logic [31:0] mj;
          pd_status(i, hyp[i][j], vj, mj);
          mask = mask & mj & ~(vj ^ v0);
        end
      end
      arp_reg_model::K_PD_DEP: v = parents[i];
      arp_reg_model::K_CLK_STATUS: begin
        logic [31:0] cfg;
        bit          on;
        cfg                  = regs.get_rw(regs.clk_addr(i, CLK_CFG));
        on                   = (hyp[clk_pd(i)][0].mode == 3);
        v[CLK_ST_GATE_OPEN]  = on;
        v[CLK_ST_QREQN]      = on;
        v[CLK_ST_BUSY]       = 1'b0;
        v[CLK_ST_SRC_LSB+:4] = (cfg[3:0] > NUM_PLL) ? 4'd0 : cfg[3:0];
        v[CLK_ST_DIV_LSB+:4] = cfg[7:4];
        mask                 = 32'h0000_0FF7;
      end
      arp_reg_model::K_RST_CFG: begin
        v                   = regs.get_rw(addr);
        v[RST_CFG_RELEASED] = (hyp[rst_pd(i)][0].mode == 3) && !v[RST_CFG_SW_ASSERT];
        if (hyp[rst_pd(i)][0].fault) mask[RST_CFG_RELEASED] = 1'b0;
      end
      arp_reg_model::K_PD_DEVCH_TO, arp_reg_model::K_PD_TO_SLOT: begin
        // No device channel timeout is reported while no timeout was ever programmed
        if (devto_armed) mask = '0;
      end
      arp_reg_model::K_PLL_EVT, arp_reg_model::K_PLL_STATUS, arp_reg_model::K_DVFS_STATUS,
      arp_reg_model::K_DVFS_EVT, arp_reg_model::K_TH_STATUS, arp_reg_model::K_TH_EVT0,
      arp_reg_model::K_TH_EVT1, arp_reg_model::K_TS_STATUS:
      // Status and events of the PLL, DVFS and thermal units: predicted by their own tests
      mask = '0;
      default: v = regs.get_rw(addr);
    endcase
    return 1'b0;
  endfunction

  // A read completed with data: drops the states its value contradicts. Returns 0 when no state
  // of some domain matches (the caller reports the mismatch).
  function bit read_done(logic [15:0] addr, logic [31:0] data);
    arp_reg_model::cls_e  c;
    arp_reg_model::kind_e k;
    int unsigned          i;
    bit                   ok;
    ok = 1'b1;
    regs.decode(addr, c, k, i);
    case (k)
      arp_reg_model::K_PD_STATUS: begin
        arp_dom_hyp o[$];
        foreach (hyp[i][j]) begin
          logic [31:0] vj;
          logic [31:0] mj;
          pd_status(i, hyp[i][j], vj, mj);
          if (((vj ^ data) & mj) == 0) o.push_back(hyp[i][j]);
        end
        if (o.size() == 0) ok = 1'b0;
        else hyp[i] = o;
      end
      arp_reg_model::K_PD_DONE, arp_reg_model::K_PD_DENY, arp_reg_model::K_PD_FAULT: begin
        int w;
        w = (k == arp_reg_model::K_PD_DONE) ? 0 : ((k == arp_reg_model::K_PD_DENY) ? 1 : 2);
        for (int d = 0; d < NUM_PD; d++) keep_bit(d, w, data[d], ok);
      end
      arp_reg_model::K_IRQ_RAW: begin
        // A bit read as zero: no domain's event set it since the clear
        for (int b = 0; b < 3; b++) begin
          if (!data[b]) for (int d = 0; d < NUM_PD; d++) keep_bit(d, 3 + b, 1'b0, ok);
        end
        foreach (irq_srcs[x]) irq_srcs[x].irq_read(data);
      end
      default: ;
    endcase
    return ok;
  endfunction

  // Expected bits of a read (command n) that depend on when it sampled: the wake event bits of
  // PD_WAKE and IRQ_RAW / IRQ_STATUS bit 5. Called once the read has completed on APB.
  function void read_post(logic [15:0] addr, int n, output logic [31:0] v,
                          output logic [31:0] mask);
    arp_reg_model::cls_e  c;
    arp_reg_model::kind_e k;
    int unsigned          i;
    longint               x_lo;
    longint               x_hi;
    bit                   b;
    bit                   known;
    regs.decode(addr, c, k, i);
    v    = '0;
    mask = '0;
    x_lo = cmd_lo(n);
    x_hi = cmd_done[n];
    case (k)
      arp_reg_model::K_PD_WAKE: begin
        for (int d = 0; d < NUM_PD; d++) begin
          wake.expect_bit(d, x_lo, x_hi, b, known);
          v[d]    = b;
          mask[d] = known;
        end
        for (int d = NUM_PD; d < 32; d++) mask[d] = 1'b1;
      end
      arp_reg_model::K_IRQ_RAW, arp_reg_model::K_IRQ_STATUS: begin
        wake.expect_bit(NUM_PD, x_lo, x_hi, b, known);
        if (k == arp_reg_model::K_IRQ_STATUS) b = b && regs.get_rw(REG_IRQ_EN) [IRQ_WAKE];
        v[IRQ_WAKE]    = b;
        mask[IRQ_WAKE] = known;
      end
      default: ;
    endcase
  endfunction

  function void keep_bit(int unsigned d, int which, bit val, inout bit ok);
    arp_dom_hyp o[$];
    foreach (hyp[d][j]) if (hyp_bit(hyp[d][j], which) == val) o.push_back(hyp[d][j]);
    if (o.size() == 0) ok = 1'b0;
    else hyp[d] = o;
  endfunction
endclass
