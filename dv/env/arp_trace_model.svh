// Cycle-exact reference model of the transition trace buffer (specification: transition trace
// buffer, record format, types and payloads, capture with the pending flags and the lost count,
// arbiter and FIFO, RAM port with the write pointer, wrap and stop, trigger, restart, clear walk,
// software read, registers of range 13 and interrupt 25). Its inputs are the cycles recorded by
// arp_trace_probe; the cycles between them carry no event, so the model steps them only while it
// has pending records, FIFO records or the clear walk, and jumps over the rest. It keeps the
// list of every record it formed (with the cycle and the source) and a copy of the RAM. Checked
// every cycle it steps: the read data of every read strobe, the range's event output (the stop
// pulse); at the RAM port (arp_ram_probe) every access in its cycle: the walk's zero writes, each
// record write (word, content: so the records' order and timestamps) and each fetch; and every
// APB read of the range against the value of its strobe (check_read). Cover points: a record of
// every type, a wrap, a trigger, each stop, a lost record, a fetch that holds a write back.
class arp_trace_model;
  localparam int unsigned NSRC = NUM_PD + 2 * NUM_DVFS + 2 * NUM_PLL + NUM_SENSOR + 6;
  localparam int unsigned B_PLL = NUM_PD + NUM_DVFS;
  localparam int unsigned B_TS = B_PLL + NUM_PLL;
  localparam int unsigned B_X = B_TS + NUM_SENSOR;
  localparam int unsigned DEPTH = TRACE_DEPTH;
  localparam int unsigned FIFO_N = 4;
  localparam int unsigned T_IDLE = 0;
  localparam int unsigned T_TRIG = 1;
  localparam int unsigned T_DONE = 2;

  typedef struct {
    logic [63:0] rec;
    int unsigned src;
    longint      t;         // event cycle
    bit          captured;
    bit          lost;
    longint      wr_t;      // cycle written to the RAM (-1 not written)
    int          word;
  } ev_t;

  typedef struct {
    longint      t;
    bit          we;
    int unsigned addr;
    logic [63:0] data;
  } acc_t;

  typedef struct {
    logic [9:0]  off;
    logic [31:0] data;
    longint      t;
  } exp_rd_t;

  // Registers
  logic [2:0] CTRL;
  logic [31:0] TYPE_EN;
  logic [31:0] PD_MASK;
  logic [31:0] TRIG_TYPES;
  logic [15:0] TRIG_POST;
  int unsigned RPTR;
  // Status
  bit WRAP;
  bit STOP_FULL;
  bit STOP_TRIG;
  int unsigned tstate;
  int unsigned remain;
  logic [31:0] TRIG_POS;
  int unsigned LOST;
  logic [63:0] DATA;
  bit DATA_VALID;
  int unsigned WPTR;
  // Sources, arbiter, FIFO, RAM
  bit P[NSRC];
  logic [63:0] rreg[NSRC];
  int rreg_ev[NSRC];  // index in evs of the record in the record register
  int unsigned R;
  int fifo[$];  // indices in evs
  logic [63:0] mem[DEPTH];
  // Per-unit tracking of the trace
  bit open[NUM_PD];
  logic [1:0] TO[NUM_PD];
  bit relock[NUM_PLL];
  longint unsigned n_droop[NUM_DVFS];  // droop throttle starts since reset, per DVFS domain
  // Records formed, expected accesses of the RAM port, reads
  ev_t evs[$];
  acc_t exp_acc[$];
  exp_rd_t exp_rd[$];
  bit rd_pend;
  logic [31:0] rd_exp;
  logic [9:0] rd_off;
  longint stop_evt_t;  // cycle of the write that stopped the trace
  // Time
  bit seen_rst;
  bit run;
  longint t;  // next cycle to step
  arp_trace_probe_pkg::smp_t last;
  bit have_last;
  // Errors, statistics, cover points
  int unsigned n_errors;
  int unsigned max_print;
  int unsigned n_reads_port;
  int unsigned n_reads_apb;
  int unsigned n_acc_checked;
  int unsigned n_written;
  int unsigned n_lost_model;
  int unsigned cov_type[16];  // records written of each type
  int unsigned cov_wrap;
  int unsigned cov_trig;
  int unsigned cov_stop_full;
  int unsigned cov_stop_trig;
  int unsigned cov_lost;
  int unsigned cov_fetch_hold;  // a fetch in a cycle in which a record waited in the FIFO
  int unsigned cov_clear_end;
  int unsigned cov_relock;
  int unsigned cov_cm[2];  // clock monitor faults formed: range, no-edge
  int unsigned max_fifo;
  bit trace;

  function new();
    n_errors  = 0;
    max_print = 50;
    trace     = $test$plusargs("TR_TRACE");
    seen_rst  = 1'b0;
    foreach (cov_type[i]) cov_type[i] = 0;
    cov_wrap       = 0;
    cov_trig       = 0;
    cov_stop_full  = 0;
    cov_stop_trig  = 0;
    cov_lost       = 0;
    cov_fetch_hold = 0;
    cov_clear_end  = 0;
    cov_relock     = 0;
    cov_cm         = '{0, 0};
    max_fifo       = 0;
    reset();
  endfunction

  function void reset();
    CTRL       = '0;
    TYPE_EN    = TR_TYPE_EN_RST;
    PD_MASK    = pd_all();
    TRIG_TYPES = '0;
    TRIG_POST  = '0;
    RPTR       = 0;
    WRAP       = 1'b0;
    STOP_FULL  = 1'b0;
    STOP_TRIG  = 1'b0;
    tstate     = T_IDLE;
    remain     = 0;
    TRIG_POS   = '0;
    LOST       = 0;
    DATA       = '0;
    DATA_VALID = 1'b0;
    WPTR       = 0;
    for (int s = 0; s < NSRC; s++) begin
      P[s]       = 1'b0;
      rreg[s]    = '0;
      rreg_ev[s] = -1;
    end
    R = NSRC - 1;
    fifo.delete();
    for (int i = 0; i < DEPTH; i++) mem[i] = '0;
    for (int d = 0; d < NUM_PD; d++) begin
      open[d] = 1'b0;
      TO[d]   = '0;
    end
    for (int p = 0; p < NUM_PLL; p++) relock[p] = 1'b0;
    for (int k = 0; k < NUM_DVFS; k++) n_droop[k] = 0;
    exp_acc.delete();
    exp_rd.delete();
    rd_pend    = 1'b0;
    stop_evt_t = -10;
    run        = 1'b0;
    have_last  = 1'b0;
    t          = 0;
  endfunction

  static function logic [31:0] pd_all();
    return 32'((64'd1 << NUM_PD) - 1);
  endfunction

  function void fail(string msg);
    n_errors++;
    if (n_errors <= max_print) $error("TRACE MODEL cycle %0d (%t): %s", t, $realtime, msg);
  endfunction

  function bit init_done();
    return t >= DEPTH;
  endfunction

  function bit stopped();
    return STOP_FULL || STOP_TRIG;
  endfunction

  function logic [31:0] status();
    logic        [31:0] v;
    int unsigned        ts;
    v        = '0;
    v[0]     = init_done();
    v[1]     = CTRL[0] && init_done() && !stopped();
    v[2]     = WRAP;
    v[3]     = STOP_FULL;
    v[4]     = STOP_TRIG;
    ts       = (tstate == T_IDLE) ? (CTRL[2] ? 1 : 0) : ((tstate == T_TRIG) ? 2 : 3);
    v[6:5]   = 2'(ts);
    v[7]     = DATA_VALID;
    v[31:16] = 16'(WPTR);
    return v;
  endfunction

  function logic [31:0] read_val(logic [9:0] off);
    case (off)
      TR_CTRL:       return {29'd0, CTRL};
      TR_TYPE_EN:    return TYPE_EN;
      TR_PD_MASK:    return PD_MASK;
      TR_TRIG_TYPES: return TRIG_TYPES;
      TR_TRIG_POST:  return {16'd0, TRIG_POST};
      TR_STATUS:     return status();
      TR_TRIG_POS:   return TRIG_POS;
      TR_LOST:       return 32'(LOST);
      TR_RPTR:       return 32'(RPTR);
      TR_DATA_LO:    return DATA_VALID ? DATA[31:0] : 32'h0;
      TR_DATA_HI:    return DATA_VALID ? DATA[63:32] : 32'h0;
      TR_INFO:       return arp_reg_model::tr_info();
      default:       return 32'h0;
    endcase
  endfunction

  static function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] v;
    v = old;
    for (int b = 0; b < 4; b++) if (strb[b]) v[8*b+:8] = data[8*b+:8];
    return v;
  endfunction

  // ---- Records of one cycle ------------------------------------------------------------------
  static function logic [63:0] mk(logic [31:0] ts, int unsigned typ, int unsigned inst,
                                  logic [21:0] pay);
    return {ts, 4'(typ), 6'(inst), pay};
  endfunction

  // Records produced in the cycle of sample s, one per source at most (the tracking flops of the
  // power domains, the PLLs' relock flags are updated here, at the end of the cycle)
  function void produce(arp_trace_probe_pkg::smp_t s, ref bit prod[NSRC],
                        ref logic [63:0] rec[NSRC]);
    for (int i = 0; i < NSRC; i++) prod[i] = 1'b0;
    // Type 0: power domains
    for (int d = 0; d < NUM_PD; d++) begin
      logic [ 6:0] e;
      logic [21:0] pay;
      int          res;
      bit          clr;
      e = s.pd_evt[d];  // arp_pd_evt_t: {done, denied, fault, wake, fclr_done, fclr_fail, aborted}
      res = 0;
      clr = 1'b0;
      if (open[d]) begin
        if (e[6]) res = 1;
        else if (e[5]) res = 2;
        else if (e[4]) res = 3;
        else if (e[0]) res = 4;
      end else begin
        if (e[2]) res = 1;
        else if (e[1]) res = 3;
        else if (e[5]) res = 2;
        clr = (res != 0);
      end
      if (res != 0) begin
        pay        = '0;
        pay[1:0]   = s.cur_p[d];
        pay[3:2]   = clr ? 2'd0 : TO[d];
        pay[6:4]   = 3'(res);
        pay[9:7]   = clr ? 3'd0 : s.cause[d];
        pay[10]    = clr;
        pay[13:11] = (res == 4) ? s.abort_stage[d] : 3'd0;
        pay[16:14] = (res == 3) ? s.fault_code[d] : 3'd0;
        prod[d]    = 1'b1;
        rec[d]     = mk(s.ts, 0, d, pay);
        if (clr) cov_clear_end++;
        open[d] = 1'b0;
      end
      // A start: busy now, not in FAULT, idle in the cycle before
      if (s.busy[d] && !s.fault[d] && !s.busy_p[d]) begin
        if (open[d]) fail($sformatf("PD%0d: a start with a transition open", d));
        open[d] = 1'b1;
        TO[d]   = s.tgt_p[d];
      end
    end
    // Type 1: DVFS
    for (int k = 0; k < NUM_DVFS; k++) begin
      if (s.dvfs_evt[k] != 0) begin
        logic [21:0] pay;
        pay            = 22'(s.dvfs_pay[k]);
        pay[12]        = s.dvfs_evt[k][1];
        prod[NUM_PD+k] = 1'b1;
        rec[NUM_PD+k]  = mk(s.ts, 1, k, pay);
      end
    end
    // Types 2, 3, 4: PLLs
    for (int p = 0; p < NUM_PLL; p++) begin
      logic [2:0] e;
      e = s.pll_evt[p];  // {lock_err, loss, locked}
      if (e != 0) begin
        logic [21:0] pay;
        int          typ;
        typ = e[1] ? 3 : (relock[p] ? 4 : 2);
        if (typ == 4) cov_relock++;
        pay           = '0;
        pay[7:0]      = s.pll_cfg[p];
        pay[8]        = e[0];
        pay[9]        = e[2];
        pay[10]       = e[1];
        pay[18:11]    = s.pll_loss_cnt[p];
        pay[21:19]    = s.pll_state[p];
        prod[B_PLL+p] = 1'b1;
        rec[B_PLL+p]  = mk(s.ts, typ, p, pay);
      end
      if (e[1]) relock[p] = 1'b1;
      else if (e[0] || e[2]) relock[p] = 1'b0;
    end
    // Type 5: sensors
    for (int x = 0; x < NUM_SENSOR; x++) begin
      if (s.ts_evt[x] != 0) begin
        logic [21:0] pay;
        pay          = '0;
        pay[5:0]     = s.ts_evt[x];
        pay[7:6]     = s.ts_level[x];
        pay[17:8]    = s.ts_avg[x];
        pay[18]      = s.ts_failed[x];
        prod[B_TS+x] = 1'b1;
        rec[B_TS+x]  = mk(s.ts, 5, x, pay);
      end
    end
    // Types 6 to 10
    if (s.emg_evt != 0) begin
      logic [21:0] pay;
      pay       = '0;
      pay[3:0]  = s.emg_evt;
      pay[5:4]  = s.emg_step;
      pay[6]    = s.emg_by_timeout;
      pay[7]    = s.emg_by_trig;
      prod[B_X] = 1'b1;
      rec[B_X]  = mk(s.ts, 6, 0, pay);
    end
    if (s.sys_evt[0] || s.sys_evt[2] || s.sys_evt[3]) begin
      logic [21:0] pay;
      pay         = '0;
      pay[2:0]    = s.sys_cur;
      pay[5:3]    = s.sys_tgt;
      pay[6]      = s.sys_evt[0];
      pay[7]      = s.sys_evt[2];
      pay[8]      = s.sys_evt[3];
      prod[B_X+1] = 1'b1;
      rec[B_X+1]  = mk(s.ts, 7, 0, pay);
    end
    if (s.sys_sleep && !s.sys_sleep_p) begin
      logic [21:0] pay;
      pay         = '0;
      pay[2:0]    = s.sys_cur;
      pay[5:3]    = s.sys_tgt;
      prod[B_X+2] = 1'b1;
      rec[B_X+2]  = mk(s.ts, 8, 0, pay);
    end
    if (s.sys_evt[1]) begin
      logic [21:0] pay;
      pay         = '0;
      pay[4:0]    = s.sys_cause;
      pay[7:5]    = s.sys_cur;
      pay[8]      = s.sys_evt[2];
      prod[B_X+3] = 1'b1;
      rec[B_X+3]  = mk(s.ts, 9, 0, pay);
    end
    if (s.viol) begin
      logic [21:0] pay;
      pay         = '0;
      pay[13:0]   = s.viol_addr[15:2];
      pay[14]     = s.viol_write;
      prod[B_X+4] = 1'b1;
      rec[B_X+4]  = mk(s.ts, 10, 0, pay);
    end
    // Type 11: clock monitor m, a cycle with either fault pulse; the payload is the input's
    for (int m = 0; m <= NUM_PLL; m++) begin
      if (s.clkmon_evt[m]) begin
        logic [21:0] pay;
        pay = s.clkmon_info[m];
        // The monitor's decision makes one fault kind; a no-edge fault has no answer (count 0),
        // a range fault a judged, answered window (a count of at least one edge)
        if (pay[20] == pay[21])
          fail($sformatf(
               "clock monitor %0d: fault pulse with RANGE %0b NO_EDGE %0b", m, pay[20], pay[21]));
        else if (pay[21] && pay[19:0] != 0)
          fail($sformatf("clock monitor %0d: no-edge fault with count %0d", m, pay[19:0]));
        else if (pay[20] && pay[19:0] == 0)
          fail($sformatf("clock monitor %0d: range fault with count 0", m));
        prod[B_X+5+m] = 1'b1;
        rec[B_X+5+m]  = mk(s.ts, 11, m, pay);
        cov_cm[pay[21]]++;
      end
    end
    // Type 12: droop throttle start of DVFS domain k; payload DVFS_DROOP_CNT [15:0] with this
    // start, which is also the number of starts since reset (the count has no clear)
    for (int k = 0; k < NUM_DVFS; k++) begin
      if (s.droop_evt[k]) begin
        logic [21:0] pay;
        n_droop[k]++;
        pay       = '0;
        pay[15:0] = s.droop_info[k][15:0];
        if (s.droop_info[k][15:0] != 16'(n_droop[k]))
          fail($sformatf(
               "droop start %0d of DVFS %0d: count input %0d (bits 15:0)",
               n_droop[k],
               k,
               s.droop_info[k][15:0]
               ));
        prod[B_X+6+NUM_PLL+k] = 1'b1;
        rec[B_X+6+NUM_PLL+k]  = mk(s.ts, 12, k, pay);
      end
    end
  endfunction

  // ---- One cycle ------------------------------------------------------------------------------
  function void step(arp_trace_probe_pkg::smp_t s);
    bit                 prod     [NSRC];
    logic        [63:0] rec      [NSRC];
    bit                 cap      [NSRC];
    int                 g;
    int unsigned        n_lost;
    bit                 restart;
    bit                 lclr;
    bit                 fetch;
    int unsigned        f_addr;
    bit                 wr_rec;
    bit                 stop_now;
    int                 fifo_n0;
    // Outputs of this cycle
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
    if (s.evt !== {7'd0, stop_evt_t == t - 1}) begin
      fail($sformatf(
           "event output 0x%02h, expected 0x%02h (the stop pulse)",
           s.evt,
           {
             7'd0, stop_evt_t == t - 1
           }
           ));
    end
    if (s.wr === 1'b1 && s.rd === 1'b1) fail("read and write strobe in one cycle");
    // Records produced and captured in this cycle
    produce(s, prod, rec);
    for (int i = 0; i < NSRC; i++) begin
      int unsigned typ;
      typ = rec[i][31:28];
      cap[i] = prod[i] && CTRL[0] && init_done() && !stopped() && TYPE_EN[typ] &&
          (i >= NUM_PD || PD_MASK[i]);
      if (prod[i]) begin
        ev_t e;
        e.rec      = rec[i];
        e.src      = i;
        e.t        = t;
        e.captured = cap[i];
        e.lost     = 1'b0;
        e.wr_t     = -1;
        e.word     = -1;
        evs.push_back(e);
        if (trace)
          $display(
              "%t TRACE record src %0d type %0d in cycle %0d: 0x%016h%s",
              $realtime,
              i,
              typ,
              t,
              rec[i],
              cap[i] ? "" : " (not captured)"
          );
      end
    end
    // Commands of this cycle
    restart = s.wr === 1'b1 && s.addr == TR_CMD && s.strb[0] && s.wdata[0];
    lclr    = s.wr === 1'b1 && s.addr == TR_CMD && s.strb[0] && !s.wdata[0] && s.wdata[1];
    // Arbiter: the pending flags and the FIFO's count at the start of the cycle
    g       = -1;
    fifo_n0 = fifo.size();
    if (fifo_n0 < FIFO_N) begin
      for (int j = 1; j <= NSRC; j++) begin
        int unsigned x;
        x = (R + j) % NSRC;
        if (P[x]) begin
          g = x;
          break;
        end
      end
    end
    // RAM port: the walk, a fetch, the FIFO's oldest record
    fetch  = 1'b0;
    f_addr = 0;
    wr_rec = 1'b0;
    if (!init_done()) begin
      acc_t a;
      a.t    = t;
      a.we   = 1'b1;
      a.addr = t;
      a.data = '0;
      exp_acc.push_back(a);
      mem[t] = '0;
    end else begin
      if (s.wr === 1'b1 && s.addr == TR_RPTR) begin
        fetch  = 1'b1;
        f_addr = merge(32'(RPTR), s.wdata, s.strb) % DEPTH;
      end else if (s.rd === 1'b1 && s.addr == TR_DATA_HI) begin
        fetch  = 1'b1;
        f_addr = (RPTR + 1) % DEPTH;
      end
      if (fetch) begin
        acc_t a;
        a.t    = t;
        a.we   = 1'b0;
        a.addr = f_addr;
        a.data = '0;
        exp_acc.push_back(a);
        if (fifo_n0 > 0 && !stopped()) cov_fetch_hold++;
      end else if (fifo_n0 > 0 && !stopped()) begin
        wr_rec = 1'b1;
      end
    end
    // Reads of this cycle (values of this cycle)
    if (s.rd === 1'b1) begin
      exp_rd_t e;
      rd_pend = 1'b1;
      rd_off  = s.addr;
      rd_exp  = read_val(s.addr);
      e.off   = s.addr;
      e.data  = rd_exp;
      e.t     = t;
      exp_rd.push_back(e);
      if (trace)
        $display("%t TRACE read 0x%03h in cycle %0d = 0x%08h", $realtime, s.addr, t, rd_exp);
    end
    // The record write and its pointer, wrap, stop and trigger effects
    stop_now = 1'b0;
    if (wr_rec) begin
      int          ei;
      acc_t        a;
      int unsigned typ;
      ei     = fifo.pop_front();
      a.t    = t;
      a.we   = 1'b1;
      a.addr = WPTR;
      a.data = evs[ei].rec;
      exp_acc.push_back(a);
      mem[WPTR]    = evs[ei].rec;
      evs[ei].wr_t = t;
      evs[ei].word = WPTR;
      n_written++;
      typ = evs[ei].rec[31:28];
      cov_type[typ]++;
      if (!restart) begin
        // Trigger, with the values in effect in this cycle
        if (tstate == T_IDLE && CTRL[2] && TRIG_TYPES[typ]) begin
          TRIG_POS = {1'b1, 15'd0, 16'(WPTR)};
          cov_trig++;
          if (TRIG_POST == 0) begin
            tstate    = T_DONE;
            STOP_TRIG = 1'b1;
            stop_now  = 1'b1;
            cov_stop_trig++;
          end else begin
            tstate = T_TRIG;
            remain = TRIG_POST;
          end
        end else if (tstate == T_TRIG) begin
          remain--;
          if (remain == 0) begin
            tstate    = T_DONE;
            STOP_TRIG = 1'b1;
            stop_now  = 1'b1;
            cov_stop_trig++;
          end
        end
        if (WPTR == DEPTH - 1) begin
          if (CTRL[1]) begin
            STOP_FULL = 1'b1;
            stop_now  = 1'b1;
            cov_stop_full++;
          end else begin
            WRAP = 1'b1;
            cov_wrap++;
          end
        end
        WPTR = (WPTR + 1) % DEPTH;
      end
    end
    // Pending flags, the lost count, the FIFO push
    n_lost = 0;
    if (g >= 0) fifo.push_back(rreg_ev[g]);
    for (int i = 0; i < NSRC; i++) begin
      if (cap[i] && (!P[i] || g == i)) begin
        rreg[i]    = rec[i];
        rreg_ev[i] = evs.size() - 1 - n_prod_after(prod, i);
        P[i]       = 1'b1;
      end else if (cap[i]) begin
        n_lost++;
        evs[evs.size()-1-n_prod_after(prod, i)].lost = 1'b1;
      end else if (g == i) begin
        P[i] = 1'b0;
      end
    end
    if (g >= 0) R = g;
    if (stop_now || restart) begin
      // The stop's (or restart's) discard: every pending flag, the FIFO, this cycle's captures
      for (int i = 0; i < NSRC; i++) P[i] = 1'b0;
      fifo.delete();
      n_lost = 0;
      if (stop_now) stop_evt_t = t;
    end
    if (fifo.size() > max_fifo) max_fifo = fifo.size();
    if (n_lost > 0) cov_lost++;
    n_lost_model += n_lost;
    if (restart || lclr) LOST = (n_lost > 16'hFFFF) ? 16'hFFFF : n_lost;
    else LOST = (LOST + n_lost > 16'hFFFF) ? 16'hFFFF : LOST + n_lost;
    if (restart) begin
      WPTR      = 0;
      WRAP      = 1'b0;
      STOP_FULL = 1'b0;
      STOP_TRIG = 1'b0;
      tstate    = T_IDLE;
      TRIG_POS  = '0;
      R         = NSRC - 1;
    end
    // The fetch's data and the read pointer
    if (fetch) begin
      DATA       = mem[f_addr];
      DATA_VALID = 1'b1;
    end
    if (s.rd === 1'b1 && s.addr == TR_DATA_HI) RPTR = (RPTR + 1) % DEPTH;
    // Register writes, in effect from the next cycle
    if (s.wr === 1'b1) begin
      case (s.addr)
        TR_CTRL:       CTRL = 3'(merge({29'd0, CTRL}, s.wdata, s.strb));
        TR_TYPE_EN:    TYPE_EN = merge(TYPE_EN, s.wdata, s.strb) & TR_TYPE_EN_RST;
        TR_PD_MASK:    PD_MASK = merge(PD_MASK, s.wdata, s.strb) & pd_all();
        TR_TRIG_TYPES: TRIG_TYPES = merge(TRIG_TYPES, s.wdata, s.strb) & TR_TYPE_EN_RST;
        TR_TRIG_POST:  TRIG_POST = 16'(merge({16'd0, TRIG_POST}, s.wdata, s.strb));
        TR_RPTR:       RPTR = merge(32'(RPTR), s.wdata, s.strb) % DEPTH;
        TR_CMD:        ;
        default:       fail($sformatf("write strobe of offset 0x%03h", s.addr));
      endcase
    end
    t++;
  endfunction

  // Records produced in this cycle by sources above i (they were pushed after i's)
  static function int n_prod_after(ref bit prod[NSRC], input int unsigned i);
    int n;
    n = 0;
    for (int j = i + 1; j < NSRC; j++) if (prod[j]) n++;
    return n;
  endfunction

  function bit busy();
    if (!init_done() || fifo.size() > 0 || rd_pend || stop_evt_t >= t - 1) return 1'b1;
    for (int i = 0; i < NSRC; i++) if (P[i]) return 1'b1;
    return 1'b0;
  endfunction

  // ---- Taking the probe's cycles --------------------------------------------------------------
  function void tick();
    while (arp_trace_probe_pkg::q.size() > 0) take(arp_trace_probe_pkg::q.pop_front());
    if (run && !arp_trace_probe_pkg::in_reset) advance(arp_trace_probe_pkg::t_now);
    check_port();
  endfunction

  function void take(arp_trace_probe_pkg::smp_t s);
    if (s.rst_n === 1'b0) seen_rst = 1'b1;
    if (!seen_rst) return;
    if (s.rst_n !== 1'b1) begin
      reset();
      arp_ram_probe_pkg::q_trace.delete();
      return;
    end
    if (!run) begin
      run = 1'b1;
      t   = 0;
    end
    advance(s.t);
    if (longint'(s.t) != t) begin
      fail($sformatf("recorded cycle %0d, the model is at cycle %0d", s.t, t));
      t = s.t;
    end
    step(s);
    last      = s;
    have_last = 1'b1;
  endfunction

  // Quiet cycles up to (not including) cycle tn: stepped while anything is in flight, else skipped
  function void advance(longint tn);
    arp_trace_probe_pkg::smp_t q;
    if (!have_last) begin
      if (tn > t) fail($sformatf("cycles %0d to %0d not recorded after the reset", t, tn - 1));
      return;
    end
    q             = last;
    q.wr          = 1'b0;
    q.rd          = 1'b0;
    q.evt         = '0;
    q.pd_evt      = '0;
    q.dvfs_evt    = '0;
    q.pll_evt     = '0;
    q.ts_evt      = '0;
    q.emg_evt     = '0;
    q.sys_evt     = '0;
    q.viol        = 1'b0;
    q.clkmon_evt  = '0;
    q.droop_evt   = '0;
    q.busy_p      = last.busy;
    q.cur_p       = last.cur;
    q.sys_sleep_p = last.sys_sleep;
    while (t < tn) begin
      if (!busy()) begin
        t = tn;
        break;
      end
      q.t = t;
      step(q);
    end
  endfunction

  // Every access of the RAM port up to the model's cycle, in order, against the expected ones
  function void check_port();
    while (arp_ram_probe_pkg::q_trace.size() > 0 && arp_ram_probe_pkg::q_trace[0].t < t) begin
      arp_ram_probe_pkg::acc_t a;
      a = arp_ram_probe_pkg::q_trace.pop_front();
      if (exp_acc.size() == 0 || exp_acc[0].t > longint'(a.t)) begin
        fail($sformatf(
             "RAM %s of word %0d in cycle %0d (0x%016h): none expected",
             a.we ? "write" : "read",
             a.addr,
             a.t,
             a.wdata
             ));
        continue;
      end
      while (exp_acc.size() > 0 && exp_acc[0].t < longint'(a.t)) begin
        fail($sformatf(
             "RAM %s of word %0d expected in cycle %0d (0x%016h) is missing",
             exp_acc[0].we ? "write" : "read",
             exp_acc[0].addr,
             exp_acc[0].t,
             exp_acc[0].data
             ));
        void'(exp_acc.pop_front());
      end
      if (exp_acc.size() == 0) continue;
      n_acc_checked++;
      if (a.we !== exp_acc[0].we || a.addr != exp_acc[0].addr ||
          (a.we && a.wdata !== exp_acc[0].data)) begin
        fail($sformatf(
             "RAM access in cycle %0d: %s word %0d 0x%016h, expected %s word %0d 0x%016h",
             a.t,
             a.we ? "write" : "read",
             a.addr,
             a.wdata,
             exp_acc[0].we ? "write" : "read",
             exp_acc[0].addr,
             exp_acc[0].data
             ));
      end
      void'(exp_acc.pop_front());
    end
    // Expected accesses the port did not make (the probe has seen every cycle below t)
    while (exp_acc.size() > 0 && exp_acc[0].t < t - 1 &&
           (arp_ram_probe_pkg::q_trace.size() == 0 ||
            arp_ram_probe_pkg::q_trace[0].t > exp_acc[0].t)) begin
      fail($sformatf(
           "RAM %s of word %0d expected in cycle %0d (0x%016h) is missing",
           exp_acc[0].we ? "write" : "read",
           exp_acc[0].addr,
           exp_acc[0].t,
           exp_acc[0].data
           ));
      void'(exp_acc.pop_front());
    end
  endfunction

  // ---- Queries of the tests -------------------------------------------------------------------
  // Records of source range [s0, s1) captured at or after cycle t0, in the order written
  function int n_written_since(longint t0);
    int n;
    n = 0;
    foreach (evs[i]) if (evs[i].t >= t0 && evs[i].wr_t >= 0) n++;
    return n;
  endfunction

  // ---- APB reads ------------------------------------------------------------------------------
  function bit owns(logic [15:0] addr);
    return addr >= TRACE_BASE && addr < TRACE_BASE + UNIT_RANGE;
  endfunction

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
    fail($sformatf("APB read 0x%04h completed without a read strobe at the trace buffer", addr));
  endfunction

  function string summary();
    string s;
    s = $sformatf(
        {
          "%0d cycles, %0d records formed, %0d written, %0d lost, %0d RAM accesses checked, ",
          "%0d reads at the unit, %0d on APB, FIFO up to %0d; wraps %0d, triggers %0d, stops ",
          "full %0d trig %0d, cycles with a loss %0d, fetches holding a write %0d, clear ends ",
          "%0d, relocks %0d, clock monitor faults range %0d no-edge %0d; written by type"
        },
        t,
        evs.size(),
        n_written,
        n_lost_model,
        n_acc_checked,
        n_reads_port,
        n_reads_apb,
        max_fifo,
        cov_wrap,
        cov_trig,
        cov_stop_full,
        cov_stop_trig,
        cov_lost,
        cov_fetch_hold,
        cov_clear_end,
        cov_relock,
        cov_cm[0],
        cov_cm[1]
    );
    for (int i = 0; i < 13; i++) s = {s, $sformatf(" %0d", cov_type[i])};
    return s;
  endfunction
endclass
