// Reference model, register reads: the expected value of every register of the register section
// with the mask of the bits predicted (values that depend on pins or timing, or on which of several
// allowed states the design is in, are not compared); after a read completes, the states its value
// contradicts are dropped; and the bits that depend on when the read sampled (the wake event bits)
// are predicted from the read's own window.
class arp_ref_reads;

  arp_ref_model       m;
  // Bounds of the timestamp a WK_TS_LO or WK_TS_NS_LO read may return (from its window)
  longint             ts_min;
  longint             ts_max;

  // CLK_STATUS (registers: CLK_STATUS; clock controller, source and divider; clock generator).
  // A read shows every CLK_CFG write executed before it (the register section's read behind a
  // command): change in flight high ("offered, in flight, or a target not yet in use"), or low
  // with the written source and ratio in use. A change is offered once the channel's previous
  // one is complete and ends within a bound of the clock's source periods (clk_chg_bound); so a
  // read that executes after the bound of every write before it sees change in flight low and the
  // last written setting in use, and a read inside a bound sees in use one of the settings
  // written since the last one certainly complete (the channel updates in use only when a change
  // completes, and takes the target current when it offers, so settings may be skipped, never
  // reordered). Per clock: [0] the setting certainly in use, then every CLK_CFG write since, in
  // APB order ({ratio minus one, source with a value above NUM_PLL as 0}) with its command
  // number.
  logic         [7:0] clk_set_q    [NUM_CLK][$];
  int                 clk_cmd_q    [NUM_CLK][$];
  // The CLK_STATUS read being compared (read_post to read_done): clock, and the first and last
  // index of clk_set_q whose setting it may show in use (-1: no read pending)
  int                 clk_rd_c;
  int                 clk_rd_first;
  int                 clk_rd_last;
  // Fixed aon_clk cycles of one change outside its waits on source edges (clock controller and
  // generator microarchitecture): the register to the channel's compare, the offer flop, the
  // generator's capture in IDLE, DONE, cfg_ready, the channel's in-use update, the status
  // register. Per wait on edges: the arp_sync2 back to aon_clk (three edges with late
  // resolution) and the sequencer's compare. Before a switch: SW_START, at most three cycles.
  localparam int CLK_FIX = 7;
  localparam int CLK_SYNC = 4;
  localparam int CLK_SW_START = 3;

  // Reads compared (counted once the read has matched): CLK_STATUS with every change certainly
  // complete, CLK_STATUS inside a change's window, PD_STATUS busy from a transition at the pins;
  // the clock or domain of such a read between read_post and read_done (-1 none)
  int unsigned n_clk_settled;
  int unsigned n_clk_window;
  int unsigned n_busy_pins;
  int          clk_cert_c;
  int          busy_pin_d;
  // Earliest execute cycle of the PD_STATUS read being compared (read_post to read_done), -1 none
  longint      pd_rd_lo;
  // Software reset release (RST_CFG [8] written 0 after 1): command number of the last one per
  // reset domain (-1 none)
  int          rst_rel_cmd   [NUM_RST];

  function new(arp_ref_model m);
    this.m = m;
    reset();
  endfunction

  function void reset();
    for (int c = 0; c < NUM_CLK; c++) begin
      clk_set_q[c] = '{8'h00};
      clk_cmd_q[c] = '{-1};
    end
    clk_rd_c   = -1;
    clk_cert_c = -1;
    busy_pin_d = -1;
    pd_rd_lo   = -1;
    foreach (rst_rel_cmd[r]) rst_rel_cmd[r] = -1;
  endfunction

  // An RST_CFG write of reset domain r (command n) from old_v to new_v
  function void rst_cfg_cmd(int unsigned r, int n, logic [31:0] old_v, logic [31:0] new_v);
    if (old_v[RST_CFG_SW_ASSERT] && !new_v[RST_CFG_SW_ASSERT]) rst_rel_cmd[r] = n;
  endfunction

  // Latest cycle at which the last software release of reset domain r reaches its pin (ack 0) or
  // RST_STATUS and RST_CFG [16] (ack 1), when nothing else holds r and every lower stage not held
  // is released; -1: no release written; INF: the write may not have executed yet. Reset
  // controller microarchitecture, latency of a release: ``held`` falls with the register written
  // in the write's execute cycle, ``assert_q`` at the next edge, ``rst_no`` at the second target
  // clock edge after it (the third with late resolution: arp_rst_sync); then the acknowledge
  // synchronizer (two to three aon_clk edges), the registered ``released_o`` and the status
  // register. The target clock (ungated divider output of clock RST_CLK[r]) at the slowest
  // setting it may have (clk_set_q), plus one cycle of the monitor's sampling. The release rule:
  // a software release of a lower stage that may be in flight when r's executes (its released
  // bit not yet certainly set) is waited for.
  function longint rst_rel_due(int unsigned r, bit ack);
    longint arr;
    real    p;
    int     c;
    int     sr;
    if (rst_rel_cmd[r] < 0) return -1;
    arr = m.cmds.req_hi(rst_rel_cmd[r]);
    if (arr >= arp_ref_cmd_arrival::INF) return arp_ref_cmd_arrival::INF;
    sr = int'(m.regs.get_rw(m.regs.rst_addr(r)) & 32'h7);
    for (int unsigned q = 0; q < NUM_RST; q++) begin
      longint dq;
      if (int'(m.regs.get_rw(m.regs.rst_addr(q)) & 32'h7) >= sr) continue;
      dq = rst_rel_due(q, 1'b1);
      if (dq >= arr) arr = dq;
    end
    if (arr >= arp_ref_cmd_arrival::INF) return arp_ref_cmd_arrival::INF;
    c = rst_clk(r);
    p = 0.0;
    foreach (clk_set_q[c][k]) begin
      real pk;
      pk = real'(src_period_ps(clk_set_q[c][k][3:0])) * (clk_set_q[c][k][7:4] + 1) / AON_PERIOD_PS;
      if (pk > p) p = pk;
    end
    return arr + 3 + longint'($ceil(3.0 * p)) + (ack ? 5 : 0);
  endfunction

  // The released bit of reset domain r may still be low from a software release for a read
  // executing at x_lo or later
  function bit rst_rel_flux(int unsigned r, longint x_lo);
    longint due;
    due = rst_rel_due(r, 1'b1);
    return due >= 0 && x_lo <= due;
  endfunction

  // Longest time, in aon_clk cycles, from the cycle in which a change from setting a to setting
  // b (both {ratio minus one, source}) may be offered to CLK_STATUS showing it complete, every
  // source running at its test bench period. From the clock generator's microarchitecture
  // (bounded progress, running sources): a ratio is applied at the next output period boundary
  // (the divider's ratio-change rule: within one period of the ratio in use, N source cycles,
  // plus one) after the crossing has loaded it (arp_hs_cdc: valid three edges after the accept,
  // four if late; the crossing ready again after about six destination and five source cycles of
  // a previous transfer); a switch within six source cycles of the two sources (taken here as
  // six cycles of the slower); each wait then through its synchronizer back. A ratio increase
  // with a switch runs on the old source before the switch, a decrease on the new source after
  // it, at the old ratio.
  static function longint clk_chg_bound(logic [7:0] a, logic [7:0] b);
    real po;
    real pn;
    real t;
    int  no;
    int  nn;
    po = real'(src_period_ps(a[3:0])) / real'(AON_PERIOD_PS);
    pn = real'(src_period_ps(b[3:0])) / real'(AON_PERIOD_PS);
    no = int'(a[7:4]) + 1;
    nn = int'(b[7:4]) + 1;
    t  = CLK_FIX;
    if (nn != no) begin
      real p;
      p = (nn > no || a[3:0] == b[3:0]) ? po : pn;
      t += (6.0 * p + 5.0) + (4.0 + no + 1.0) * p + CLK_SYNC;
    end
    if (a[3:0] != b[3:0]) t += CLK_SW_START + 6.0 * ((po > pn) ? po : pn) + CLK_SYNC;
    return longint'($ceil(t));
  endfunction

  // A CLK_CFG write of clock c (command n) was issued with setting v (the register's new value)
  function void clk_cfg_cmd(int unsigned c, int n, logic [31:0] v);
    logic [3:0] src;
    src = (v[3:0] > NUM_PLL) ? 4'd0 : v[3:0];
    clk_set_q[c].push_back({v[7:4], src});
    clk_cmd_q[c].push_back(n);
  endfunction

  // Index range of clk_set_q[c] that a read (command n) executing no earlier than cycle x_lo may
  // show in use: first = the last setting whose change is certainly complete by x_lo, last = the
  // last write before the read. Drops the settings before first, which no later read can show.
  function void clk_window(int unsigned c, int n, longint x_lo, output int first, output int last);
    longint due;
    first = 0;
    last  = 0;
    due   = -1;
    for (int k = 1; k < clk_set_q[c].size(); k++) begin
      longint arr;
      longint b;
      if (clk_cmd_q[c][k] >= n) break;
      last = k;
      arr  = m.cmds.req_hi(clk_cmd_q[c][k]);
      if (arr >= arp_ref_cmd_arrival::INF || due >= arp_ref_cmd_arrival::INF) begin
        due = arp_ref_cmd_arrival::INF;
        continue;
      end
      // The change starts once the write has executed and the previous change is complete; it
      // starts from any setting that may be in use then
      b = 0;
      for (int j = first; j < k; j++) begin
        longint bj;
        bj = clk_chg_bound(clk_set_q[c][j], clk_set_q[c][k]);
        if (bj > b) b = bj;
      end
      due = ((arr > due) ? arr : due) + b;
      if (due < x_lo) first = k;
    end
    for (int k = 0; k < first; k++) begin
      void'(clk_set_q[c].pop_front());
      void'(clk_cmd_q[c].pop_front());
    end
    last  = last - first;
    first = 0;
  endfunction

  // Expected PD_STATUS of state h in the settled state; mask: the bits that are compared.
  function void pd_status(int unsigned d, arp_dom_hyp h, output logic [31:0] v,
                          output logic [31:0] mask);
    logic raise;
    logic prdy;
    int   md;
    int   rr;
    rr    = m.dep_raise.raise_read(d);
    raise = (rr == 1);
    prdy  = 1'b1;
    for (int p = 0; p < NUM_PD; p++) if (m.deps.parents[d][p] && m.mon.settled[p] != 3) prdy = 1'b0;
    md                     = (h.mode < 0) ? 0 : h.mode;
    v                      = '0;
    v[PD_ST_CUR_LSB+:2]    = 2'(md);
    v[PD_ST_TGT_LSB+:2]    = 2'(raise ? 3 : (h.q.size() > 0 ? h.q[0] : h.sw_tgt));
    v[PD_ST_BUSY]          = 1'b0;
    v[PD_ST_FAULT]         = h.fault;
    v[PD_ST_RESULT_LSB+:2] = 2'(h.last_result);
    v[PD_ST_QLEVEL_LSB+:4] = 4'(h.q.size());
    v[PD_ST_CLK_IDLE]      = 1'b0;
    v[PD_ST_RAISE]         = raise;
    v[PD_ST_PARENTS_RDY]   = prdy;
    mask                   = 32'h0000_7FFF;
    // A child that may need ON without being ON at the pins: the raise, and so the effective
    // target, not known
    if (rr < 0) begin
      mask[PD_ST_RAISE]      = 1'b0;
      mask[PD_ST_TGT_LSB+:2] = 2'b00;
    end
    // Busy is low for certain only with no transition in flight: a request queued in some state
    // may have been taken by the read's execute cycle (a read right behind a PD_REQ executes
    // five cycles after the push: the register section's ordering rule), before the pins show it
    if (dom_moving(d)) mask[PD_ST_BUSY] = 1'b0;
    if (h.fault) begin
      // In FAULT the settled mode, target and busy bit are not specified: not compared
      v[PD_ST_FSTEP_LSB+:4] = 4'(h.fault_step);
      v[PD_ST_FCODE_LSB+:3] = 3'(h.fault_code);
      mask                  = 32'h007F_0FE0;
      // Except right behind a fault clear: busy (the clear cannot have ended yet)
      if (m.fclr.behind_clear(d)) begin
        v[PD_ST_BUSY]    = 1'b1;
        mask[PD_ST_BUSY] = 1'b1;
      end
      // The step and code while a fault clear's abandon may change them
      if (m.fclr.report_open(d, (pd_rd_lo >= 0) ? pd_rd_lo : m.now)) begin
        mask[PD_ST_FCODE_LSB+2:PD_ST_FSTEP_LSB] = '0;
      end
    end
    // Last result bit 2 (ABORTED) and the abort stage of the last ABORTED result
    if (m.regs.has_pd_abort) begin
      v[15]       = h.last_result[2];
      v[26:24]    = 3'(h.abort_stage);
      mask[15]    = 1'b1;
      mask[26:24] = 3'b111;
    end
    // The cluster domain of a cluster: the effective target depends on the hold when the read
    // sampled (read_post)
    if (m.clu.named(d)) mask[PD_ST_TGT_LSB+:2] = 2'b00;
    // With a system target (or one that fell recently) the effective target is the system's
    // mode: not compared here (the system model checks the domains at the pins)
    if (m.sys.tgt_now(d) != -1) mask[PD_ST_TGT_LSB+:2] = 2'b00;
    // Frozen after the thermal trip: the effective target of a domain is not specified (only the
    // flushed queue is): not compared
    if (m.doms.frozen) mask[PD_ST_TGT_LSB+:2] = 2'b00;
    // Dynamic mode: the target depends on when the read samples (read_post); the queue level is
    // not known while a PD_CTRL write or its flush is in flight
    if (m.dyn.maybe_on(d)) mask[PD_ST_TGT_LSB+:2] = 2'b00;
    if (m.dyn.in_flux(d)) mask[PD_ST_QLEVEL_LSB+:4] = 4'h0;
    // A debug hold (or one that fell lately): the effective target is ON above the own target
    if (m.dbg.hold_maybe(d, m.now - 4)) mask[PD_ST_TGT_LSB+:2] = 2'b00;
  endfunction

  // A transition of domain d may be in flight while a read samples: a record is open at the pins
  // or a request is queued in some state. Its reset domains are then released or held by the
  // transition's progress (released before the record closes going up, asserted after the clock
  // stop going down), and its clocks stopped or opened by its steps, which the settled mode does
  // not tell.
  function bit dom_moving(int unsigned d);
    if (m.mon.settled[d] < 0) return 1'b1;
    foreach (m.doms.hyp[d][j]) if (m.doms.hyp[d][j].q.size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  // Expected read data; mask 0 bits are not compared (values that depend on pins or timing, or on
  // which of several allowed states the design is in). Returns the expected PSLVERR.
  function bit read(logic [15:0] addr, output logic [31:0] v, output logic [31:0] mask);
    arp_reg_model::cls_e  c;
    arp_reg_model::kind_e k;
    int unsigned          i;
    m.regs.decode(addr, c, k, i);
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
      arp_reg_model::K_IRQ_RAW: m.evts.irq_raw_exp(v, mask);
      arp_reg_model::K_IRQ_STATUS: begin
        m.evts.irq_raw_exp(v, mask);
        v = v & m.regs.get_rw(REG_IRQ_EN);
      end
      arp_reg_model::K_PD_DONE, arp_reg_model::K_PD_DENY, arp_reg_model::K_PD_FAULT: begin
        int w;
        w = (k == arp_reg_model::K_PD_DONE) ? 0 : ((k == arp_reg_model::K_PD_DENY) ? 1 : 2);
        for (int d = 0; d < NUM_PD; d++) begin
          int x;
          x = m.evts.dom_bit(d, w);
          if (x < 0) mask[d] = 1'b0;
          else v[d] = x[0];
        end
      end
      arp_reg_model::K_PD_WAKE: mask = '0;  // predicted after the read completes (read_post)
      arp_reg_model::K_WAKE_IN: mask = '0;
      arp_reg_model::K_INRUSH_STATUS: begin
        // [9:0] is the weight charging at the read: zero only with no transition at the pins
        // and none requested; a read under power traffic compares only [31:10]
        v = '0;
        for (int d = 0; d < NUM_PD; d++) begin
          bit busy;
          busy = (m.mon.settled[d] < 0) || m.dyn.maybe_on(d);
          foreach (m.doms.hyp[d][j]) if (m.doms.hyp[d][j].q.size() > 0) busy = 1'b1;
          if (busy) mask[9:0] = '0;
        end
      end
      arp_reg_model::K_DEP_STATUS: v = {30'd0, m.deps.dep_refused, 1'b0};
      arp_reg_model::K_RST_REASON: v = 32'h1;
      arp_reg_model::K_RST_STATUS: begin
        for (int r = 0; r < NUM_RST; r++) begin
          v[r] = (m.doms.hyp[rst_pd(r)][0].mode == 3) &&
              !m.regs.get_rw(m.regs.rst_addr(r)) [RST_CFG_SW_ASSERT];
          // In FAULT the reset holds its level at the timeout, which the model does not know
          if (m.doms.hyp[rst_pd(r)][0].fault || dom_moving(rst_pd(r))) mask[r] = 1'b0;
          // Behind a software release: released once the release and its acknowledge are done
          if (rst_rel_flux(r, m.now + arp_ref_cmd_arrival::ARR_MIN)) mask[r] = 1'b0;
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
        pd_status(i, m.doms.hyp[i][0], v0, m0);
        v    = v0;
        mask = m0;
        foreach (m.doms.hyp[i][j]) begin
          logic [31:0] vj;
          logic [31:0] mj;
          pd_status(i, m.doms.hyp[i][j], vj, mj);
          mask = mask & mj & ~(vj ^ v0);
        end
      end
      arp_reg_model::K_PD_DEP: v = m.deps.parents[i];
      arp_reg_model::K_CLK_STATUS: begin
        logic [31:0] cfg;
        bit          on;
        cfg                  = m.regs.get_rw(m.regs.clk_addr(i, CLK_CFG));
        on                   = (m.doms.hyp[clk_pd(i)][0].mode == 3);
        v[CLK_ST_GATE_OPEN]  = on;
        v[CLK_ST_QREQN]      = on;
        v[CLK_ST_BUSY]       = 1'b0;
        v[CLK_ST_SRC_LSB+:4] = (cfg[3:0] > NUM_PLL) ? 4'd0 : cfg[3:0];
        v[CLK_ST_DIV_LSB+:4] = cfg[7:4];
        mask                 = 32'h0000_0FF7;
        // While the clock's domain may have a transition in flight, the gate and QREQn follow
        // its clock steps (stop, open), at cycles the model does not know (as RST_CFG [16])
        if (dom_moving(clk_pd(i))) mask[CLK_ST_QREQN:CLK_ST_GATE_OPEN] = '0;
        // Change in flight and the setting in use: from the read's window (read_post, read_done)
        mask[CLK_ST_BUSY]                     = 1'b0;
        mask[CLK_ST_DIV_LSB+3:CLK_ST_SRC_LSB] = '0;
      end
      arp_reg_model::K_RST_CFG: begin
        v                   = m.regs.get_rw(addr);
        v[RST_CFG_RELEASED] = (m.doms.hyp[rst_pd(i)][0].mode == 3) && !v[RST_CFG_SW_ASSERT];
        if (m.doms.hyp[rst_pd(i)][0].fault || dom_moving(rst_pd(i))) mask[RST_CFG_RELEASED] = 1'b0;
        if (rst_rel_flux(i, m.now + arp_ref_cmd_arrival::ARR_MIN)) mask[RST_CFG_RELEASED] = 1'b0;
      end
      arp_reg_model::K_PD_DEVCH_TO, arp_reg_model::K_PD_TO_SLOT, arp_reg_model::K_PD_FCLR_DONE,
      arp_reg_model::K_PD_FCLR_FAIL:
      // Set by device channel timeouts or fault clear outcomes at a cycle known within a window:
      // read_post
      mask = '0;
      arp_reg_model::K_PLL_EVT, arp_reg_model::K_PLL_STATUS, arp_reg_model::K_DVFS_STATUS,
      arp_reg_model::K_DVFS_EVT, arp_reg_model::K_TH_STATUS, arp_reg_model::K_TH_EVT0,
      arp_reg_model::K_TH_EVT1, arp_reg_model::K_TS_STATUS:
      // Status and events of the PLL, DVFS and thermal units: predicted by their own tests
      mask = '0;
      // The timer and debug ranges: predicted by the register model at the read's execute
      // cycle, once the read has completed (read_post); the timestamp also against the read's
      // window (read_done)
      arp_reg_model::K_WK_TS_LO, arp_reg_model::K_WK_TS_NS_LO, arp_reg_model::K_WK_TS_HI,
      arp_reg_model::K_WK_TS_NS_HI, arp_reg_model::K_WK_CTRL, arp_reg_model::K_WK_VAL_LO,
      arp_reg_model::K_WK_VAL_HI, arp_reg_model::K_WK_IVAL, arp_reg_model::K_WK_MASK,
      arp_reg_model::K_WK_EVT, arp_reg_model::K_DBG_REQ, arp_reg_model::K_DBG_ACK,
      arp_reg_model::K_DBG_EVT:
      mask = '0;
      // System state controller: its model
      arp_reg_model::K_SYS_STATUS, arp_reg_model::K_SYS_PARTIAL, arp_reg_model::K_SYS_COUNT,
      arp_reg_model::K_SYS_EVT:
      m.sys.read(k, addr, v, mask);
      default: v = m.regs.get_rw(addr);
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
    m.regs.decode(addr, c, k, i);
    case (k)
      arp_reg_model::K_PD_STATUS: begin
        arp_dom_hyp o[$];
        if (busy_pin_d == int'(i)) n_busy_pins++;
        busy_pin_d = -1;
        foreach (m.doms.hyp[i][j]) begin
          logic [31:0] vj;
          logic [31:0] mj;
          pd_status(i, m.doms.hyp[i][j], vj, mj);
          if (((vj ^ data) & mj) == 0) o.push_back(m.doms.hyp[i][j]);
        end
        if (o.size() == 0) ok = 1'b0;
        else begin
          m.doms.hyp[i] = o;
          m.trans.stage_read(i);
        end
        pd_rd_lo = -1;
      end
      arp_reg_model::K_PD_DONE, arp_reg_model::K_PD_DENY, arp_reg_model::K_PD_FAULT: begin
        int w;
        w = (k == arp_reg_model::K_PD_DONE) ? 0 : ((k == arp_reg_model::K_PD_DENY) ? 1 : 2);
        for (int d = 0; d < NUM_PD; d++) m.evts.keep_bit(d, w, data[d], ok);
      end
      arp_reg_model::K_IRQ_RAW:  m.evts.irq_raw_read(data, ok);
      arp_reg_model::K_CL_COUNT: if (!m.clu.read_done(k, data)) ok = 1'b0;
      arp_reg_model::K_CLK_STATUS: begin
        if (clk_cert_c == int'(i)) n_clk_settled++;
        clk_cert_c = -1;
        if (!clk_read_done(i, data)) ok = 1'b0;
      end
      arp_reg_model::K_WK_TS_LO, arp_reg_model::K_WK_TS_NS_LO: begin
        // Until the test bench's jump moves the counter away from the count since reset
        if (!m.regs.wk_jumped && (longint'(data) < ts_min || longint'(data) > ts_max)) begin
          ok = 1'b0;
          $error("READ 0x%04h: timestamp %0d outside %0d to %0d (the read's window)", addr, data,
                 ts_min, ts_max);
        end
      end
      default:                   ;
    endcase
    return ok;
  endfunction

  // A CLK_STATUS read of clock c inside the window of a change: change in flight low with the
  // last written setting in use, or high with in use one of the settings the window allows
  function bit clk_read_done(int unsigned c, logic [31:0] data);
    logic [7:0] use_v;
    bit         ok;
    if (clk_rd_c != int'(c)) return 1'b1;
    clk_rd_c = -1;
    n_clk_window++;
    use_v = {data[CLK_ST_DIV_LSB+:4], data[CLK_ST_SRC_LSB+:4]};
    ok    = 1'b0;
    if (!data[CLK_ST_BUSY]) ok = (use_v == clk_set_q[c][clk_rd_last]);
    else for (int k = clk_rd_first; k <= clk_rd_last; k++) if (use_v == clk_set_q[c][k]) ok = 1'b1;
    if (!ok) begin
      string s;
      s = "";
      for (int k = clk_rd_first; k <= clk_rd_last; k++) begin
        s = {s, $sformatf(" %0d/%0d", clk_set_q[c][k][3:0], clk_set_q[c][k][7:4] + 1)};
      end
      $error(
          "%s",
          $sformatf(
              {"READ CLK_STATUS of clock %0d: 0x%08h (change in flight %0b, source %0d ratio %0d ",
               "in use), allowed in use (source/ratio, the last the target):%s"}, c, data,
                data[CLK_ST_BUSY], use_v[3:0], use_v[7:4] + 1, s));
    end
    return ok;
  endfunction

  // The pins show a transition of domain d in progress from before x_lo until now: the domain's
  // record opened at least one cycle before the read's earliest execute cycle and is still open.
  // The policy unit is then in ENTRY, SEQ or EXIT (every control the pins show in a record moves
  // only by its device channel and sequencer requests, which it raises in those states and which
  // complete before it leaves them). Not in FAULT or a fault clear (busy not specified there, and a
  // clear waiting in the exit state shows one cycle with busy low), after the thermal trip, or in
  // a system reset.
  function bit busy_at_pins(int unsigned d, longint x_lo);
    if (m.mon.rec[d] == null || m.mon.rec[d].t_open + 1 > x_lo) return 1'b0;
    if (m.mon.sb.fault_expect[d] || m.mon.sb.fault_clr_pend[d] || m.mon.sb.sys_rst_active) begin
      return 1'b0;
    end
    if (m.doms.frozen) return 1'b0;
    foreach (m.doms.hyp[d][j]) if (m.doms.hyp[d][j].fault) return 1'b0;
    return 1'b1;
  endfunction

  // Expected bits of a read (command n) that depend on when it sampled: the wake event bits of
  // PD_WAKE and IRQ_RAW / IRQ_STATUS bit 5, IRQ_RAW bits 6 to 14, the device channel timeout
  // registers and the fault clear outcome registers, and the effective target of PD_STATUS in
  // dynamic mode (compared when the own target had one value over the read's window); every
  // register of the timer and debug ranges (the register model's value at the read's execute
  // cycle). Called once the read has completed on APB.
  function void read_post(logic [15:0] addr, int n, output logic [31:0] v,
                          output logic [31:0] mask);
    arp_reg_model::cls_e  c;
    arp_reg_model::kind_e k;
    int unsigned          i;
    longint               x_lo;
    longint               x_hi;
    bit                   b;
    bit                   known;
    m.regs.decode(addr, c, k, i);
    v    = '0;
    mask = '0;
    x_lo = m.cmds.cmd_lo(n);
    x_hi = m.cmds.cmd_done[n];
    case (k)
      arp_reg_model::K_PD_WAKE: begin
        for (int d = 0; d < NUM_PD; d++) begin
          m.wake.expect_bit(d, x_lo, x_hi, b, known);
          v[d]    = b;
          mask[d] = known;
        end
        for (int d = NUM_PD; d < 32; d++) mask[d] = 1'b1;
      end
      arp_reg_model::K_IRQ_RAW, arp_reg_model::K_IRQ_STATUS: begin
        logic [31:0] uv;
        logic [31:0] um;
        m.wake.expect_bit(NUM_PD, x_lo, x_hi, b, known);
        v[IRQ_WAKE]    = b;
        mask[IRQ_WAKE] = known;
        m.unit_irq.expect_bits(x_lo, x_hi, uv, um);
        v    = v | (uv & um);
        mask = mask | um;
        m.devto.irq_read(x_lo, x_hi, b, known);
        v[IRQ_DEVCH_TO]    = b;
        mask[IRQ_DEVCH_TO] = known;
        m.fclr.irq_read(x_lo, x_hi, uv, um);
        v    = v | (uv & um);
        mask = mask | um;
        if (m.regs.has_cluster && m.clu.used) begin
          m.clu.irq_bit(x_lo, x_hi, b, known);
          v[IRQ_CLUSTER]    = b;
          mask[IRQ_CLUSTER] = known;
        end
        if (k == arp_reg_model::K_IRQ_STATUS) v = v & m.regs.get_rw(REG_IRQ_EN);
      end
      arp_reg_model::K_PD_DEVCH_TO: begin
        m.devto.dom_read(x_lo, x_hi, v, mask);
        for (int d = NUM_PD; d < 32; d++) mask[d] = 1'b1;
      end
      arp_reg_model::K_PD_TO_SLOT: m.devto.slot_read(i, x_lo, x_hi, v, mask);
      arp_reg_model::K_WK_TS_LO, arp_reg_model::K_WK_TS_NS_LO: begin
        // T counts from 0 in the first cycle after the power-on reset's synchronized release, which
        // follows the pin's release (m.por_t) by the reset synchronizer's 2 to 3 cycles; the read
        // executes within its window: allow one more cycle either side
        ts_min = x_lo - m.por_t - 4;
        ts_max = x_hi - m.por_t;
        void'(m.regs.live_read(addr, v, mask));
      end
      // The other registers of the timer and debug ranges, at the read's execute cycle
      arp_reg_model::K_WK_TS_HI, arp_reg_model::K_WK_TS_NS_HI, arp_reg_model::K_WK_CTRL,
      arp_reg_model::K_WK_VAL_LO, arp_reg_model::K_WK_VAL_HI, arp_reg_model::K_WK_IVAL,
      arp_reg_model::K_WK_MASK, arp_reg_model::K_WK_EVT, arp_reg_model::K_DBG_REQ,
      arp_reg_model::K_DBG_ACK, arp_reg_model::K_DBG_EVT:
      void'(m.regs.live_read(addr, v, mask));
      arp_reg_model::K_CL_STATUS, arp_reg_model::K_CL_MDOWN, arp_reg_model::K_CL_COUNT,
      arp_reg_model::K_CL_EVT:
      m.clu.read_post(k, i, x_lo, x_hi, v, mask);
      arp_reg_model::K_PD_FCLR_DONE, arp_reg_model::K_PD_FCLR_FAIL: begin
        m.fclr.dom_read(k == arp_reg_model::K_PD_FCLR_FAIL, x_lo, x_hi, v, mask);
        for (int d = NUM_PD; d < 32; d++) mask[d] = 1'b1;
      end
      arp_reg_model::K_CLK_STATUS: begin
        int first;
        int last;
        clk_cert_c = -1;
        clk_window(i, n, x_lo, first, last);
        clk_rd_c     = int'(i);
        clk_rd_first = first;
        clk_rd_last  = last;
        // Every write before the read certainly complete: change in flight low, its setting
        if (first == last) begin
          v[CLK_ST_BUSY]                        = 1'b0;
          v[CLK_ST_SRC_LSB+:4]                  = clk_set_q[i][last][3:0];
          v[CLK_ST_DIV_LSB+:4]                  = clk_set_q[i][last][7:4];
          mask[CLK_ST_BUSY]                     = 1'b1;
          mask[CLK_ST_DIV_LSB+3:CLK_ST_SRC_LSB] = '1;
          clk_rd_c                              = -1;
          clk_cert_c                            = int'(i);
        end
      end
      arp_reg_model::K_PD_STATUS: begin
        int t;
        // Busy (the policy unit's state ENTRY, SEQ, EXIT or FCLR: its microarchitecture's status)
        // while the pins show the domain's transition in progress over the read's whole window
        busy_pin_d = -1;
        pd_rd_lo   = x_lo;
        if (busy_at_pins(i, x_lo)) begin
          v[PD_ST_BUSY]    = 1'b1;
          mask[PD_ST_BUSY] = 1'b1;
          busy_pin_d       = int'(i);
        end
        // In FAULT behind a fault clear: busy while the clear certainly goes on, low once its
        // abandon is certainly over
        m.fclr.busy_read(i, n, x_lo, x_hi, b, known);
        if (known) begin
          v[PD_ST_BUSY]    = b;
          mask[PD_ST_BUSY] = 1'b1;
        end
        // A cluster domain in software mode: the own target (every state agreeing) lowered by a
        // hold that was certainly high, or certainly low, over the read's window
        if (m.clu.named(
                i
            ) && !m.dyn.maybe_on(
                i
            ) && !m.doms.emg[i] && !m.doms.frozen && m.mon.rec[i] == null) begin
          bit         hmb;
          bit         hsr;
          logic [3:0] hmd;
          int         own;
          own = -1;
          foreach (m.doms.hyp[i][j]) begin
            int o;
            o = (m.doms.hyp[i][j].q.size() > 0) ? m.doms.hyp[i][j].q[0] : m.doms.hyp[i][j].sw_tgt;
            if (m.doms.hyp[i][j].fault) o = -2;
            if (own == -1) own = o;
            else if (own != o) own = -2;
          end
          m.clu.hold_window(i, x_lo, x_hi, hmb, hsr, hmd);
          if (own >= 0 && (!hmb || (hsr && $countones(
                  hmd
              ) == 1)) && m.dep_raise.raise_read(
                  i
              ) >= 0) begin
            if (hsr) for (int q = 0; q < 3; q++) if (hmd[q] && own > q) own = q;
            v[PD_ST_TGT_LSB+:2]    = 2'(m.dep_raise.raised_at_pins(i) ? 3 : own);
            mask[PD_ST_TGT_LSB+:2] = 2'b11;
          end
        end
        t = (m.dyn.maybe_on(i) && !m.clu.named(i)) ? m.dyn.read_target(i, x_lo, x_hi) : -1;
        if (m.dbg.hold_maybe(i, x_lo - 4)) t = -1;
        if (t >= 0 && !m.doms.emg[i] && !m.doms.frozen && m.mon.rec[i] == null &&
            m.dep_raise.raise_read(
                i
            ) >= 0) begin
          v[PD_ST_TGT_LSB+:2]    = 2'(m.dep_raise.raised_at_pins(i) ? 3 : t);
          mask[PD_ST_TGT_LSB+:2] = 2'b11;
        end
      end
      default: ;
    endcase
  endfunction
endclass
