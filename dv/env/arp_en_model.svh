// Cycle-exact reference model of the energy unit (specification: energy counters and budget
// throttling, definitions, cycle behaviour of the counters and of the budget throttle, registers
// of the energy range at 0x3C00 and of the second energy range at 0x4000). Its inputs, per aon_clk
// cycle, are the ones the specification's rules name (through arp_en_probe: the register strobes
// of both ranges, each policy unit's settled mode and clock-gated idle bit, each DVFS
// controller's voltage, frequency and requested points, the thermal caps). From them it follows
// the state class, the operating point, change detection, the pending flags, round-robin issue,
// the shared multiplier's write-back three cycles after the issue, the 48-bit counters with
// saturation and clear, the snapshots, and per DVFS domain the budget throttle (arp_en_thr).
// Checked every cycle: the read data of each read strobe (in the cycle after it), the interrupt
// event bits of both ranges and the cap output (the lower of the thermal cap and the throttle
// cap). The value of every read is also kept for the comparison of its APB transfer (check_read).
class arp_en_model;
  localparam longint EMAX = (longint'(1) << 48) - 1;
  localparam int unsigned NOPP = NUM_OPP;

  typedef struct {
    int          r;     // range: 0 energy, 1 second energy range
    logic [9:0]  off;
    logic [31:0] data;
    longint      t;
  } exp_rd_t;

  arp_en_cov cov;
  arp_en_thr thr[NUM_DVFS];
  virtual arp_pmu_intf vif;
  int dvfs_of[NUM_PD];  // DVFS domain of each power domain, -1 none
  // Registers
  logic [31:0] w_on[NUM_PD];
  logic [31:0] w_ret[NUM_PD];
  logic [31:0] w_off[NUM_PD];
  logic [15:0] pf[NUM_DVFS][16];
  // Counter and weight state
  int C[NUM_PD];  // registered class
  int P[NUM_DVFS];  // registered operating point
  int req_in[NUM_DVFS];  // DVFS controller's requested index of the last cycle taken
  bit R[NUM_PD];  // recompute pending
  int unsigned Q;  // round-robin pointer
  bit pipe_v[2];  // issues of cycles t - 1 ([0]) and t - 2 ([1])
  int pipe_d[2];
  longint pipe_w[2];
  longint pw[NUM_PD];
  longint E[NUM_PD];
  bit S[NUM_PD];
  logic [31:0] H[NUM_PD];
  // Read data expected in the next cycle at the unit's output
  bit rd_pend[2];
  logic [31:0] rd_exp[2];
  logic [9:0] rd_off[2];
  exp_rd_t exp_rd[$];  // reads not yet completed on APB
  longint last_rd_t;  // strobe cycle of the last read completed on APB
  // Time
  bit run;  // the unit is out of reset
  longint t;  // cycles since the unit's reset release
  // Interrupt line check: set by a test that has only ENERGY enabled in IRQ_EN (secure bank)
  bit irq_line_chk;
  bit irq_pend;  // the ENERGY pending bit as this model expects it (only while irq_line_chk)
  // Statistics and errors
  int unsigned n_errors;
  int unsigned n_reads_port;
  int unsigned n_reads_apb;
  int unsigned n_recompute;
  int unsigned n_issue;
  int unsigned n_sat;
  int unsigned n_max_pending;  // most domains pending in one cycle
  int unsigned max_print;
  int unsigned n_irq_rise;
  bit trace;
  // Counter deposits of the test bench (set_cnt) and the last clear of each domain
  int unsigned n_dep;
  longint dep_t[NUM_PD];  // cycle of the last deposit of each domain (shows the value)
  longint clr_t[NUM_PD];  // cycle of the last clear strobe of each domain, -1 none

  function new();
    cov = new();
    for (int k = 0; k < NUM_DVFS; k++) thr[k] = new(k);
    for (int d = 0; d < NUM_PD; d++) dvfs_of[d] = -1;
    // Definitions: a power domain belongs to DVFS domain k when one of its clocks is in k
    for (int c = 0; c < NUM_CLK; c++) begin
      if (clk_dvfs(c) >= 0) dvfs_of[clk_pd(c)] = clk_dvfs(c);
    end
    n_errors  = 0;
    max_print = 100;
    trace     = $test$plusargs("EN_TRACE");
    reset();
  endfunction

  function void reset();
    for (int d = 0; d < NUM_PD; d++) begin
      w_on[d]  = EN_W_ON_RST;
      w_ret[d] = EN_W_RET_RST;
      w_off[d] = '0;
      C[d]     = 0;
      R[d]     = 1'b0;
      pw[d]    = 0;
      E[d]     = 0;
      S[d]     = 1'b0;
      H[d]     = '0;
      dep_t[d] = -1;
      clr_t[d] = -1;
    end
    for (int k = 0; k < NUM_DVFS; k++) begin
      P[k]      = 0;
      req_in[k] = 0;
      for (int i = 0; i < 16; i++) pf[k][i] = (i < NOPP) ? 16'h0100 : 16'h0000;
      thr[k].reset();
      for (int d = 0; d < NUM_PD; d++) if (dvfs_of[d] == int'(k)) thr[k].group[d] = 1'b1;
    end
    Q        = 0;
    pipe_v   = '{1'b0, 1'b0};
    rd_pend  = '{1'b0, 1'b0};
    irq_pend = 1'b0;
    run      = 1'b0;
    t        = 0;
    exp_rd.delete();
  endfunction

  function void fail(string msg);
    n_errors++;
    if (n_errors <= max_print) $error("ENERGY MODEL cycle %0d (%t): %s", t, $realtime, msg);
  endfunction

  // ---- Definitions ----------------------------------------------------------------------------
  static function int cls_of(logic [1:0] mode, logic idle);
    case (mode)
      2'd1:    return 1;  // MEM_RET
      2'd2:    return 2;  // FULL_RET
      2'd3:    return idle ? 4 : 3;  // ON_IDLE, ON_RUN
      default: return 0;  // OFF
    endcase
  endfunction

  static function string cls_name(int c);
    case (c)
      0:       return "OFF";
      1:       return "MEM_RET";
      2:       return "FULL_RET";
      3:       return "ON_RUN";
      default: return "ON_IDLE";
    endcase
  endfunction

  function logic [15:0] weight(int unsigned d, int c);
    case (c)
      0:       return w_off[d][15:0];
      1:       return w_ret[d][15:0];
      2:       return w_ret[d][31:16];
      3:       return w_on[d][15:0];
      default: return w_on[d][31:16];
    endcase
  endfunction

  // Scaled weight of domain d for the operands of the present cycle
  function longint operand_pw(int unsigned d);
    longint w;
    longint f;
    w = weight(d, C[d]);
    f = 256;
    if (dvfs_of[d] >= 0 && C[d] >= 3) f = pf[dvfs_of[d]][P[dvfs_of[d]]];
    return (w * f) >> 8;
  endfunction

  // Present weight of domain d as the specification computes it for class c and point p (for the
  // tests' independent energy sums)
  function longint scaled(int unsigned d, int c, int p);
    longint w;
    longint f;
    w = weight(d, c);
    f = 256;
    if (dvfs_of[d] >= 0 && c >= 3) f = pf[dvfs_of[d]][p];
    return (w * f) >> 8;
  endfunction

  function bit pending_shown(int unsigned d);
    return R[d] || (pipe_v[0] && pipe_d[0] == int'(d)) || (pipe_v[1] && pipe_d[1] == int'(d));
  endfunction

  // ---- Reads ---------------------------------------------------------------------------------
  // Value of a read of range r at offset off in the present cycle; the snapshot loads are made
  // by the caller
  function logic [31:0] read_val(int r, logic [9:0] off);
    logic        [31:0] v;
    int unsigned        i;
    v = '0;
    if (r == 0) begin
      i = off[9:5];
      if (i >= NUM_PD) return '0;
      case (off[4:0])
        EN_CNT_LO: v = E[i][31:0];
        EN_CNT_HI: v = H[i];
        EN_W_ON:   v = w_on[i];
        EN_W_RET:  v = w_ret[i];
        EN_W_OFF:  v = {16'd0, w_off[i][15:0]};
        EN_PW: begin
          v[23:0]  = 24'(pw[i]);
          v[26:24] = 3'(C[i]);
          v[28]    = pending_shown(i);
        end
        default:   v = '0;
      endcase
    end else begin
      i = off[9:7];
      if (i >= NUM_DVFS) return '0;
      if (off[6:5] != 2'd0) begin
        int unsigned j;
        j = off[6:2] - 8;
        v = {pf[i][(2*j+1)%16], pf[i][2*j]};
        if (2 * j + 1 >= NOPP) v[31:16] = '0;
      end else begin
        case (off[6:0])
          EB_CTRL:    v = thr[i].ctrl;
          EB_GROUP:   v = thr[i].group;
          EB_BUDGET:  v = thr[i].budget;
          EB_RELEASE: v = thr[i].release_l;
          EB_STATUS:  v = thr[i].status();
          EB_EVT:     v = {29'd0, thr[i].evt};
          EB_LAST_LO: v = thr[i].last_ew[31:0];
          EB_LAST_HI: v = {11'd0, thr[i].last_snap};
          default:    v = '0;
        endcase
      end
    end
    return v;
  endfunction

  static function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] v;
    v = old;
    for (int b = 0; b < 4; b++) if (strb[b]) v[8*b+:8] = data[8*b+:8];
    return v;
  endfunction

  // ---- One cycle -----------------------------------------------------------------------------
  // Every aon_clk cycle the probe recorded since the last call
  function void tick();
    while (arp_en_probe_pkg::q.size() > 0) begin
      live = arp_en_probe_pkg::q.size() == 1;
      step(arp_en_probe_pkg::q.pop_front());
    end
    // A deposit of the bench, written just after the edge that ended the last cycle taken: its
    // values are the counters of the next cycle
    if (arp_en_probe_pkg::dep_done) begin
      arp_en_probe_pkg::dep_done = 1'b0;
      for (int d = 0; d < NUM_PD; d++) begin
        if (arp_en_probe_pkg::dep_mask[d]) set_cnt(d, longint'(arp_en_probe_pkg::dep_val[d]));
      end
    end
  endfunction

  // Set-counter hook: the test bench wrote v into domain d's counter (saturation flag 0) in the
  // cycle the model takes next (t); the counter adds on from there by rule 7
  function void set_cnt(int unsigned d, longint v);
    E[d]     = v & EMAX;
    S[d]     = 1'b0;
    dep_t[d] = t;
    n_dep++;
    if (trace) $display("%t ENERGY deposit PD%0d = 0x%012h in cycle %0d", $realtime, d, E[d], t);
  endfunction

  bit seen_rst;  // the unit's reset has been seen asserted
  bit live;  // the cycle being processed is the one before the cycle in progress on the pins

  function void step(arp_en_probe_pkg::smp_t s);
    int          cls      [  NUM_PD];
    int          p        [NUM_DVFS];
    bit          x        [  NUM_PD];
    int          iss;
    longint      iss_w;
    bit          clr      [  NUM_PD];
    bit          snap_cnt [  NUM_PD];
    bit          snap_last[NUM_DVFS];
    int unsigned npend;
    // Cycles before the first reset assertion (flops at their random initial values) are not
    // the unit's
    if (s.rst_n === 1'b0) seen_rst = 1'b1;
    if (!seen_rst) return;
    if (s.rst_n !== 1'b1) begin
      reset();
      return;
    end
    if (!run) begin
      run = 1'b1;
      t   = 0;
    end
    // Outputs of this cycle
    for (int r = 0; r < 2; r++) begin
      if (rd_pend[r]) begin
        n_reads_port++;
        if (s.rdata[r] !== rd_exp[r]) begin
          fail($sformatf(
               "%s offset 0x%03h read in cycle %0d returned 0x%08h, expected 0x%08h",
               r ? "second energy range" : "energy range",
               rd_off[r],
               t - 1,
               s.rdata[r],
               rd_exp[r]
               ));
        end
      end
      rd_pend[r] = 1'b0;
    end
    if (s.evt[0] !== 8'h00) fail($sformatf("energy range event bits 0x%02h, expected 0", s.evt[0]));
    for (int k = 0; k < 8; k++) begin
      bit e;
      e = (k < NUM_DVFS) ? thr[k].pulse : 1'b0;
      if (s.evt[1][k] !== e) begin
        fail($sformatf("second energy range event bit %0d is %b, expected %b", k, s.evt[1][k], e));
      end
    end
    for (int k = 0; k < NUM_DVFS; k++) begin
      int c;
      c = (int'(s.thcap[k]) < thr[k].T) ? int'(s.thcap[k]) : thr[k].T;
      if (s.cap[k] !== 4'(c)) begin
        fail($sformatf(
             "DVFS %0d cap output %0d, expected %0d (thermal cap %0d, throttle cap %0d)",
             k,
             s.cap[k],
             c,
             s.thcap[k],
             thr[k].T
             ));
      end
    end
    irq_check();
    // Definitions: class and operating point of this cycle
    for (int d = 0; d < NUM_PD; d++) cls[d] = cls_of(s.mode[d], s.idle[d]);
    for (int k = 0; k < NUM_DVFS; k++) p[k] = (s.volt[k] > s.freq[k]) ? s.volt[k] : s.freq[k];
    // Reads of this cycle (rule 8 and the registers' snapshots)
    for (int d = 0; d < NUM_PD; d++) snap_cnt[d] = 1'b0;
    for (int k = 0; k < NUM_DVFS; k++) snap_last[k] = 1'b0;
    for (int r = 0; r < 2; r++) begin
      exp_rd_t e;
      if (s.rd[r] !== 1'b1) continue;
      if (s.wr[r] === 1'b1) fail($sformatf("range %0d: read and write strobe in one cycle", r));
      rd_pend[r] = 1'b1;
      rd_off[r]  = s.addr[r];
      rd_exp[r]  = read_val(r, s.addr[r]);
      e.r        = r;
      e.off      = s.addr[r];
      e.data     = rd_exp[r];
      e.t        = t;
      exp_rd.push_back(e);
      if (r == 0 && s.addr[r][4:0] == EN_CNT_LO && s.addr[r][9:5] < NUM_PD)
        snap_cnt[s.addr[r][9:5]] = 1'b1;
      if (r == 1 && s.addr[r][6:0] == EB_LAST_LO && s.addr[r][9:7] < NUM_DVFS)
        snap_last[s.addr[r][9:7]] = 1'b1;
      if (trace)
        $display("%t ENERGY read r%0d 0x%03h = 0x%08h", $realtime, r, s.addr[r], rd_exp[r]);
    end
    // Rule 2: changes of this cycle
    for (int d = 0; d < NUM_PD; d++) begin
      x[d]   = (cls[d] != C[d]);
      clr[d] = 1'b0;
      if (dvfs_of[d] >= 0 && p[dvfs_of[d]] != P[dvfs_of[d]]) x[d] = 1'b1;
    end
    if (s.wr[0] === 1'b1 && s.addr[0][9:5] < NUM_PD) begin
      int unsigned d;
      d = s.addr[0][9:5];
      if (s.addr[0][4:0] inside {EN_W_ON, EN_W_RET, EN_W_OFF}) x[d] = 1'b1;
      if (s.addr[0][4:0] == EN_CMD && s.strb[0][0] && s.wdata[0][0]) begin
        clr[d]   = 1'b1;
        clr_t[d] = t;
      end
    end
    if (s.wr[1] === 1'b1 && s.addr[1][9:7] < NUM_DVFS && s.addr[1][6:5] != 2'd0) begin
      for (int d = 0; d < NUM_PD; d++) if (dvfs_of[d] == int'(s.addr[1][9:7])) x[d] = 1'b1;
    end
    // Rule 4: issue
    iss   = -1;
    npend = 0;
    for (int d = 0; d < NUM_PD; d++) if (R[d]) npend++;
    if (npend > n_max_pending) n_max_pending = npend;
    for (int j = 0; j < NUM_PD; j++) begin
      int unsigned d;
      d = (Q + j) % NUM_PD;
      if (R[d]) begin
        iss = d;
        break;
      end
    end
    // Rule 5: operands of the issue
    if (iss >= 0) begin
      iss_w = operand_pw(iss);
      n_issue++;
    end
    // Rule 8: snapshots of the counters (their values in this cycle, before its add)
    for (int d = 0; d < NUM_PD; d++) begin
      if (snap_cnt[d]) H[d] = {S[d], 15'd0, 16'(E[d] >> 32)};
    end
    // Rule 7: counters
    for (int d = 0; d < NUM_PD; d++) begin
      if (clr[d]) begin
        E[d] = 0;
        S[d] = 1'b0;
      end else if (E[d] + pw[d] > EMAX) begin
        if (!S[d]) n_sat++;
        E[d] = EMAX;
        S[d] = 1'b1;
      end else begin
        E[d] = E[d] + pw[d];
      end
    end
    // Budget throttles of this cycle (present weights of this cycle, before the write-back)
    for (int k = 0; k < NUM_DVFS; k++) begin
      longint g;
      g = 0;
      for (int d = 0; d < NUM_PD; d++) if (thr[k].group[d]) g += pw[d];
      thr[k].step(t, g, int'(s.req[k]));
      if (thr[k].dec_n >= 0) begin
        cov.sample_dec(thr[k].dec_n);
        if (trace) begin
          $display("%t ENERGY DVFS %0d decision %s: cap %0d -> %0d (requested %0d)", $realtime, k,
                   arp_en_thr::dec_name(thr[k].dec_n), thr[k].T, thr[k].T_n, s.req[k]);
        end
      end
    end
    // Rule 8: snapshots of the last-window registers
    for (int k = 0; k < NUM_DVFS; k++) begin
      if (snap_last[k]) thr[k].last_snap = 21'(thr[k].last_ew >> 32);
    end
    // Register writes of this cycle (in effect from the next)
    apply_writes(s);
    for (int k = 0; k < NUM_DVFS; k++) thr[k].commit();
    // Rule 6: write-back of the issue of cycle t - 2
    if (pipe_v[1]) pw[pipe_d[1]] = pipe_w[1];
    pipe_v[1] = pipe_v[0];
    pipe_d[1] = pipe_d[0];
    pipe_w[1] = pipe_w[0];
    pipe_v[0] = (iss >= 0);
    pipe_d[0] = iss;
    pipe_w[0] = iss_w;
    // Rules 3 and 4: pending flags and pointer
    for (int d = 0; d < NUM_PD; d++) begin
      if (x[d] && !R[d]) n_recompute++;
      R[d] = (R[d] && iss != d) || x[d];
    end
    if (iss >= 0) Q = (iss + 1) % NUM_PD;
    // Rule 1: input registers
    for (int d = 0; d < NUM_PD; d++) begin
      if (cls[d] != C[d]) cov.sample_cls(cls[d]);
      C[d] = cls[d];
    end
    for (int k = 0; k < NUM_DVFS; k++) P[k] = p[k];
    for (int k = 0; k < NUM_DVFS; k++) req_in[k] = s.req[k];
    t++;
  endfunction

  function void apply_writes(arp_en_probe_pkg::smp_t s);
    if (s.wr[0] === 1'b1 && s.addr[0][9:5] < NUM_PD) begin
      int unsigned d;
      d = s.addr[0][9:5];
      case (s.addr[0][4:0])
        EN_W_ON:  w_on[d] = merge(w_on[d], s.wdata[0], s.strb[0]);
        EN_W_RET: w_ret[d] = merge(w_ret[d], s.wdata[0], s.strb[0]);
        EN_W_OFF: w_off[d] = merge(w_off[d], s.wdata[0], s.strb[0]) & 32'h0000_FFFF;
        default:  ;
      endcase
    end
    if (s.wr[1] === 1'b1 && s.addr[1][9:7] < NUM_DVFS) begin
      int unsigned k;
      k = s.addr[1][9:7];
      if (s.addr[1][6:5] != 2'd0) begin
        int unsigned        j;
        logic        [31:0] v;
        j          = s.addr[1][6:2] - 8;
        v          = merge({pf[k][(2*j+1)%16], pf[k][2*j]}, s.wdata[1], s.strb[1]);
        pf[k][2*j] = v[15:0];
        if (2 * j + 1 < NOPP) pf[k][2*j+1] = v[31:16];
      end else begin
        case (s.addr[1][6:0])
          EB_CTRL: thr[k].ctrl = merge(thr[k].ctrl, s.wdata[1], s.strb[1]) & arp_en_thr::CTRL_MASK;
          EB_GROUP: thr[k].group = merge(thr[k].group, s.wdata[1], s.strb[1]) & pd_mask();
          EB_BUDGET: thr[k].budget = merge(thr[k].budget, s.wdata[1], s.strb[1]);
          EB_RELEASE: thr[k].release_l = merge(thr[k].release_l, s.wdata[1], s.strb[1]);
          EB_EVT: thr[k].evt_clr = 3'(merge(32'h0, s.wdata[1], s.strb[1]));
          default: ;
        endcase
      end
    end
  endfunction

  static function logic [31:0] pd_mask();
    return 32'((64'd1 << NUM_PD) - 1);
  endfunction

  // ---- Interrupt line -------------------------------------------------------------------------
  // With only ENERGY enabled (secure bank) the line follows the ENERGY pending bit: an event
  // pulse in cycle U + 4 sets the pending bit and raises irq_s_o in U + 5. Called once per cycle
  // with the values of the cycle in progress on the pins (the sample's cycle plus one).
  function void irq_check();
    bit any;
    any = 1'b0;
    for (int k = 0; k < NUM_DVFS; k++) any |= thr[k].pulse;
    if (!irq_line_chk || vif == null || !live) return;
    if (any && vif.irq !== 1'b1) begin
      fail("irq_s_o low in the cycle after an ENERGY event pulse (IRQ_EN has ENERGY only)");
    end
    if (any && !irq_pend) n_irq_rise++;
    if (any) irq_pend = 1'b1;
  endfunction

  // ---- APB reads ------------------------------------------------------------------------------
  function bit owns(logic [15:0] addr);
    return addr >= ENERGY_BASE && addr < ENERGY2_BASE + 16'h0400;
  endfunction

  // A read of addr completed on APB with data: compared with the value of its read strobe at the
  // unit (the oldest read of that address not yet completed)
  function void check_read(logic [15:0] addr, logic [31:0] data, bit chk);
    int         r;
    logic [9:0] off;
    r   = (addr >= ENERGY2_BASE) ? 1 : 0;
    off = addr[9:0] & 10'h3FC;
    foreach (exp_rd[i]) begin
      if (exp_rd[i].r == r && exp_rd[i].off == off) begin
        n_reads_apb++;
        last_rd_t = exp_rd[i].t;
        if (chk && data !== exp_rd[i].data) begin
          fail($sformatf(
               "APB read 0x%04h (strobe in cycle %0d): 0x%08h, expected 0x%08h",
               addr,
               exp_rd[i].t,
               data,
               exp_rd[i].data
               ));
        end
        // Reads are served in order: older entries were reads of other tests' transfers
        for (int j = 0; j <= i; j++) void'(exp_rd.pop_front());
        return;
      end
    end
    fail($sformatf("APB read 0x%04h completed without a read strobe at the energy unit", addr));
  endfunction

  function string summary();
    string s;
    s = $sformatf(
        {
          "%0d cycles, %0d reads at the unit, %0d on APB, %0d recomputes, %0d issues, ",
          "%0d saturations, at most %0d domains pending"
        },
        t,
        n_reads_port,
        n_reads_apb,
        n_recompute,
        n_issue,
        n_sat,
        n_max_pending
    );
    for (int k = 0; k < NUM_DVFS; k++) begin
      s = {
        s,
        $sformatf(
            "; DVFS %0d: %0d windows, %0d abandoned, decisions",
            k,
            thr[k].n_windows,
            thr[k].n_abandoned
        )
      };
      foreach (thr[k].n_dec[i]) s = {s, $sformatf(" %0d", thr[k].n_dec[i])};
    end
    return s;
  endfunction
endclass
