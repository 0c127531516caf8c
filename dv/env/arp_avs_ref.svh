// Reference model of the AVS units (specification: adaptive voltage scaling; AVS range), one per
// DVFS domain, cycle by cycle from the unit's inputs: the AVS_CTRL enable as it reaches the unit,
// the DVFS controller's settled and target, the AVS acknowledge, and the monitor pins. It models
// the register contents software wrote (AVS_CTRL, AVS_TIMING, AVS_TGT_i, AVS_VLIM_i, AVS_OFS_i),
// the effective codes, the loop state, the rounds and the decisions, and checks at the pins:
// - the round start: every ready monitor (taking part, its handshake ended) requests together,
//   16 x max(period, 1) cycles after WAIT was entered (the domain settling, the enable, a
//   decision or an AVS step's end, or STOPPED left at the edge after the first cycle in which a
//   monitor takes part again: a failed clear counts from the end of the cycle it reaches the
//   unit, as STOPPED is entered at the edge after the cycle in which no monitor takes part);
//   a monitor with a pending handshake is left out; with none
//   ready the loop waits in WAIT (count held) and starts at the edge after the first cycle in
//   which one is ready (the acknowledge synchronizer makes "ended" 1 of 2 cycles);
// - each capture 2 or 3 cycles after the acknowledge rose at the pin (the synchronizer), the
//   request held while it waits, a timed-out request held until its late acknowledge;
// - no request outside a round, none withdrawn;
// - each monitor's timeout from its round's start, whether or not the round is abandoned (a
//   monitor of an abandoned round not captured in time fails as in MEASURE);
// - the AVS step request 4 edges after the last capture's edge, only after a decision to step,
//   released after the acknowledge, and the next round one period after its end.
// Decisions (lowest count, band, up step 1, 2 or 4 codes, down step one, clamps, events limit,
// timeout, bound and none, failed monitors), AVS_STATUS, AVS_EVT, AVS_CNT_m and AVS_OFS_i are
// predicted for the register checks. The DVFS reference model takes its voltage codes from
// eff_code (the effective code of each point). Times are aon_clk cycles, sampled 1 ns after the
// rising edge: the value of cycle n is the value the flops took at edge n. The monitor enables
// and the failed clear of an AVS_CTRL write are taken as they reach the unit (a posted write
// arrives some cycles after its APB transfer), as the loop enable is.
class arp_avs_ref;
  // Loop states (AVS_STATUS[2:0]), with the unit's DECIDE and ADJUST sub-steps
  typedef enum int {
    S_OFF     = 0,
    S_SUSP    = 1,
    S_WAIT    = 2,
    S_MEASURE = 3,
    S_DEC_LD  = 4,
    S_DEC_CMP = 5,
    S_ADJ_T1  = 6,
    S_ADJ_T2  = 7,
    S_ADJ_REQ = 8,
    S_ADJ_REL = 9,
    S_STOPPED = 10
  } st_e;

  // Decisions of a round (cover points and the log)
  typedef enum int {
    D_UP       = 0,  // below target, step up
    D_DOWN     = 1,  // above the band, step down
    D_BAND     = 2,  // inside the band
    D_LIMIT    = 3,  // below target at vmax
    D_AT_VMIN  = 4,  // above the band at vmin
    D_TIMEOUT  = 5,  // a monitor timed out: no decision
    D_ABANDON  = 6,  // the domain stopped being settled in the round
    D_BOUND_UP = 7,  // a step up that reached vmax
    D_BOUND_DN = 8   // a step down that reached vmin
  } dec_e;
  localparam int unsigned NUM_DEC = 9;

  // Event bits of AVS_EVT
  localparam int unsigned E_LIMIT = 0;
  localparam int unsigned E_TIMEOUT = 1;
  localparam int unsigned E_BOUND = 2;
  localparam int unsigned E_NONE = 3;

  // Register offsets in a domain's block (specification: AVS range)
  localparam logic [7:0] AVS_CTRL = 8'h00;
  localparam logic [7:0] AVS_TIMING = 8'h04;
  localparam logic [7:0] AVS_STATUS = 8'h08;
  localparam logic [7:0] AVS_EVT = 8'h0C;
  localparam logic [7:0] AVS_CNT0 = 8'h10;
  localparam logic [7:0] AVS_TGT0 = 8'h40;
  localparam logic [7:0] AVS_VLIM0 = 8'h80;
  localparam logic [7:0] AVS_OFS0 = 8'hC0;
  localparam logic [15:0] AVS_BASE = 16'h3000;

  string tag;
  virtual arp_avs_intf vif;
  arp_avs_base_src base_src;  // OPP_i voltage codes (the DVFS register model)
  arp_avs_cov cov;
  longint now;
  int unsigned n_errors;
  bit check_en;  // pin checks on (off in a test that breaks the pin protocol)

  // Registers software wrote (the loop's offset writes go into ofs)
  logic [31:0] ctrl[NUM_DVFS];
  logic [31:0] timing[NUM_DVFS];
  logic [31:0] tgt[NUM_DVFS][NUM_OPP];
  logic [15:0] vlim[NUM_DVFS][NUM_OPP];
  logic [8:0] ofs[NUM_DVFS][NUM_OPP];
  // Predicted read-only and event registers
  logic [3:0] evt[NUM_DVFS];
  int unsigned n_irq[NUM_DVFS];  // events that set IRQ_AVS (instance k)
  logic [3:0] sts_entry[NUM_DVFS];
  logic [7:0] sts_code[NUM_DVFS];
  logic [15:0] sts_low[NUM_DVFS];
  logic [15:0] cnt_val[NUM_DVFS][NUM_ROSC];
  bit cnt_valid[NUM_DVFS][NUM_ROSC];
  bit cnt_tout[NUM_DVFS][NUM_ROSC];
  bit failed[NUM_DVFS][NUM_ROSC];
  longint t_reg_chg[NUM_DVFS];  // last cycle a predicted register value changed

  // Loop
  st_e st[NUM_DVFS];
  int unsigned pcnt[NUM_DVFS];  // period count
  bit pcnt_exact[NUM_DVFS];  // the period count's start is known to the cycle
  int entry[NUM_DVFS];  // round's entry
  int unsigned rcnt[NUM_DVFS];  // cycle of the round (1 in its first)
  bit in_round[NUM_DVFS];  // a round's handshakes are counted (not abandoned)
  bit round_tout[NUM_DVFS];
  bit part[NUM_DVFS][NUM_ROSC];  // monitor takes part in the round in flight
  bit done[NUM_DVFS][NUM_ROSC];
  logic [15:0] rcnt_val[NUM_DVFS][NUM_ROSC];
  bit step_pend[NUM_DVFS];
  logic [7:0] step_code[NUM_DVFS];  // new effective code of a step
  int step_entry[NUM_DVFS];
  // Each monitor's timeout runs from its round's start until its capture or its timeout, also
  // after the round is abandoned
  bit tmo_on[NUM_DVFS][NUM_ROSC];
  int unsigned tmo_cnt[NUM_DVFS][NUM_ROSC];  // cycle of the monitor's round (1 in its first)
  // Handshakes at the pins
  logic req_q[NUM_DVFS][NUM_ROSC];
  logic ack_h[NUM_DVFS][NUM_ROSC][3];  // acknowledge at the pins, cycles n, n-1, n-2
  logic [15:0] cnt_pin_q[NUM_DVFS][NUM_ROSC];
  longint t_ack_hi[NUM_DVFS][NUM_ROSC];  // first cycle the acknowledge was seen high
  bit late[NUM_DVFS][NUM_ROSC];  // this handshake timed out: its count is dropped
  bit hs_open[NUM_DVFS][NUM_ROSC];  // the request rose and its handshake has not ended
  // Inputs of the previous cycle
  logic en_q[NUM_DVFS];
  logic settled_q[NUM_DVFS];
  logic [3:0] tgt_q[NUM_DVFS];
  logic aack_q[NUM_DVFS];
  logic mon_en_q[NUM_DVFS][NUM_ROSC];  // monitor enable at the unit in the previous cycle
  logic fclr_q[NUM_DVFS][NUM_ROSC];  // failed clear at the unit in the previous cycle
  logic areq_q[NUM_DVFS];
  longint t_en_mismatch[NUM_DVFS];
  // Counts
  int unsigned n_rounds[NUM_DVFS];
  int unsigned n_steps[NUM_DVFS];
  int unsigned n_dec[NUM_DVFS][NUM_DEC];
  int unsigned n_evt[NUM_DVFS][4];
  longint t_round_start[NUM_DVFS];
  int unsigned hold_run[NUM_DVFS];  // cycles of the hold in progress
  int unsigned n_hold_cyc[NUM_DVFS];  // WAIT cycles with the period counted and none ready
  int unsigned n_hold_start[NUM_DVFS];  // rounds that started after such a hold
  int unsigned n_left_out[NUM_DVFS];  // rounds that left a monitor taking part out (pending)
  int unsigned n_tout_out[NUM_DVFS];  // timeouts of monitors outside the round in progress
  longint t_round_end[NUM_DVFS];
  string log[NUM_DVFS][$];

  function new(virtual arp_avs_intf vif, arp_avs_cov cov);
    this.vif = vif;
    this.cov = cov;
    tag      = "AVS REF";
    base_src = null;
    check_en = 1'b1;
    reset();
  endfunction

  function void reset();
    now      = 0;
    n_errors = 0;
    for (int k = 0; k < NUM_DVFS; k++) begin
      ctrl[k] = 32'h0;
      for (int m = 0; m < NUM_ROSC; m++) ctrl[k][8+m] = 1'b1;
      timing[k] = 32'h0100_0040;
      for (int i = 0; i < NUM_OPP; i++) begin
        tgt[k][i]  = 32'hFFFF_0000;
        vlim[k][i] = 16'hFF00;
        ofs[k][i]  = '0;
      end
      evt[k]           = '0;
      n_irq[k]         = 0;
      sts_entry[k]     = '0;
      sts_code[k]      = '0;
      sts_low[k]       = '0;
      t_reg_chg[k]     = 0;
      st[k]            = S_OFF;
      pcnt[k]          = 0;
      pcnt_exact[k]    = 1'b1;
      entry[k]         = 0;
      rcnt[k]          = 0;
      in_round[k]      = 1'b0;
      round_tout[k]    = 1'b0;
      step_pend[k]     = 1'b0;
      step_code[k]     = '0;
      step_entry[k]    = 0;
      en_q[k]          = 1'b0;
      settled_q[k]     = 1'b0;
      tgt_q[k]         = '0;
      aack_q[k]        = 1'b0;
      areq_q[k]        = 1'b0;
      t_en_mismatch[k] = -1;
      n_rounds[k]      = 0;
      n_steps[k]       = 0;
      t_round_start[k] = -1;
      n_hold_cyc[k]    = 0;
      hold_run[k]      = 0;
      n_hold_start[k]  = 0;
      n_left_out[k]    = 0;
      n_tout_out[k]    = 0;
      t_round_end[k]   = -1;
      for (int d = 0; d < NUM_DEC; d++) n_dec[k][d] = 0;
      for (int e = 0; e < 4; e++) n_evt[k][e] = 0;
      log[k].delete();
      for (int m = 0; m < NUM_ROSC; m++) begin
        cnt_val[k][m]   = '0;
        cnt_valid[k][m] = 1'b0;
        cnt_tout[k][m]  = 1'b0;
        failed[k][m]    = 1'b0;
        part[k][m]      = 1'b0;
        done[k][m]      = 1'b0;
        rcnt_val[k][m]  = '0;
        tmo_on[k][m]    = 1'b0;
        tmo_cnt[k][m]   = 0;
        mon_en_q[k][m]  = 1'b1;
        fclr_q[k][m]    = 1'b0;
        req_q[k][m]     = 1'b0;
        for (int j = 0; j < 3; j++) ack_h[k][m][j] = 1'b0;
        cnt_pin_q[k][m] = '0;
        t_ack_hi[k][m]  = -1;
        late[k][m]      = 1'b0;
        hs_open[k][m]   = 1'b0;
      end
    end
  endfunction

  function void err(int unsigned k, string msg);
    n_errors++;
    $error("%s: domain %0d (%s, cycle %0d): %s", tag, k, st[k].name(), now, msg);
  endfunction

  // ---- Register fields ------------------------------------------------------------------------
  function bit enabled(int unsigned k);
    return ctrl[k][0];
  endfunction

  // Up step of AVS_CTRL [5:4]: 1, 2 or 4 codes
  function int unsigned up_step(int unsigned k);
    case (ctrl[k][5:4])
      2'd0:    return 1;
      2'd1:    return 2;
      default: return 4;
    endcase
  endfunction

  function bit mon_en(int unsigned k, int unsigned m);
    return ctrl[k][8+m];
  endfunction

  function int unsigned period_cycles(int unsigned k);
    int unsigned p;
    p = timing[k][15:0];
    if (p == 0) p = 1;
    return 16 * p;
  endfunction

  function int unsigned mon_timeout(int unsigned k);
    return timing[k][31:16];
  endfunction

  function int unsigned target(int unsigned k, int i);
    return tgt[k][i][15:0];
  endfunction

  function int unsigned band(int unsigned k, int i);
    return tgt[k][i][31:16];
  endfunction

  function int vmin(int unsigned k, int i);
    return int'(vlim[k][i][7:0]);
  endfunction

  function int vmax(int unsigned k, int i);
    return int'(vlim[k][i][15:8]);
  endfunction

  function int base(int unsigned k, int i);
    if (base_src == null) return 8'h40 + 8 * i;
    return int'(base_src.base(k, i));
  endfunction

  function int ofs_int(int unsigned k, int i);
    return int'($signed(ofs[k][i]));
  endfunction

  // Effective code of point i with OPP_i code b: max(vmin, min(vmax, b + offset))
  function logic [7:0] eff_of(int unsigned k, int i, int b);
    int s;
    s = b + ofs_int(k, i);
    if (s > vmax(k, i)) s = vmax(k, i);
    if (s < vmin(k, i)) s = vmin(k, i);
    return 8'(s);
  endfunction

  function logic [7:0] eff_code(int unsigned k, int i, logic [7:0] b);
    return eff_of(k, i, int'(b));
  endfunction

  // Monitor m takes part in the loop (enabled at the unit, not failed)
  function bit takes_part(int unsigned k, int unsigned m);
    return mon_en_q[k][m] === 1'b1 && !failed[k][m];
  endfunction

  function bit none_left(int unsigned k);
    for (int m = 0; m < NUM_ROSC; m++) if (takes_part(k, m)) return 1'b0;
    return 1'b1;
  endfunction

  function void reg_changed(int unsigned k);
    t_reg_chg[k] = now;
  endfunction

  function void set_evt(int unsigned k, int unsigned b);
    if (!evt[k][b]) reg_changed(k);
    evt[k][b] = 1'b1;
    n_evt[k][b]++;
    n_irq[k]++;
    if (cov != null) cov.sample_avs_evt(b);
  endfunction

  function void note_dec(int unsigned k, dec_e d);
    n_dec[k][d]++;
    if (cov != null) cov.sample_avs_dec(int'(d));
  endfunction

  // ---- Software writes (after the APB write completed) ---------------------------------------
  function void sw_write(int unsigned k, logic [7:0] off, logic [31:0] data);
    int i;
    reg_changed(k);
    if (off == AVS_CTRL) begin
      logic [31:0] v;
      v      = '0;
      v[0]   = data[0];
      v[5:4] = data[5:4];
      for (int m = 0; m < NUM_ROSC; m++) begin
        v[8+m] = data[8+m];
        // Enable written 1 clears failed once the write reaches the unit (fclr_q); m joins the
        // first round that starts once it is ready (its handshake ended)
      end
      ctrl[k] = v;
    end else if (off == AVS_TIMING) begin
      timing[k] = data;
    end else if (off == AVS_EVT) begin
      evt[k] &= ~data[3:0];
    end else if (off >= AVS_TGT0 && off < AVS_TGT0 + 4 * NUM_OPP) begin
      tgt[k][(off-AVS_TGT0)/4] = data;
    end else if (off >= AVS_VLIM0 && off < AVS_VLIM0 + 4 * NUM_OPP) begin
      vlim[k][(off-AVS_VLIM0)/4] = data[15:0];
    end else if (off >= AVS_OFS0 && off < AVS_OFS0 + 4 * NUM_OPP) begin
      ofs[k][(off-AVS_OFS0)/4] = data[8:0];
    end
  endfunction

  function logic [15:0] addr(int unsigned k, logic [7:0] off);
    return 16'(AVS_BASE + 16'h100 * k + off);
  endfunction

  // ---- Expected register values ---------------------------------------------------------------
  function int unsigned st_code(int unsigned k);
    case (st[k])
      S_OFF:                                    return 0;
      S_SUSP:                                   return 1;
      S_WAIT:                                   return 2;
      S_MEASURE:                                return 3;
      S_DEC_LD, S_DEC_CMP:                      return 4;
      S_ADJ_T1, S_ADJ_T2, S_ADJ_REQ, S_ADJ_REL: return 5;
      default:                                  return 6;
    endcase
  endfunction

  // The state field is compared only in states that last (OFF, STOPPED, SUSPENDED, and WAIT
  // with more than 40 cycles of the period left)
  function bit state_stable(int unsigned k);
    if (st[k] inside {S_OFF, S_STOPPED, S_SUSP}) return 1'b1;
    return st[k] == S_WAIT && pcnt[k] + 40 < period_cycles(k);
  endfunction

  function void status(int unsigned k, output logic [31:0] v, output logic [31:0] m);
    v        = '0;
    v[2:0]   = 3'(st_code(k));
    v[7:4]   = sts_entry[k];
    v[15:8]  = sts_code[k];
    v[31:16] = sts_low[k];
    m        = 32'hFFFF_FFF0;
    if (state_stable(k)) m[2:0] = 3'b111;
  endfunction

  function logic [31:0] cnt_reg(int unsigned k, int unsigned m);
    return {13'd0, failed[k][m], cnt_tout[k][m], cnt_valid[k][m], cnt_val[k][m]};
  endfunction

  // No predicted register value of domain k changed in the last n cycles and none will for at
  // least 30 cycles (a read's transfer): not in a round, a decision or the table write, not
  // within 30 cycles of a round start, no handshake pending that can still be captured or time
  // out (a timed-out monitor's late handshake changes no register)
  function bit quiet(int unsigned k, int unsigned n = 4);
    if (st[k] inside {S_MEASURE, S_DEC_LD, S_DEC_CMP, S_ADJ_T1, S_ADJ_T2}) return 1'b0;
    for (int m = 0; m < NUM_ROSC; m++) if (hs_open[k][m] && !late[k][m]) return 1'b0;
    if (st[k] == S_WAIT && pcnt[k] + 30 >= period_cycles(k)) return 1'b0;
    return now - t_reg_chg[k] > n;
  endfunction

  // ---- Per cycle ---------------------------------------------------------------------------
  // Synchronized acknowledge in the previous cycle (n-1): from the pin in cycles n-3 and n-2
  // (ack_h[..][2], ack_h[..][1] before this cycle's shift); 1 certainly high, 0 certainly low,
  // -1 either
  function int sync_prev(int unsigned k, int unsigned m);
    if (ack_h[k][m][1] === 1'b1 && ack_h[k][m][2] === 1'b1) return 1;
    if (ack_h[k][m][1] !== 1'b1 && ack_h[k][m][2] !== 1'b1) return 0;
    return -1;
  endfunction

  // The handshake of m had ended in the previous cycle (request and synchronized acknowledge
  // low): 1 certainly, 0 certainly not, -1 either
  function int ended_prev(int unsigned k, int unsigned m);
    if (req_q[k][m] === 1'b1) return 0;
    case (sync_prev(
        k, m
    ))
      0:       return 1;
      1:       return 0;
      default: return -1;
    endcase
  endfunction

  // Monitor m was ready in the previous cycle (taking part, its handshake ended; same encoding)
  function int ready_prev(int unsigned k, int unsigned m);
    if (!takes_part(k, m)) return 0;
    return ended_prev(k, m);
  endfunction


  function int unsigned n_hold_now(int unsigned k);
    return hold_run[k];
  endfunction

  function void enter_wait(int unsigned k);
    st[k]         = S_WAIT;
    pcnt[k]       = 1;
    pcnt_exact[k] = 1'b1;
  endfunction

  // OFF / STOPPED / SUSPENDED / WAIT from the previous cycle's enable and settled; nl: no
  // monitor taking part (from the loop's rest states, the previous cycle's; at the end of a
  // round, a decision or an adjustment, with a failure at this edge counted)
  function void rest_state(int unsigned k, logic en, logic settled, bit nl);
    hold_run[k] = 0;
    if (en !== 1'b1) begin
      st[k]   = S_OFF;
      pcnt[k] = 0;
    end else if (nl) begin
      if (st[k] != S_STOPPED) begin
        set_evt(k, E_NONE);
        log[k].push_back("STOPPED");
      end
      st[k]   = S_STOPPED;
      pcnt[k] = 0;
    end else if (settled === 1'b1) begin
      enter_wait(k);
    end else begin
      st[k]   = S_SUSP;
      pcnt[k] = 0;
    end
  endfunction

  // The decision on the round's entry (specification: decision)
  function void decide(int unsigned k);
    int i;
    int c;
    int e;
    int e2;
    int lo;
    int hi;
    bit first;
    i     = entry[k];
    first = 1'b1;
    c     = 0;
    for (int m = 0; m < NUM_ROSC; m++) begin
      if (!part[k][m]) continue;
      if (first || int'(rcnt_val[k][m]) < c) c = int'(rcnt_val[k][m]);
      first = 1'b0;
    end
    e            = int'(eff_of(k, i, base(k, i)));
    lo           = vmin(k, i);
    hi           = vmax(k, i);
    e2           = e;
    step_pend[k] = 1'b0;
    if (c < int'(target(k, i))) begin
      if (e < hi) begin
        e2 = e + int'(up_step(k));
        if (e2 > hi) e2 = hi;
        note_dec(k, D_UP);
        if (cov != null) cov.sample_avs_upstep(e2 - e);
        if (e2 == hi) begin
          set_evt(k, E_BOUND);
          note_dec(k, D_BOUND_UP);
        end
        step_pend[k] = 1'b1;
      end else begin
        set_evt(k, E_LIMIT);
        note_dec(k, D_LIMIT);
      end
    end else if (c > int'(target(k, i)) + int'(band(k, i))) begin
      if (e > lo) begin
        e2 = e - 1;
        note_dec(k, D_DOWN);
        if (e2 == lo) begin
          set_evt(k, E_BOUND);
          note_dec(k, D_BOUND_DN);
        end
        step_pend[k] = 1'b1;
      end else begin
        note_dec(k, D_AT_VMIN);
      end
    end else begin
      note_dec(k, D_BAND);
    end
    if (sts_entry[k] != 4'(i) || sts_code[k] != 8'(e2) || sts_low[k] != 16'(c) || step_pend[k])
      reg_changed(k);
    sts_entry[k] = 4'(i);
    sts_code[k]  = 8'(e2);
    sts_low[k]   = 16'(c);
    if (step_pend[k]) begin
      step_code[k]  = 8'(e2);
      step_entry[k] = i;
      // The offset that makes the effective code e2
      ofs[k][i]     = 9'(e2 - base(k, i));
      n_steps[k]++;
    end
    log[k].push_back($sformatf("R%0d:%0d c=%0d e=%02h->%02h", n_rounds[k], i, c, e, e2));
  endfunction

  function void tick(longint t);
    now = t;
    for (int k = 0; k < NUM_DVFS; k++) tick_dom(k);
  endfunction

  function void tick_dom(int unsigned k);
    logic       en;
    logic       settled;
    logic [3:0] tg;
    logic       aack;
    logic       areq;
    bit         started;
    bit         fell      [NUM_ROSC];
    bit         rose      [NUM_ROSC];
    int         ae;
    bit         none_prev;
    int         rdy       [NUM_ROSC];
    st_e        st_prev;
    en        = vif.avs_en[k];
    settled   = vif.settled[k];
    tg        = vif.tgt_opp[k];
    aack      = vif.avs_ack[k];
    areq      = vif.avs_req[k];
    st_prev   = st[k];
    // No monitor took part in the previous cycle, and which were ready (before this edge's
    // timeouts and failed clears)
    none_prev = none_left(k);
    for (int m = 0; m < NUM_ROSC; m++) rdy[m] = ready_prev(k, m);
    // The enable at the unit against the register software wrote (the write's arrival takes a
    // few cycles)
    if ((en === 1'b1) != enabled(k) || vif.avs_mon_en[k] !== ctrl[k][8+:NUM_ROSC]) begin
      if (t_en_mismatch[k] < 0) t_en_mismatch[k] = now;
      else if (now - t_en_mismatch[k] > 16) begin
        err(k, $sformatf(
            "AVS_CTRL enable at the unit %b, monitor enables %b, written %0b, %b",
            en,
            vif.avs_mon_en[k],
            enabled(
                k
            ),
            ctrl[k][8+:NUM_ROSC]
            ));
        t_en_mismatch[k] = now;
      end
    end else t_en_mismatch[k] = -1;
    for (int m = 0; m < NUM_ROSC; m++) begin
      rose[m] = vif.rosc_req[k][m] === 1'b1 && req_q[k][m] !== 1'b1;
      fell[m] = vif.rosc_req[k][m] !== 1'b1 && req_q[k][m] === 1'b1;
    end
    // ---- Monitor handshakes (independent of the loop state) ----
    for (int m = 0; m < NUM_ROSC; m++) begin
      if (fell[m]) begin
        // Capture in the previous cycle: the synchronized acknowledge was high then, which it
        // can be 1 or 2 cycles after the pin was first seen high
        if (t_ack_hi[k][m] < 0)
          err(k, $sformatf("monitor %0d request fell with no acknowledge", m));
        else if (now - t_ack_hi[k][m] < 2) begin
          err(k, $sformatf(
              "monitor %0d captured %0d cycles after the acknowledge rose at the pin (%s)",
              m,
              now - 1 - t_ack_hi[k][m],
              "the synchronizer allows 1 or 2"
              ));
        end
        if (!late[k][m]) begin
          // Captured in time: its timeout stops (also in an abandoned round)
          tmo_on[k][m] = 1'b0;
          if (cnt_val[k][m] != cnt_pin_q[k][m] || !cnt_valid[k][m] || cnt_tout[k][m])
            reg_changed(k);
          cnt_val[k][m]   = cnt_pin_q[k][m];
          cnt_valid[k][m] = 1'b1;
          cnt_tout[k][m]  = 1'b0;
        end
        if (in_round[k] && part[k][m] && !done[k][m]) begin
          done[k][m]     = 1'b1;
          rcnt_val[k][m] = cnt_pin_q[k][m];
        end
      end else if (vif.rosc_req[k][m] === 1'b1 && req_q[k][m] === 1'b1 && t_ack_hi[k][m] >= 0 &&
                   now - t_ack_hi[k][m] > 3 && check_en) begin
        err(k, $sformatf(
            "monitor %0d not captured %0d cycles after its acknowledge", m, now - t_ack_hi[k][m]));
        t_ack_hi[k][m] = now;
      end
      if (fell[m] && vif.rosc_ack[k][m] !== 1'b1 && check_en)
        err(k, $sformatf("monitor %0d acknowledge fell before its request", m));
    end
    // Failed clears that reached the unit in the previous cycle (a timeout at this edge wins)
    for (int m = 0; m < NUM_ROSC; m++) begin
      if (fclr_q[k][m] === 1'b1 && failed[k][m]) begin
        failed[k][m] = 1'b0;
        reg_changed(k);
        log[k].push_back($sformatf("CLR%0d", m));
      end
    end
    // Timeouts at the end of the previous cycle: a monitor not captured in it, in the cycle of
    // its round equal to the timeout, whether the round is in progress or was abandoned
    for (int m = 0; m < NUM_ROSC; m++) begin
      if (!tmo_on[k][m]) continue;
      if (mon_timeout(k) != 0 && tmo_cnt[k][m] == mon_timeout(k)) begin
        tmo_on[k][m]    = 1'b0;
        late[k][m]      = 1'b1;
        cnt_tout[k][m]  = 1'b1;
        cnt_valid[k][m] = 1'b0;
        failed[k][m]    = 1'b1;
        reg_changed(k);
        set_evt(k, E_TIMEOUT);
        if (in_round[k] && part[k][m] && !done[k][m]) begin
          done[k][m]    = 1'b1;
          round_tout[k] = 1'b1;
          log[k].push_back($sformatf("T%0d", m));
        end else begin
          n_tout_out[k]++;
          log[k].push_back($sformatf("T%0d(out)", m));
        end
      end else tmo_cnt[k][m]++;
    end
    // ---- Loop state: the transition at this cycle's edge from the previous cycle ----
    started = 1'b0;
    case (st_prev)
      S_OFF, S_SUSP, S_STOPPED: rest_state(k, en_q[k], settled_q[k], none_prev);
      S_WAIT: begin
        if (en_q[k] !== 1'b1 || none_prev || settled_q[k] !== 1'b1) begin
          rest_state(k, en_q[k], settled_q[k], none_prev);
        end else if (pcnt[k] >= period_cycles(k)) begin
          // The period is counted: a round starts with the monitors ready in the previous cycle
          // (seen at the pins in this cycle); with none ready the count is held
          ae = 0;
          for (int m = 0; m < NUM_ROSC; m++) begin
            if (rdy[m] == 1) ae = 1;
            else if (rdy[m] < 0 && ae == 0) ae = -1;
          end
          started = 1'b0;
          for (int m = 0; m < NUM_ROSC; m++) if (rose[m] && rdy[m] != 0) started = 1'b1;
          if (ae == 1 && !started) begin
            err(k, $sformatf(
                "no round started after %0d cycles of WAIT (period %0d) with a monitor ready",
                pcnt[k] + n_hold_now(
                    k
                ),
                period_cycles(
                    k
                )
                ));
            started = 1'b1;
          end
          if (started) begin
            st[k]         = S_MEASURE;
            rcnt[k]       = 1;
            entry[k]      = int'(tgt_q[k]);
            in_round[k]   = 1'b1;
            round_tout[k] = 1'b0;
            n_rounds[k]++;
            t_round_start[k] = now;
            if (hold_run[k] > 0) begin
              n_hold_start[k]++;
              log[k].push_back($sformatf("HELD%0d", hold_run[k]));
            end
            hold_run[k] = 0;
            for (int m = 0; m < NUM_ROSC; m++) begin
              part[k][m] = rdy[m] == 1 || (rdy[m] < 0 && rose[m]);
              done[k][m] = !part[k][m];
              if (part[k][m]) begin
                late[k][m]    = 1'b0;
                tmo_on[k][m]  = 1'b1;
                tmo_cnt[k][m] = 1;
              end
            end
            for (int m = 0; m < NUM_ROSC; m++) begin
              if (rdy[m] != 1 && mon_en_q[k][m] === 1'b1 && !failed[k][m] && !part[k][m]) begin
                n_left_out[k]++;
                log[k].push_back($sformatf("OUT%0d", m));
                break;
              end
            end
          end else begin
            // No monitor ready: WAIT with the count held
            n_hold_cyc[k]++;
            hold_run[k]++;
          end
        end else pcnt[k]++;
      end
      S_MEASURE: begin
        bit all_done;
        all_done = 1'b1;
        for (int m = 0; m < NUM_ROSC; m++) if (!done[k][m]) all_done = 1'b0;
        if (en_q[k] !== 1'b1 || settled_q[k] !== 1'b1) begin
          // Abandoned: no decision; the handshakes complete on their own and each monitor's
          // timeout runs on (tmo_on)
          in_round[k] = 1'b0;
          note_dec(k, D_ABANDON);
          log[k].push_back("ABANDON");
          rest_state(k, en_q[k], settled_q[k], none_left(k));
        end else if (all_done) begin
          in_round[k]    = 1'b0;
          t_round_end[k] = now;
          if (round_tout[k]) begin
            note_dec(k, D_TIMEOUT);
            rest_state(k, en_q[k], settled_q[k], none_left(k));
          end else st[k] = S_DEC_LD;
        end else rcnt[k]++;
      end
      S_DEC_LD: st[k] = S_DEC_CMP;
      S_DEC_CMP: begin
        decide(k);
        if (step_pend[k]) st[k] = S_ADJ_T1;
        else rest_state(k, en_q[k], settled_q[k], none_left(k));
      end
      S_ADJ_T1: st[k] = S_ADJ_T2;
      S_ADJ_T2: begin
        // The table holds the new effective code from this edge; the request rises with it
        st[k] = S_ADJ_REQ;
      end
      S_ADJ_REQ: if (aack_q[k] === 1'b1) st[k] = S_ADJ_REL;
      S_ADJ_REL: if (aack_q[k] !== 1'b1) rest_state(k, en_q[k], settled_q[k], none_left(k));
      default: ;
    endcase
    // ---- Outputs of this cycle against the pins ----
    for (int m = 0; m < NUM_ROSC; m++) begin
      if (rose[m]) begin
        if (!(started && part[k][m]) && check_en)
          err(k, $sformatf("monitor %0d request rose outside a round start", m));
        if (vif.rosc_ack[k][m] === 1'b1 && check_en)
          err(k, $sformatf("monitor %0d request rose with its acknowledge high", m));
        hs_open[k][m]  = 1'b1;
        t_ack_hi[k][m] = -1;
      end else if (started && part[k][m] && vif.rosc_req[k][m] !== 1'b1) begin
        err(k, $sformatf("monitor %0d takes part but its request did not rise", m));
      end
    end
    // The AVS step request: high exactly in ADJ_REQ (it rises 4 edges after the last capture's
    // edge and falls at the edge after the acknowledge is seen)
    if (areq !== (st[k] == S_ADJ_REQ) && check_en) begin
      if (st[k] == S_ADJ_REQ && st_prev == S_ADJ_T2)
        err(k, "AVS step request not raised 4 edges after the last capture");
      else if (st[k] == S_ADJ_REQ) err(k, "AVS step request fell before its acknowledge");
      else if (st_prev == S_ADJ_REQ) err(k, "AVS step request still high after the acknowledge");
      else err(k, "AVS step request raised with no decision to step");
    end
    if (st[k] == S_ADJ_REQ && st_prev == S_ADJ_T2) begin
      // The new effective code is in the table (the controller's step uses it)
      reg_changed(k);
      log[k].push_back($sformatf("STEP %02h", step_code[k]));
    end
    // ---- Pin history ----
    for (int m = 0; m < NUM_ROSC; m++) begin
      logic a;
      a = vif.rosc_ack[k][m];
      if (a === 1'b1 && ack_h[k][m][0] !== 1'b1) t_ack_hi[k][m] = now;
      ack_h[k][m][2] = ack_h[k][m][1];
      ack_h[k][m][1] = ack_h[k][m][0];
      ack_h[k][m][0] = a;
      if (a === 1'b1) cnt_pin_q[k][m] = vif.rosc_cnt[k][m];
      req_q[k][m] = vif.rosc_req[k][m];
      // The handshake has ended once the request is low and the synchronized acknowledge is
      // surely low
      if (hs_open[k][m] && req_q[k][m] !== 1'b1 && ack_h[k][m][0] !== 1'b1 &&
          ack_h[k][m][1] !== 1'b1 && ack_h[k][m][2] !== 1'b1) begin
        hs_open[k][m] = 1'b0;
        late[k][m]    = 1'b0;
      end
    end
    for (int m = 0; m < NUM_ROSC; m++) begin
      mon_en_q[k][m] = vif.avs_mon_en[k][m];
      fclr_q[k][m]   = vif.avs_fclr[k][m];
    end
    en_q[k]      = en;
    settled_q[k] = settled;
    tgt_q[k]     = tg;
    aack_q[k]    = aack;
    areq_q[k]    = areq;
  endfunction

  function string log_str(int unsigned k);
    string s;
    s = "";
    foreach (log[k][i]) s = {s, (i > 0) ? " " : "", log[k][i]};
    return s;
  endfunction
endclass
