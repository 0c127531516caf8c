// Reference model of the DVFS governors (specification: DVFS governor; governor range), one per
// DVFS domain, cycle by cycle from the unit's inputs: the GOV_CTRL write as it reaches the unit
// (the restart), the busy pins, the controller's requested index and FAULT. It models the
// registers software wrote, the windows (2^w cycles from the cycle after the restart), the busy
// count of each window as bounds (a busy level at the pins reaches the count through the
// two-flop synchronizer 2 or 3 cycles later, so each cycle counts the pin of one of its two
// previous samples), the utilization shift, the up and down run counts with their hysteresis,
// the decision's point (step or jump, the minimum and maximum, R + 1 and R - 1), the hold in
// FAULT and with select low, and checks on the controller's request path that each request of P
// comes in the second cycle after its window's last cycle, one cycle long, and that no other
// request appears while select is high. GOV_STATUS, GOV_DECS, GOV_EVT are predicted for the
// register checks. A window whose count bounds straddle a threshold makes no prediction: the
// test's stimulus was too close to it, which is an error. Times are aon_clk cycles, sampled 1 ns
// after the rising edge.
class arp_gov_ref;
  localparam logic [7:0] GOV_CTRL = 8'h00;
  localparam logic [7:0] GOV_THR = 8'h04;
  localparam logic [7:0] GOV_HYST = 8'h08;
  localparam logic [7:0] GOV_PTS = 8'h0C;
  localparam logic [7:0] GOV_STATUS = 8'h10;
  localparam logic [7:0] GOV_BUSY = 8'h14;
  localparam logic [7:0] GOV_DECS = 8'h18;
  localparam logic [7:0] GOV_EVT = 8'h1C;
  localparam logic [7:0] GOV_CMD = 8'h20;
  localparam logic [15:0] GOV_BASE = 16'h3400;
  localparam int unsigned LOG2_BUSY = $clog2(NUM_BUSY);

  // Decisions (cover points)
  typedef enum int {
    G_UP_STEP = 0,  // up decision, request R + 1
    G_UP_JUMP = 1,  // up decision, request the up point
    G_DOWN    = 2,  // down decision, request R - 1
    G_AT_MAX  = 3,  // up decision at the maximum: no request
    G_AT_MIN  = 4,  // down decision at the minimum: no request
    G_HOLD    = 5,  // window end in FAULT
    G_RUN_UP  = 6,  // an up run growing below its hysteresis
    G_RUN_DN  = 7,  // a down run growing below its hysteresis
    G_SW_DROP = 8   // a DVFS_REQ write dropped while the governor is selected
  } gdec_e;
  localparam int unsigned NUM_GDEC = 9;

  string tag;
  virtual arp_avs_intf vif;
  arp_avs_cov cov;
  longint now;
  int unsigned n_errors;

  logic [31:0] ctrl[NUM_DVFS];
  logic [31:0] ctrl_wr[NUM_DVFS];  // GOV_CTRL written, in effect from its restart at the unit
  logic [31:0] thr[NUM_DVFS];
  logic [31:0] hyst[NUM_DVFS];
  logic [31:0] pts[NUM_DVFS];
  // Windowing
  bit win_on[NUM_DVFS];
  longint t_win0[NUM_DVFS];  // first cycle of the window in progress
  longint cnt_lo[NUM_DVFS];
  longint cnt_hi[NUM_DVFS];
  logic [NUM_BUSY-1:0] pin_q[NUM_DVFS][2];  // busy pins in the last two cycles
  bit dec_pend[NUM_DVFS];  // the previous cycle was a window's last
  longint last_lo[NUM_DVFS];
  longint last_hi[NUM_DVFS];
  // Predicted registers
  int unsigned util[NUM_DVFS];
  bit valid[NUM_DVFS];
  bit hold[NUM_DVFS];
  int unsigned last_pt[NUM_DVFS];
  int unsigned up_run[NUM_DVFS];
  int unsigned dn_run[NUM_DVFS];
  int unsigned up_decs[NUM_DVFS];
  int unsigned dn_decs[NUM_DVFS];
  bit evt[NUM_DVFS];
  int unsigned n_irq[NUM_DVFS];
  longint t_reg_chg[NUM_DVFS];
  bit util_known[NUM_DVFS];  // the last window's utilization was decided exactly
  // Requests
  longint t_req_exp[NUM_DVFS];  // cycle a request is due (-1 none)
  int unsigned req_exp_pt[NUM_DVFS];
  int unsigned n_req[NUM_DVFS];  // requests made (predicted and seen)
  int new_req[NUM_DVFS];  // a request seen this cycle: its point, else -1
  int unsigned n_windows[NUM_DVFS];
  int unsigned n_dec[NUM_DVFS][NUM_GDEC];
  int unsigned n_ambig[NUM_DVFS];
  string log[NUM_DVFS][$];

  function new(virtual arp_avs_intf vif, arp_avs_cov cov);
    this.vif = vif;
    this.cov = cov;
    tag      = "GOV REF";
    reset();
  endfunction

  function void reset();
    now      = 0;
    n_errors = 0;
    for (int k = 0; k < NUM_DVFS; k++) begin
      ctrl[k]       = '0;
      ctrl_wr[k]    = '0;
      thr[k]        = 32'h0040_00C0;
      hyst[k]       = 32'h0000_0401;
      pts[k]        = {12'd0, 4'(NUM_OPP - 1), 4'd0, 4'(NUM_OPP - 1), 8'd0};
      win_on[k]     = 1'b0;
      t_win0[k]     = 0;
      cnt_lo[k]     = 0;
      cnt_hi[k]     = 0;
      pin_q[k][0]   = '0;
      pin_q[k][1]   = '0;
      dec_pend[k]   = 1'b0;
      last_lo[k]    = 0;
      last_hi[k]    = 0;
      util[k]       = 0;
      valid[k]      = 1'b0;
      hold[k]       = 1'b0;
      last_pt[k]    = 0;
      up_run[k]     = 0;
      dn_run[k]     = 0;
      up_decs[k]    = 0;
      dn_decs[k]    = 0;
      evt[k]        = 1'b0;
      n_irq[k]      = 0;
      t_reg_chg[k]  = 0;
      util_known[k] = 1'b1;
      t_req_exp[k]  = -1;
      req_exp_pt[k] = 0;
      n_req[k]      = 0;
      new_req[k]    = -1;
      n_windows[k]  = 0;
      n_ambig[k]    = 0;
      for (int d = 0; d < NUM_GDEC; d++) n_dec[k][d] = 0;
      log[k].delete();
    end
  endfunction

  function void err(int unsigned k, string msg);
    n_errors++;
    $error("%s: domain %0d (cycle %0d): %s", tag, k, now, msg);
  endfunction

  function void note(int unsigned k, gdec_e d);
    n_dec[k][d]++;
    if (cov != null) cov.sample_gov_dec(int'(d));
  endfunction

  function logic [15:0] addr(int unsigned k, logic [7:0] off);
    return 16'(GOV_BASE + 16'h100 * k + off);
  endfunction

  // ---- Fields ---------------------------------------------------------------------------------
  function bit enabled(int unsigned k);
    return ctrl[k][0];
  endfunction

  function bit sel(int unsigned k);
    return ctrl[k][1];
  endfunction

  function bit jump(int unsigned k);
    return ctrl[k][2];
  endfunction

  function int unsigned wexp(int unsigned k);
    return 8 + ctrl[k][7:4];
  endfunction

  function longint win_len(int unsigned k);
    return longint'(1) << wexp(k);
  endfunction

  function int unsigned up_thr(int unsigned k);
    return thr[k][8:0];
  endfunction

  function int unsigned dn_thr(int unsigned k);
    return thr[k][24:16];
  endfunction

  function int unsigned up_n(int unsigned k);
    return hyst[k][7:0] == 0 ? 1 : hyst[k][7:0];
  endfunction

  function int unsigned dn_n(int unsigned k);
    return hyst[k][15:8] == 0 ? 1 : hyst[k][15:8];
  endfunction

  function int unsigned lim(int unsigned v);
    return v >= NUM_OPP ? NUM_OPP - 1 : v;
  endfunction

  function int unsigned min_pt(int unsigned k);
    return lim(pts[k][3:0]);
  endfunction

  function int unsigned max_pt(int unsigned k);
    return lim(pts[k][11:8]);
  endfunction

  function int unsigned jump_pt(int unsigned k);
    return lim(pts[k][19:16]);
  endfunction

  // Utilization of a window count: a shift by w - 8 + log2(NUM_BUSY)
  function int unsigned util_of(int unsigned k, longint c);
    return int'(c >> (wexp(k) - 8 + LOG2_BUSY));
  endfunction

  // 1 up, -1 down, 0 neither
  function int cls(int unsigned k, int unsigned u);
    if (u > up_thr(k)) return 1;
    if (u < dn_thr(k)) return -1;
    return 0;
  endfunction

  // ---- Software writes (after the APB write completed) ---------------------------------------
  function void sw_write(int unsigned k, logic [7:0] off, logic [31:0] data);
    t_reg_chg[k] = now;
    case (off)
      // Applied when the write reaches the unit (its restart pulse): select must not change
      // before a DVFS_REQ pulse written earlier has passed the path
      GOV_CTRL: ctrl_wr[k] = data & 32'hF7;
      GOV_THR:  thr[k] = data & 32'h01FF_01FF;
      GOV_HYST: hyst[k] = data & 32'hFFFF;
      GOV_PTS:  pts[k] = data & 32'h000F_0F0F;
      GOV_EVT:  if (data[0]) evt[k] = 1'b0;
      GOV_CMD: begin
        if (data[0]) begin
          up_decs[k] = 0;
          dn_decs[k] = 0;
        end
      end
      default:  ;
    endcase
  endfunction

  // A DVFS_REQ write while the governor is selected: accepted and ignored
  function void sw_req_dropped(int unsigned k);
    note(k, G_SW_DROP);
  endfunction

  // ---- Expected registers -----------------------------------------------------------------------
  function void status(int unsigned k, output logic [31:0] v, output logic [31:0] m);
    v        = '0;
    v[8:0]   = 9'(util[k]);
    v[9]     = valid[k];
    v[10]    = hold[k];
    v[15:12] = 4'(last_pt[k]);
    v[23:16] = 8'(up_run[k]);
    v[31:24] = 8'(dn_run[k]);
    m        = 32'hFFFF_FFFF;
    // The utilization field is defined once a window has ended since the restart
    if (!valid[k] || !util_known[k]) m[8:0] = '0;
  endfunction

  function logic [31:0] decs(int unsigned k);
    return {16'(dn_decs[k]), 16'(up_decs[k])};
  endfunction

  // No predicted value changes for a read: not within 16 cycles of a window's end or a write
  function bit quiet(int unsigned k);
    longint left;
    if (now - t_reg_chg[k] < 12) return 1'b0;
    if (!win_on[k]) return 1'b1;
    left = t_win0[k] + win_len(k) - now;
    return left > 24 && now - t_win0[k] > 8;
  endfunction

  // ---- Per cycle ------------------------------------------------------------------------------
  function void tick(longint t);
    now = t;
    for (int k = 0; k < NUM_DVFS; k++) tick_dom(k);
  endfunction

  function void window_end(int unsigned k);
    int unsigned ulo;
    int unsigned uhi;
    int          c;
    int unsigned r;
    int unsigned p;
    int          dir;
    logic        flt;
    ulo = util_of(k, last_lo[k]);
    uhi = util_of(k, last_hi[k]);
    n_windows[k]++;
    valid[k]      = 1'b1;
    util[k]       = uhi;
    util_known[k] = ulo == uhi;
    t_reg_chg[k]  = now;
    if (ulo > 256 || uhi > 256) err(k, $sformatf("utilization %0d..%0d above 256", ulo, uhi));
    if (cls(k, ulo) != cls(k, uhi)) begin
      n_ambig[k]++;
      err(k, $sformatf(
          "window count %0d..%0d (utilization %0d..%0d) straddles a threshold %s",
          last_lo[k],
          last_hi[k],
          ulo,
          uhi,
          "(stimulus too close to it)"
          ));
    end
    c       = cls(k, uhi);
    flt     = vif.dv_fault[k];
    hold[k] = flt === 1'b1;
    if (!sel(k) || flt === 1'b1) begin
      up_run[k] = 0;
      dn_run[k] = 0;
      if (flt === 1'b1) note(k, G_HOLD);
      log[k].push_back($sformatf("W%0d u=%0d %s", n_windows[k], uhi, flt === 1'b1 ? "hold" : "-"));
      return;
    end
    dir = 0;
    if (c > 0) begin
      dn_run[k] = 0;
      up_run[k]++;
      if (up_run[k] >= up_n(k)) begin
        dir       = 1;
        up_run[k] = 0;
      end else note(k, G_RUN_UP);
    end else if (c < 0) begin
      up_run[k] = 0;
      dn_run[k]++;
      if (dn_run[k] >= dn_n(k)) begin
        dir       = -1;
        dn_run[k] = 0;
      end else note(k, G_RUN_DN);
    end else begin
      up_run[k] = 0;
      dn_run[k] = 0;
    end
    if (dir == 0) begin
      log[k].push_back($sformatf("W%0d u=%0d run %0d/%0d", n_windows[k], uhi, up_run[k], dn_run[k]
                       ));
      return;
    end
    r = vif.cur_opp[k];
    if (dir > 0) begin
      if (up_decs[k] < 16'hFFFF) up_decs[k]++;
      if (jump(k) && jump_pt(k) > r) p = jump_pt(k);
      else p = r + 1;
    end else begin
      if (dn_decs[k] < 16'hFFFF) dn_decs[k]++;
      p = (r == 0) ? 0 : r - 1;
    end
    if (p < min_pt(k)) p = min_pt(k);
    if (p > max_pt(k)) p = max_pt(k);
    if (p != r) begin
      t_req_exp[k]  = now + 1;
      req_exp_pt[k] = p;
      last_pt[k]    = p;
      evt[k]        = 1'b1;
      n_irq[k]++;
      if (dir < 0) note(k, G_DOWN);
      else if (jump(k) && jump_pt(k) > r && p == jump_pt(k) && p != r + 1) note(k, G_UP_JUMP);
      else note(k, G_UP_STEP);
    end else begin
      note(k, dir > 0 ? G_AT_MAX : G_AT_MIN);
    end
    log[k].push_back($sformatf(
                     "W%0d u=%0d %s R%0d->P%0d", n_windows[k], uhi, dir > 0 ? "up" : "down", r, p));
  endfunction

  function void tick_dom(int unsigned k);
    logic [NUM_BUSY-1:0] pins;
    pins       = vif.busy[k];
    new_req[k] = -1;
    // The decision of the window that ended at the last cycle (this is its decision cycle)
    if (dec_pend[k]) begin
      dec_pend[k] = 1'b0;
      window_end(k);
    end
    // The request path: a governor request only as predicted
    if (sel(k) && vif.req_valid[k] === 1'b1) begin
      if (t_req_exp[k] == now && vif.req_opp[k] == 4'(req_exp_pt[k])) begin
        new_req[k] = int'(req_exp_pt[k]);
        n_req[k]++;
      end else if (t_req_exp[k] == now) begin
        err(k, $sformatf("request of point %0d, expected %0d", vif.req_opp[k], req_exp_pt[k]));
      end else begin
        err(k, $sformatf(
            "request of point %0d on the path with no decision due (expected %s)",
            vif.req_opp[k],
            t_req_exp[k] < 0 ? "none" : $sformatf(
                "at cycle %0d", t_req_exp[k]
            )
            ));
      end
    end
    if (t_req_exp[k] == now && !(vif.req_valid[k] === 1'b1)) begin
      err(k, $sformatf(
          "no request of point %0d in the second cycle after the window's end", req_exp_pt[k]));
    end
    if (t_req_exp[k] <= now) t_req_exp[k] = -1;
    // Windows: a restart in this cycle (GOV_CTRL written) clears; the window starts next cycle
    if (vif.gov_restart[k] === 1'b1) ctrl[k] = ctrl_wr[k];
    if (vif.gov_restart[k] === 1'b1 || !enabled(k)) begin
      win_on[k] = enabled(k) && vif.gov_restart[k] === 1'b1;
      t_win0[k] = now + 1;
      cnt_lo[k] = 0;
      cnt_hi[k] = 0;
      if (vif.gov_restart[k] === 1'b1) begin
        up_run[k]    = 0;
        dn_run[k]    = 0;
        valid[k]     = 1'b0;
        dec_pend[k]  = 1'b0;
        t_reg_chg[k] = now;
      end
      if (!enabled(k) && vif.gov_restart[k] !== 1'b1) win_on[k] = 1'b0;
    end else if (win_on[k] && now >= t_win0[k]) begin
      // This cycle's synchronized inputs: the pins of one of the two previous samples
      for (int b = 0; b < NUM_BUSY; b++) begin
        logic a;
        logic c;
        a = pin_q[k][0][b];
        c = pin_q[k][1][b];
        if (a === 1'b1 && c === 1'b1) begin
          cnt_lo[k]++;
          cnt_hi[k]++;
        end else if (a === 1'b1 || c === 1'b1) cnt_hi[k]++;
      end
      if (now == t_win0[k] + win_len(k) - 1) begin
        last_lo[k]  = cnt_lo[k];
        last_hi[k]  = cnt_hi[k];
        cnt_lo[k]   = 0;
        cnt_hi[k]   = 0;
        t_win0[k]   = now + 1;
        dec_pend[k] = 1'b1;
      end
    end
    pin_q[k][1] = pin_q[k][0];
    pin_q[k][0] = pins;
  endfunction

  function string log_str(int unsigned k);
    string s;
    s = "";
    foreach (log[k][i]) s = {s, (i > 0) ? " " : "", log[k][i]};
    return s;
  endfunction
endclass
