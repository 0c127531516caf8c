// Cycle-exact reference model of the statistics unit (specification: statistics unit, definitions,
// cycle behaviour rules 1 to 11, registers of range 12). Its inputs are the cycles recorded by
// arp_stats_probe (register strobes of range 12, each policy unit's state class, busy, direction
// and result pulses); a cycle the probe did not record repeats the level inputs of the last one
// with no strobe or pulse, and runs of such cycles are applied in bulk after three single steps
// (by then the input registers, the duration and the direction are settled), so the model costs
// per recorded cycle, not per domain and cycle. It keeps the architectural counts only (the
// unbounded count of each counter since its clear, saturated when shown), never the RAM or the
// flush. Checked: the read data of every read strobe in the cycle after it, the range's event
// bits (zero), and every APB read of the range against the value of its strobe (check_read).
// Cover points: entries into every class, each result counted, a saturation, a longest value
// recorded in each direction, and (from the RAM port) a read of a domain and a state change of a
// domain with that domain's flush in each of its stages.
class arp_stats_model;
  localparam longint M48 = (longint'(1) << 48) - 1;
  localparam longint M32 = (longint'(1) << 32) - 1;
  localparam int unsigned NCNT = 13;  // RAM counters 0 to 12
  localparam int unsigned NQUIET = 3;  // single steps of a quiet run before the bulk

  typedef struct {
    logic [9:0]  off;
    logic [31:0] data;
    longint      t;
  } exp_rd_t;

  // Registers of the unit
  bit EN;
  bit FRZ;
  logic [3:0] SEL[NUM_PD];
  logic [31:0] H[NUM_PD];  // snapshot shown by ST_HI
  logic [31:0] H_new[NUM_PD];  // snapshot loaded by a read of ST_LO, shown from H_t
  longint H_t[NUM_PD];
  // Input registers (rule 1)
  int C[NUM_PD];
  bit X[NUM_PD];
  bit B[NUM_PD];
  bit U[NUM_PD];
  bit D[NUM_PD];
  bit A[NUM_PD];
  bit F[NUM_PD];
  // Counts since the last clear, unbounded (rule 9), the duration and direction, the longest
  longint cnt[NUM_PD][NCNT];
  longint DUR[NUM_PD];
  bit UP[NUM_PD];
  longint LU[NUM_PD];
  longint LD[NUM_PD];
  // Read data due in the next cycle
  bit rd_pend;
  logic [31:0] rd_exp;
  logic [9:0] rd_off;
  exp_rd_t exp_rd[$];
  // The last cycle applied and its sample (the level inputs of the quiet cycles after it)
  arp_stats_probe_pkg::smp_t last;
  bit have_last;
  bit seen_rst;
  bit run;
  longint t;  // next cycle to apply
  // Statistics, errors and cover points
  int unsigned n_errors;
  int unsigned max_print;
  int unsigned n_reads_port;
  int unsigned n_reads_apb;
  longint unsigned n_samples;
  longint unsigned n_bulk;
  int unsigned cov_ent[5];  // entries counted into each class
  int unsigned cov_res[3];  // DENIED, ABORTED, FAULT counted
  int unsigned cov_sat;  // a counter saturated (its flag set) as seen by a read
  int unsigned cov_long[2];  // a longest value recorded: [0] down, [1] up
  int unsigned cov_rd_stage[4];  // a read of d with d's flush in ISSUE, ADD, INC, WR
  int unsigned cov_chg_stage[4];  // a class change of d with d's flush in that stage
  int unsigned cov_clr_flush;  // a clear of d with d's flush in flight
  int unsigned cov_frz_rd;  // a read while frozen
  // The flush of each domain as seen at the RAM port: issue cycle, write cycle
  longint fl_iss[NUM_PD];
  longint fl_wr[NUM_PD];
  bit trace;

  function new();
    n_errors  = 0;
    max_print = 50;
    trace     = $test$plusargs("ST_TRACE");
    foreach (cov_ent[i]) cov_ent[i] = 0;
    foreach (cov_res[i]) cov_res[i] = 0;
    foreach (cov_rd_stage[i]) cov_rd_stage[i] = 0;
    foreach (cov_chg_stage[i]) cov_chg_stage[i] = 0;
    cov_long      = '{0, 0};
    cov_sat       = 0;
    cov_clr_flush = 0;
    cov_frz_rd    = 0;
    seen_rst      = 1'b0;
    reset();
  endfunction

  function void reset();
    EN  = 1'b0;
    FRZ = 1'b0;
    for (int d = 0; d < NUM_PD; d++) begin
      SEL[d]    = '0;
      H[d]      = '0;
      H_new[d]  = '0;
      H_t[d]    = -1;
      C[d]      = 0;
      X[d]      = 1'b0;
      B[d]      = 1'b0;
      U[d]      = 1'b0;
      D[d]      = 1'b0;
      A[d]      = 1'b0;
      F[d]      = 1'b0;
      DUR[d]    = 0;
      UP[d]     = 1'b0;
      LU[d]     = 0;
      LD[d]     = 0;
      fl_iss[d] = -100;
      fl_wr[d]  = -100;
      for (int i = 0; i < NCNT; i++) cnt[d][i] = 0;
    end
    rd_pend   = 1'b0;
    have_last = 1'b0;
    run       = 1'b0;
    t         = 0;
    exp_rd.delete();
  endfunction

  function void fail(string msg);
    n_errors++;
    if (n_errors <= max_print) $error("STATS MODEL cycle %0d (%t): %s", t, $realtime, msg);
  endfunction

  // ---- Values ---------------------------------------------------------------------------------
  static function longint cmax(int unsigned i);
    return (i < 5) ? M48 : M32;
  endfunction

  // V[d][i] and S[d][i] (rules 9 and 10) of the present counts
  function longint value(int unsigned d, int unsigned i);
    if (i < NCNT) return (cnt[d][i] > cmax(i)) ? cmax(i) : cnt[d][i];
    if (i == 13) return LU[d];
    if (i == 14) return LD[d];
    return 0;
  endfunction

  function bit flag(int unsigned d, int unsigned i);
    return (i < NCNT) && (cnt[d][i] > cmax(i));
  endfunction

  // The counts of domain d as a test sees them: counter i's value
  function longint get(int unsigned d, int unsigned i);
    return value(d, i);
  endfunction

  function bit init_done(longint tc);
    return tc >= NUM_PD;
  endfunction

  // ---- One cycle ------------------------------------------------------------------------------
  function void tick();
    ram_port();
    while (arp_stats_probe_pkg::q.size() > 0) take(arp_stats_probe_pkg::q.pop_front());
  endfunction

  function void take(arp_stats_probe_pkg::smp_t s);
    n_samples++;
    if (s.rst_n === 1'b0) seen_rst = 1'b1;
    if (!seen_rst) return;
    if (s.rst_n !== 1'b1) begin
      reset();
      return;
    end
    if (!run) begin
      run = 1'b1;
      t   = 0;
      if (s.t != 0) fail($sformatf("first cycle after the reset recorded as %0d", s.t));
    end
    // The quiet cycles since the last recorded one
    if (have_last && longint'(s.t) > t) quiet(longint'(s.t) - t);
    if (longint'(s.t) != t) begin
      fail($sformatf("recorded cycle %0d, the model is at cycle %0d", s.t, t));
      t = s.t;
    end
    step(s);
    last      = s;
    have_last = 1'b1;
  endfunction

  // n cycles with the level inputs of the last recorded cycle and no strobe or pulse: single
  // steps for the first NQUIET of them (the input registers take a class change two cycles
  // back, the duration and direction a busy change) and before the walk is done, then the bulk
  function void quiet(longint n);
    arp_stats_probe_pkg::smp_t q;
    int                        k;
    q     = last;
    q.wr  = 1'b0;
    q.rd  = 1'b0;
    q.den = '0;
    q.abt = '0;
    q.flt = '0;
    q.evt = '0;
    k     = 0;
    while (n > 0 && (k < NQUIET || !init_done(
        t
    ) || rd_pend)) begin
      q.t = t;
      step(q);
      n--;
      k++;
    end
    if (n > 0) bulk(n);
  endfunction

  // n quiet cycles once settled: the classes and directions are constant, no entry, no result,
  // no transition ends (a busy domain's duration runs on, an idle one stays 0)
  function void bulk(longint n);
    bit g;
    g = EN && !FRZ;
    n_bulk++;
    for (int d = 0; d < NUM_PD; d++) begin
      if (g) cnt[d][C[d]] += n;
      if (B[d]) DUR[d] = (DUR[d] + n > M32) ? M32 : DUR[d] + n;
      else DUR[d] = 0;
    end
    t += n;
  endfunction

  function void step(arp_stats_probe_pkg::smp_t s);
    bit                 g;
    bit                 init;
    bit                 clr   [NUM_PD];
    int unsigned        d_rd;
    int unsigned        i_rd;
    logic        [31:0] v_rd;
    bit                 st_rd;
    // Outputs of this cycle: the read data of a read in the cycle before, the event bits
    if (rd_pend) begin
      n_reads_port++;
      if (s.rdata !== rd_exp) begin
        fail($sformatf(
             "offset 0x%03h read in cycle %0d returned 0x%08h, expected 0x%08h",
             rd_off,
             t - 1,
             s.rdata,
             rd_exp
             ));
      end
      rd_pend = 1'b0;
    end
    if (s.evt !== 8'h00) fail($sformatf("range 12 event bits 0x%02h, expected 0", s.evt));
    if (s.wr === 1'b1 && s.rd === 1'b1) fail("read and write strobe in one cycle");
    init = init_done(t);
    g    = EN && !FRZ && init;
    // Rule 4: clears of this cycle
    for (int d = 0; d < NUM_PD; d++) clr[d] = 1'b0;
    if (s.wr === 1'b1 && s.strb[0] && s.wdata[0]) begin
      if (s.addr == STATS_CMD) begin
        for (int d = 0; d < NUM_PD; d++) clr[d] = 1'b1;
      end else if (s.addr[9] == 1'b0 && s.addr[3:0] == ST_CMD && s.addr[8:4] < NUM_PD) begin
        clr[s.addr[8:4]] = 1'b1;
      end
    end
    for (int d = 0; d < NUM_PD; d++) begin
      if (clr[d] && flush_stage(d) >= 0) cov_clr_flush++;
    end
    // Rules 5, 6 and 8: counts of this cycle
    for (int d = 0; d < NUM_PD; d++) begin
      if (clr[d]) begin
        for (int i = 0; i < NCNT; i++) cnt[d][i] = 0;
        LU[d] = 0;
        LD[d] = 0;
      end else if (g) begin
        cnt[d][C[d]]++;
        if (X[d]) begin
          cnt[d][5+C[d]]++;
          cov_ent[C[d]]++;
        end
        if (D[d]) begin
          cnt[d][10]++;
          cov_res[0]++;
        end
        if (A[d]) begin
          cnt[d][11]++;
          cov_res[1]++;
        end
        if (F[d]) begin
          cnt[d][12]++;
          cov_res[2]++;
        end
        if (!B[d] && DUR[d] > 0) begin
          if (UP[d]) begin
            if (DUR[d] > LU[d]) LU[d] = DUR[d];
            cov_long[1]++;
          end else begin
            if (DUR[d] > LD[d]) LD[d] = DUR[d];
            cov_long[0]++;
          end
        end
      end
    end
    // Rule 7: duration and direction, every cycle
    for (int d = 0; d < NUM_PD; d++) begin
      if (B[d] && DUR[d] == 0) UP[d] = U[d];
      DUR[d] = B[d] ? ((DUR[d] + 1 > M32) ? M32 : DUR[d] + 1) : 0;
    end
    // Rules 10 and 11: a read of this cycle returns the values of cycle t + 1
    st_rd = 1'b0;
    if (s.rd === 1'b1) begin
      exp_rd_t e;
      v_rd = '0;
      if (s.addr[9] == 1'b0) begin
        d_rd = s.addr[8:4];
        if (d_rd >= NUM_PD) begin
          fail($sformatf("read strobe of the unmapped offset 0x%03h", s.addr));
        end else begin
          if (H_t[d_rd] >= 0 && t >= H_t[d_rd]) begin
            H[d_rd]   = H_new[d_rd];
            H_t[d_rd] = -1;
          end
          case (s.addr[3:0])
            ST_SEL:  v_rd = {28'd0, SEL[d_rd]};
            ST_LO: begin
              i_rd = SEL[d_rd];
              if (init) begin
                longint vv;
                vv          = value(d_rd, i_rd);
                v_rd        = vv[31:0];
                H_new[d_rd] = {flag(d_rd, i_rd), 15'd0, (i_rd < 5) ? vv[47:32] : 16'd0};
                if (flag(d_rd, i_rd)) cov_sat++;
                if (FRZ) cov_frz_rd++;
                if (flush_stage(d_rd) >= 0) cov_rd_stage[flush_stage(d_rd)]++;
              end else begin
                H_new[d_rd] = '0;
              end
              H_t[d_rd] = t + 2;
            end
            ST_HI:   v_rd = H[d_rd];
            default: v_rd = '0;  // ST_CMD
          endcase
        end
      end else begin
        case (s.addr)
          STATS_CTRL:   v_rd = {30'd0, FRZ, EN};
          STATS_STATUS: v_rd = {30'd0, g, init};
          STATS_CMD:    v_rd = '0;
          default:      fail($sformatf("read strobe of offset 0x%03h", s.addr));
        endcase
      end
      rd_pend = 1'b1;
      rd_exp  = v_rd;
      rd_off  = s.addr;
      e.off   = s.addr;
      e.data  = v_rd;
      e.t     = t;
      exp_rd.push_back(e);
      if (trace) $display("%t STATS read 0x%03h in cycle %0d = 0x%08h", $realtime, s.addr, t, v_rd);
    end
    // Register writes of this cycle, in effect from the next
    if (s.wr === 1'b1) begin
      if (s.addr[9] == 1'b0 && s.addr[3:0] == ST_SEL && s.addr[8:4] < NUM_PD) begin
        if (s.strb[0]) SEL[s.addr[8:4]] = s.wdata[3:0];
      end else if (s.addr == STATS_CTRL) begin
        if (s.strb[0]) begin
          EN  = s.wdata[0];
          FRZ = s.wdata[1];
        end
      end
    end
    // Rule 1: input registers
    for (int d = 0; d < NUM_PD; d++) begin
      int k;
      k = s.cls[d];
      if (k > 4) begin
        fail($sformatf("PD%0d state class %0d", d, k));
        k = 0;
      end
      if (k != C[d] && flush_stage(d) >= 0) cov_chg_stage[flush_stage(d)]++;
      X[d] = (k != C[d]);
      C[d] = k;
      B[d] = s.busy[d];
      U[d] = s.up[d];
      D[d] = s.den[d];
      A[d] = s.abt[d];
      F[d] = s.flt[d];
    end
    t++;
  endfunction

  // ---- The flush as seen at the RAM port (cover points only) --------------------------------
  // A RAM read of word d in a cycle with no ST_LO read strobe is the issue of d's flush (ISSUE in
  // that cycle i, ADD in i + 1, INC in i + 2), its write the WR stage (from i + 3 until the write).
  function void ram_port();
    while (arp_ram_probe_pkg::q_stats.size() > 0) begin
      arp_ram_probe_pkg::acc_t a;
      a = arp_ram_probe_pkg::q_stats.pop_front();
      if (a.addr >= NUM_PD) continue;
      if (a.we) fl_wr[a.addr] = a.t;
      else if (a.t >= NUM_PD && !rd_at(a.t)) fl_iss[a.addr] = a.t;
      if (trace) begin
        $display("%t STATS RAM %s word %0d in cycle %0d", $realtime, a.we ? "write" : "read",
                 a.addr, a.t);
      end
    end
  endfunction

  function bit rd_at(longint tc);
    foreach (arp_stats_probe_pkg::q[i]) begin
      if (arp_stats_probe_pkg::q[i].t == tc && arp_stats_probe_pkg::q[i].rd &&
          arp_stats_probe_pkg::q[i].addr[9] == 1'b0 && arp_stats_probe_pkg::q[i].addr[3:0] == ST_LO)
        return 1'b1;
    end
    foreach (exp_rd[i]) begin
      if (exp_rd[i].t == tc && exp_rd[i].off[9] == 1'b0 && exp_rd[i].off[3:0] == ST_LO) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Stage of d's flush in cycle t of the model (-1 none in flight), from the RAM port's accesses
  // up to the cycles the probes have recorded
  function int flush_stage(int unsigned d);
    longint i;
    i = fl_iss[d];
    if (i < 0) return -1;
    if (t == i) return 0;
    if (t == i + 1) return 1;
    if (t == i + 2) return 2;
    if (t > i + 2 && (fl_wr[d] < i || fl_wr[d] >= t)) return 3;
    return -1;
  endfunction

  // The domain whose flush issued last (from the RAM port), 0 if none yet
  function int unsigned last_issued();
    int unsigned b;
    b = 0;
    for (int d = 1; d < NUM_PD; d++) if (fl_iss[d] > fl_iss[b]) b = d;
    return b;
  endfunction

  // ---- Deposit of the saturation test ---------------------------------------------------------
  function void deposit(int unsigned d, longint v[NCNT]);
    for (int i = 0; i < NCNT; i++) cnt[d][i] = v[i];
    if (trace) $display("%t STATS deposit PD%0d in cycle %0d", $realtime, d, t);
  endfunction

  // ---- APB reads ------------------------------------------------------------------------------
  function bit owns(logic [15:0] addr);
    return addr >= STATS_BASE && addr < STATS_BASE + UNIT_RANGE;
  endfunction

  // A read of addr completed on APB with data: compared with the value of its read strobe (the
  // oldest read of that offset not yet completed)
  function void check_read(logic [15:0] addr, logic [31:0] data, bit chk);
    logic [9:0] off;
    tick();
    off = addr[9:0] & 10'h3FC;
    foreach (exp_rd[i]) begin
      if (exp_rd[i].off == off) begin
        n_reads_apb++;
        if (chk && data !== exp_rd[i].data) begin
          fail($sformatf(
               "APB read 0x%04h (strobe in cycle %0d): 0x%08h, expected 0x%08h",
               addr,
               exp_rd[i].t,
               data,
               exp_rd[i].data
               ));
        end
        for (int j = 0; j <= i; j++) void'(exp_rd.pop_front());
        return;
      end
    end
    fail($sformatf("APB read 0x%04h completed without a read strobe at the statistics unit", addr));
  endfunction

  function string summary();
    return $sformatf(
        {
          "%0d cycles, %0d recorded by the probe, %0d bulk runs, %0d reads at the unit, %0d on ",
          "APB; entries %0d %0d %0d %0d %0d, results %0d %0d %0d, saturated reads %0d, longest ",
          "down/up %0d/%0d, reads in flush stages %0d %0d %0d %0d, changes in flush stages %0d ",
          "%0d %0d %0d, clears in a flush %0d, frozen reads %0d"
        },
        t,
        n_samples,
        n_bulk,
        n_reads_port,
        n_reads_apb,
        cov_ent[0],
        cov_ent[1],
        cov_ent[2],
        cov_ent[3],
        cov_ent[4],
        cov_res[0],
        cov_res[1],
        cov_res[2],
        cov_sat,
        cov_long[0],
        cov_long[1],
        cov_rd_stage[0],
        cov_rd_stage[1],
        cov_rd_stage[2],
        cov_rd_stage[3],
        cov_chg_stage[0],
        cov_chg_stage[1],
        cov_chg_stage[2],
        cov_chg_stage[3],
        cov_clr_flush,
        cov_frz_rd
    );
  endfunction
endclass
