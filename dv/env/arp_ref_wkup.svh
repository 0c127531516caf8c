// Cycle-exact reference model of the wake-up timer (specification: wake-up timer, timestamp,
// comparators rules 1 to 6, events and interrupt, registers of range 10, timing). Its inputs,
// per aon_clk cycle, are the ones the rules are written on: the unit's reset, the register
// strobes of range 10 (they come out of the register block's execute stage a variable number of
// cycles after their APB transfer), the comparator attributes (SEC_WKUP_NS) and the power-domain
// attributes, and the test bench's timestamp jump. From them it follows the timestamp T from 0 in
// the first cycle after reset, the compare on the previous cycle's timestamp, one-shot and
// periodic comparators with the software write rules, the snapshots of both timestamp pairs and
// the event registers. Checked every cycle: the timestamp pair, the match, late and wake pulses,
// the range's event bits and the read data of every read strobe (in the cycle after it). The
// value of each read is kept for the comparison of its APB transfer (check_apb). With irq_chk
// set by a test whose IRQ_EN holds only WKUP and DBG, the interrupt lines are compared with the
// pending bits of both sources (set in the cycle after their event pulse, in the bank of the
// instance's attribute in that cycle).
class arp_ref_wkup;
  localparam int unsigned NC = NUM_WKUP_CMP;
  localparam logic [9:0] OFF_TS_LO = 10'h000;
  localparam logic [9:0] OFF_TS_HI = 10'h004;
  localparam logic [9:0] OFF_TS_NS_LO = 10'h008;
  localparam logic [9:0] OFF_TS_NS_HI = 10'h00C;
  localparam logic [9:0] CMP_BASE = 10'h040;
  localparam int unsigned CMP_STRIDE = 32;
  localparam logic [4:0] C_CTRL = 5'h00;
  localparam logic [4:0] C_VAL_LO = 5'h04;
  localparam logic [4:0] C_VAL_HI = 5'h08;
  localparam logic [4:0] C_IVAL = 5'h0C;
  localparam logic [4:0] C_MASK = 5'h10;
  localparam logic [4:0] C_EVT = 5'h14;
  // Interrupt sources (register section): 21 WKUP, 22 DBG
  localparam int unsigned SRC_WKUP = 21;
  localparam int unsigned SRC_DBG = 22;

  typedef struct {
    logic [9:0]  off;
    logic [31:0] data;
    longint      t;
    bit          used;
  } rd_rec_t;

  virtual arp_pmu_intf vif;
  arp_coverage cov;
  arp_reg_model regs;  // the register model's live registers of range 10 (wk_cycle), if set
  // Timestamp and snapshots (values in the current cycle)
  bit run;  // out of reset: the first cycle taken
  longint t;  // cycles since the first cycle after reset
  logic [63:0] T;
  logic [63:0] TP;
  logic [31:0] snap_s;
  logic [31:0] snap_ns;
  // Comparator registers
  bit E[NC];
  bit P[NC];
  logic [63:0] V[NC];
  logic [31:0] I[NC];
  logic [NUM_PD-1:0] M[NC];
  logic [1:0] EVT[NC];
  // Inputs of the previous cycle
  bit p_wr;
  bit p_rd;
  logic [9:0] p_addr;
  logic [3:0] p_strb;
  logic [31:0] p_wdata;
  logic [NC-1:0] p_ns;
  logic [NUM_PD-1:0] p_pd_ns;
  logic [NC-1:0] p_match;
  logic [NC-1:0] p_late;
  // Outputs expected in the current cycle
  logic [NC-1:0] x_match;
  logic [NC-1:0] x_late;
  logic [NUM_PD-1:0] x_wake;
  bit x_rd;
  logic [31:0] x_rdata;
  logic [9:0] x_roff;
  rd_rec_t rds[$];  // read strobes not yet taken by an APB read
  // Interrupt lines (both sources): pending bits and the enables the test wrote
  bit irq_chk;
  logic [31:0] en_s;
  logic [31:0] en_ns;
  logic [NC-1:0] pend_wk;
  logic [NUM_PD-1:0] pend_dbg;
  logic [NUM_PD-1:0] p_dbg_evt;
  // Counts
  int unsigned n_errors;
  int unsigned max_print;
  int unsigned n_match[NC];
  int unsigned n_checked;
  longint last_match_t[NC];
  longint first_match_t[NC];
  longint match_t[NC][$];  // cycles of the latest matches (up to 256)
  bit match_late[NC][$];
  longint wr_t[NC];  // cycle of the last write strobe to comparator j's block
  longint carry_t;  // last cycle whose low word is 0 (the cycle after a carry)
  longint lo_rd_t[2];  // cycle of the last LO read of each pair (0 secure, 1 non-secure)
  logic [63:0] lo_rd_T[2];
  // Cover points
  int unsigned c_oneshot;
  int unsigned c_periodic;
  int unsigned c_past;
  int unsigned c_catchup;
  int unsigned c_carry_read;  // a LO read in the cycle after a carry (high half lagging)
  int unsigned c_carry_pair;  // a LO / HI pair read across a carry of the low word
  int unsigned c_ns_match;  // a match of a non-secure comparator
  int unsigned c_attr_mask;  // a mask bit dropped by the attribute at a match
  int unsigned c_attr_move;  // a pending bit moved by an attribute change

  function new(virtual arp_pmu_intf vif);
    this.vif  = vif;
    max_print = 50;
    n_errors  = 0;
    irq_chk   = 1'b0;
    reset();
    c_oneshot    = 0;
    c_periodic   = 0;
    c_past       = 0;
    c_catchup    = 0;
    c_carry_read = 0;
    c_carry_pair = 0;
    c_ns_match   = 0;
    c_attr_mask  = 0;
    c_attr_move  = 0;
  endfunction

  function void reset();
    run     = 1'b0;
    t       = 0;
    T       = '0;
    TP      = '0;
    snap_s  = '0;
    snap_ns = '0;
    for (int j = 0; j < NC; j++) begin
      E[j]             = 1'b0;
      P[j]             = 1'b0;
      V[j]             = '0;
      I[j]             = '0;
      M[j]             = '0;
      EVT[j]           = 2'b00;
      n_match[j]       = 0;
      last_match_t[j]  = -1;
      first_match_t[j] = -1;
      wr_t[j]          = -1;
      match_t[j].delete();
      match_late[j].delete();
    end
    p_wr       = 1'b0;
    p_rd       = 1'b0;
    p_match    = '0;
    p_late     = '0;
    p_ns       = '0;
    p_pd_ns    = '0;
    x_match    = '0;
    x_late     = '0;
    x_wake     = '0;
    x_rd       = 1'b0;
    pend_wk    = '0;
    pend_dbg   = '0;
    p_dbg_evt  = '0;
    p_wake_lvl = '0;
    carry_t    = -10;
    lo_rd_t    = '{-1, -1};
    rds.delete();
  endfunction

  function void fail(string msg);
    n_errors++;
    if (n_errors <= max_print) $error("WKUP MODEL cycle %0d (%t): %s", t, $realtime, msg);
  endfunction

  // Comparator j of offset off in the range, -1 for the globals; reg_off: offset in the block
  static function int cmp_of(logic [9:0] off, output logic [4:0] reg_off);
    reg_off = off[4:0];
    if (off < CMP_BASE) return -1;
    return int'((off - CMP_BASE) / CMP_STRIDE);
  endfunction

  static function logic [31:0] bmask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Value of the register at offset off in the current cycle (a read in this cycle)
  function logic [31:0] reg_value(logic [9:0] off);
    logic [4:0] ro;
    int         j;
    case (off)
      OFF_TS_LO, OFF_TS_NS_LO: return T[31:0];
      OFF_TS_HI:               return snap_s;
      OFF_TS_NS_HI:            return snap_ns;
      default:                 ;
    endcase
    j = cmp_of(off, ro);
    if (j < 0 || j >= NC) return '0;
    case (ro)
      C_CTRL:   return {30'd0, P[j], E[j]};
      C_VAL_LO: return V[j][31:0];
      C_VAL_HI: return V[j][63:32];
      C_IVAL:   return I[j];
      C_MASK:   return 32'(M[j]);
      C_EVT:    return {30'd0, EVT[j]};
      default:  return '0;
    endcase
  endfunction

  // One aon_clk cycle, at its falling edge: the state of this cycle from the last one and its
  // inputs, then the comparison of this cycle's outputs.
  function void tick();
    logic [    NC-1:0] hit;
    logic [    NC-1:0] lt;
    logic [NUM_PD-1:0] wk;
    if (vif.wk_rst_n !== 1'b1) begin
      reset();
      return;
    end
    if (!run) begin
      // First cycle after the reset release: T = 0, TP = 0, every register at reset
      run = 1'b1;
      t   = 0;
    end else begin
      t++;
      // Rule 1: the compare of the last cycle, on TP of the last cycle
      hit = '0;
      lt  = '0;
      wk  = '0;
      for (int j = 0; j < NC; j++) begin
        if (E[j] && TP >= V[j]) begin
          hit[j] = 1'b1;
          lt[j]  = (TP > V[j]);
          for (int d = 0; d < NUM_PD; d++) begin
            if (M[j][d] && (!p_ns[j] || p_pd_ns[d])) wk[d] = 1'b1;
            if (M[j][d] && p_ns[j] && !p_pd_ns[d]) c_attr_mask++;
          end
        end
      end
      // Read data of the last cycle's strobe: the registers of the last cycle
      x_rd = p_rd;
      if (p_rd) begin
        x_rdata = reg_value(p_addr);
        x_roff  = p_addr;
        rds.push_back('{p_addr, x_rdata, t, 1'b0});
        if (rds.size() > 64) void'(rds.pop_front());
        read_cov(p_addr);
      end
      // The facts of the last cycle for the register model: T, TP, the hits, the strobe
      if (regs != null) regs.wk_cycle(T, TP, 8'(hit), 8'(lt), p_rd, p_wr, p_addr);
      // Events: the match pulse of the last cycle sets the event bits (a clear in the same
      // cycle leaves them set)
      for (int j = 0; j < NC; j++) begin
        logic [1:0] clr;
        logic [4:0] ro;
        clr = 2'b00;
        if (p_wr && cmp_of(p_addr, ro) == j && ro == C_EVT) clr = p_wdata[1:0] & {2{p_strb[0]}};
        EVT[j] = (EVT[j] & ~clr) | {p_late[j] & p_match[j], p_match[j]};
      end
      // Snapshots: a LO read of the last cycle loads T of that cycle's high word
      if (p_rd && p_addr == OFF_TS_LO) snap_s = T[63:32];
      if (p_rd && p_addr == OFF_TS_NS_LO) snap_ns = T[63:32];
      // Rules 3 to 5: hardware updates of the hit, then the software write of the last cycle
      for (int j = 0; j < NC; j++) begin
        if (!hit[j]) continue;
        if (!P[j]) E[j] = 1'b0;
        else V[j] = V[j] + 64'((I[j] == 0) ? 32'd1 : I[j]);
      end
      if (p_wr) sw_write(p_addr, p_strb, p_wdata);
      // Outputs of this cycle
      x_match = hit;
      x_late  = lt;
      x_wake  = wk;
      match_cov(hit, lt);
      // Timestamp
      TP = T;
      T  = T + 64'd1;
    end
    if (vif.wk_jump_t === 1'b1) begin
      T  = vif.wk_jump_to;
      TP = vif.wk_jump_to - 64'd1;
    end
    if (T[31:0] == 0) carry_t = t;
    compare();
    irq_lines();
    // Inputs of this cycle, for the next
    p_wr      = vif.ur_wr[0];
    p_rd      = vif.ur_rd[0];
    p_addr    = vif.ur_addr[0];
    p_strb    = vif.ur_strb[0];
    p_wdata   = vif.ur_wdata[0];
    p_ns      = vif.wk_cmp_ns;
    p_pd_ns   = vif.pd_ns;
    p_match   = x_match;
    p_late    = x_late;
    p_dbg_evt = vif.ur_evt[1][NUM_PD-1:0];
  endfunction

  function void sw_write(logic [9:0] off, logic [3:0] strb, logic [31:0] data);
    logic [ 4:0] ro;
    logic [31:0] bm;
    int          j;
    bm = bmask(strb);
    j  = cmp_of(off, ro);
    if (j < 0 || j >= NC) begin
      fail($sformatf("write strobe at offset 0x%03h of range 10: not a writable register", off));
      return;
    end
    wr_t[j] = t - 1;
    case (ro)
      C_CTRL: begin
        if (strb[0]) begin
          E[j] = data[0];
          P[j] = data[1];
        end
      end
      C_VAL_LO: V[j][31:0] = (V[j][31:0] & ~bm) | (data & bm);
      C_VAL_HI: V[j][63:32] = (V[j][63:32] & ~bm) | (data & bm);
      C_IVAL:   I[j] = (I[j] & ~bm) | (data & bm);
      C_MASK:   M[j] = NUM_PD'((32'(M[j]) & ~bm) | (data & bm));
      C_EVT:    ;
      default:  fail($sformatf("write strobe at offset 0x%03h of range 10: unmapped", off));
    endcase
  endfunction

  function void compare();
    logic [31:0] evt;
    n_checked++;
    if (vif.wk_ts_lo !== T[31:0] || vif.wk_ts_hi !== T[63:32]) begin
      fail($sformatf(
           "timestamp pair 0x%08h_%08h, expected 0x%08h_%08h",
           vif.wk_ts_hi,
           vif.wk_ts_lo,
           T[63:32],
           T[31:0]
           ));
    end
    if (vif.wk_match !== x_match) begin
      fail($sformatf("match pulses %b, expected %b (TP 0x%016h)", vif.wk_match, x_match, TP));
    end
    if ((vif.wk_late & x_match) !== (x_late & x_match) || $isunknown(vif.wk_late)) begin
      fail($sformatf("late flags %b with match %b, expected %b", vif.wk_late, x_match, x_late));
    end
    if (vif.wk_wake !== x_wake) begin
      fail($sformatf("wake pulses %b, expected %b", vif.wk_wake, x_wake));
    end
    evt = vif.ur_evt[0];
    if (evt[NC-1:0] !== x_match || (evt >> NC) != 0) begin
      fail($sformatf("range event bits 0x%08h, expected the match pulses %b", evt, x_match));
    end
    if (x_rd && vif.ur_rdata[0] !== x_rdata) begin
      fail($sformatf(
           "read data of offset 0x%03h: 0x%08h, expected 0x%08h", x_roff, vif.ur_rdata[0], x_rdata
           ));
    end
  endfunction

  // Interrupt lines while irq_chk: pending bits set in the cycle after the event pulse; the bank
  // of a pending bit is the attribute of this cycle (an attribute change moves it at once)
  function void irq_lines();
    logic [NC-1:0] ns_now;
    bit            exp_s;
    bit            exp_ns;
    pend_wk  = pend_wk | p_match;
    pend_dbg = pend_dbg | p_dbg_evt;
    ns_now   = vif.wk_cmp_ns;
    if (pend_wk != 0 && ns_now != p_ns && ((pend_wk & (ns_now ^ p_ns)) != 0)) c_attr_move++;
    if (!irq_chk) return;
    exp_s  = (en_s[SRC_WKUP] && (pend_wk & ~ns_now) != 0) ||
             (en_s[SRC_DBG] && (pend_dbg & ~vif.pd_ns) != 0);
    exp_ns = (en_ns[SRC_WKUP] && (pend_wk & ns_now) != 0) ||
             (en_ns[SRC_DBG] && (pend_dbg & vif.pd_ns) != 0);
    if (vif.irq !== exp_s || vif.irq_ns !== exp_ns) begin
      fail($sformatf(
           "interrupt lines s %b ns %b, expected %b %b (WKUP pending %b attributes %b, DBG %b)",
           vif.irq,
           vif.irq_ns,
           exp_s,
           exp_ns,
           pend_wk,
           ns_now,
           pend_dbg
           ));
    end
  endfunction

  // A clear of both sources' pending bits in the banks named (a test that stopped irq_chk
  // around its IRQ_RAW write)
  function void irq_cleared(bit s, bit ns);
    for (int j = 0; j < NC; j++) begin
      if ((s && !vif.wk_cmp_ns[j]) || (ns && vif.wk_cmp_ns[j])) pend_wk[j] = 1'b0;
    end
    for (int d = 0; d < NUM_PD; d++) begin
      if ((s && !vif.pd_ns[d]) || (ns && vif.pd_ns[d])) pend_dbg[d] = 1'b0;
    end
  endfunction

  function void match_cov(logic [NC-1:0] hit, logic [NC-1:0] lt);
    for (int j = 0; j < NC; j++) begin
      if (!hit[j]) continue;
      n_match[j]++;
      if (first_match_t[j] < 0) first_match_t[j] = t;
      if (!P[j] && !lt[j]) c_oneshot++;
      if (P[j] && !lt[j]) c_periodic++;
      if (lt[j]) c_past++;
      if (P[j] && last_match_t[j] == t - 1) c_catchup++;
      if (p_ns[j]) c_ns_match++;
      last_match_t[j] = t;
      match_t[j].push_back(t);
      match_late[j].push_back(lt[j]);
      if (match_t[j].size() > 256) begin
        void'(match_t[j].pop_front());
        void'(match_late[j].pop_front());
      end
    end
  endfunction

  // A read of the last cycle (t - 1 in the model's count): carry cover points
  function void read_cov(logic [9:0] off);
    int w;
    w = (off == OFF_TS_LO || off == OFF_TS_HI) ? 0 : 1;
    if (off == OFF_TS_LO || off == OFF_TS_NS_LO) begin
      lo_rd_t[w] = t - 1;
      lo_rd_T[w] = T;
      if (T[31:0] == 0) c_carry_read++;
    end else if (off == OFF_TS_HI || off == OFF_TS_NS_HI) begin
      // The HI word of a pair whose LO read came before a carry that has since happened
      if (lo_rd_t[w] >= 0 && carry_t > lo_rd_t[w] && lo_rd_T[w][31:0] != 0) c_carry_pair++;
      lo_rd_t[w] = -1;
    end
  endfunction

  // The APB read of offset off in range 10 returned data (nonsec: by the non-secure world,
  // visible: the access reaches the register): compared with the latest read strobe of that
  // offset not yet taken; a read that does not reach the register reads zero.
  function void check_apb(logic [9:0] off, logic [31:0] data, bit visible);
    if (!visible) begin
      if (data !== '0) fail($sformatf("APB read of offset 0x%03h: 0x%08h, expected 0", off, data));
      return;
    end
    for (int i = rds.size() - 1; i >= 0; i--) begin
      if (rds[i].off == off && !rds[i].used) begin
        rds[i].used = 1'b1;
        if (data !== rds[i].data) begin
          fail($sformatf(
               "APB read of offset 0x%03h: 0x%08h, the read strobe of cycle %0d gave %s",
               off,
               data,
               rds[i].t - 1,
               $sformatf(
                   "0x%08h", rds[i].data
               )
               ));
        end
        return;
      end
    end
    fail($sformatf("APB read of offset 0x%03h: no read strobe reached the timer range", off));
  endfunction

  // For the power model's wake events (pin cycle now): the policy unit sees the timer's wake
  // pulse ORed into its masked wake level, so a rising edge of that OR (the pulse while the
  // masked pin level is low) is a wake event, PD_WAKE bit d set one to two cycles later
  logic [NUM_PD-1:0] p_wake_lvl;
  function void wake_edges(arp_wake_model w, longint now);
    for (int d = 0; d < NUM_PD; d++) begin
      if (vif.wk_wake[d] === 1'b1 && !p_wake_lvl[d]) begin
        w.add_edge(d, now + 1, now + 4, !w.pcan1[d]);
      end
      p_wake_lvl[d] = (vif.wk_wake[d] === 1'b1);
    end
  endfunction

  // The match pulses of the cycle being sampled, before tick() takes it (rule 1: the compare on
  // the state of the last cycle), for a model that runs earlier in the same cycle (the system
  // state model's timer wake cause); jumps ignored
  function logic [NC-1:0] match_pending();
    logic [NC-1:0] h;
    h = '0;
    if (!run || vif.wk_rst_n !== 1'b1) return h;
    for (int j = 0; j < NC; j++) if (E[j] && TP >= V[j]) h[j] = 1'b1;
    return h;
  endfunction

  // Address of comparator j's register ro in the block map
  static function logic [15:0] addr(int unsigned j, logic [4:0] ro);
    return 16'(16'h4800 + CMP_BASE + CMP_STRIDE * j + ro);
  endfunction

  // The cycle in which T equals v (t counts from the first cycle after reset; jumps ignored)
  function longint cycle_of(logic [63:0] v);
    return t + longint'(v - T);
  endfunction
endclass
