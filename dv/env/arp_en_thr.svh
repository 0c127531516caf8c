// Reference model of one DVFS domain's budget throttle (specification: energy counters and
// budget throttling, cycle behaviour of the budget throttle, rules 1 to 7), cycle by cycle:
// windows of 2^w cycles while enabled, the window energy over the group's present weights, the
// last-window register (from the window's last cycle U plus 3), the decision in cycle U + 3 with
// the register values, throttle cap, release count and requested index of that cycle, its event
// and interrupt pulse in cycle U + 4, the disabled state and abandoned windows. The energy model
// calls step() once per cycle with that cycle's values and then commit().
class arp_en_thr;
  // Decision kinds (cover points)
  typedef enum int {
    DEC_LOWERED   = 0,
    DEC_FLOOR     = 1,  // over the budget and not lowered
    DEC_RAISED    = 2,
    DEC_HOLD      = 3,  // neither over nor under
    DEC_UNDER_CNT = 4,  // under, release count below NREL
    DEC_UNDER_TOP = 5   // under for NREL windows and not raised (at the top or the floor)
  } dec_e;
  localparam int unsigned NUM_DEC = 6;
  localparam int unsigned W_MIN = 4;
  localparam int unsigned W_MAX = 24;
  localparam logic [31:0] CTRL_MASK = 32'h0F0F_1F01;

  int unsigned k;
  // Registers (values of the present cycle)
  logic [31:0] ctrl;
  logic [31:0] group;
  logic [31:0] budget;
  logic [31:0] release_l;
  logic [2:0] evt;  // EB_EVT
  // Throttle state
  int T;  // throttle cap
  int N;  // release count
  bit last_over;
  bit last_under;
  longint last_ew;  // EB_LAST (53 bits)
  logic [20:0] last_snap;  // EB_LAST_HI snapshot
  // The window in progress and the window awaiting its last-window load and decision
  bit win_on;
  longint win_t0;
  int unsigned win_w;
  longint win_n;
  longint win_acc;
  bit cl_on;
  longint cl_u;
  int unsigned cl_w;
  longint cl_ew;
  // Next-state values of the present cycle
  int T_n;
  int N_n;
  bit over_n;
  bit under_n;
  longint last_ew_n;
  logic [2:0] evt_new;  // events of this cycle's decision
  logic [2:0] evt_clr;  // EB_EVT bits written with one in this cycle
  bit pulse_n;  // interrupt event bit k in the next cycle
  bit pulse;  // interrupt event bit k expected in this cycle
  int dec_n;  // decision kind made in this cycle, -1 none
  // Statistics
  int unsigned n_dec[NUM_DEC];
  int unsigned n_windows;
  int unsigned n_abandoned;
  longint dec_log_t[$];  // cycles (U + 3) of the decisions, and their kinds and caps
  int dec_log_kind[$];
  int dec_log_cap[$];

  function new(int unsigned k);
    this.k = k;
    reset();
  endfunction

  // Group reset value: the power domains that belong to this DVFS domain
  function void reset();
    ctrl       = 32'h0100_1000;
    group      = '0;
    budget     = 32'hFFFF_FFFF;
    release_l  = '0;
    evt        = '0;
    T          = NUM_OPP - 1;
    N          = 0;
    last_over  = 1'b0;
    last_under = 1'b0;
    last_ew    = 0;
    last_snap  = '0;
    win_on     = 1'b0;
    cl_on      = 1'b0;
    pulse      = 1'b0;
    pulse_n    = 1'b0;
    foreach (n_dec[i]) n_dec[i] = 0;
    n_windows   = 0;
    n_abandoned = 0;
    dec_log_t.delete();
    dec_log_kind.delete();
    dec_log_cap.delete();
  endfunction

  function bit en();
    return ctrl[0];
  endfunction

  function int unsigned floor_pt();
    int unsigned f;
    f = ctrl[19:16];
    return (f < NUM_OPP - 1) ? f : NUM_OPP - 1;
  endfunction

  function int unsigned nrel();
    return (ctrl[27:24] == 0) ? 1 : ctrl[27:24];
  endfunction

  function int unsigned win_exp();
    int unsigned w;
    w = ctrl[12:8];
    if (w < W_MIN) w = W_MIN;
    if (w > W_MAX) w = W_MAX;
    return w;
  endfunction

  // EB_STATUS of the present cycle
  function logic [31:0] status();
    logic [31:0] v;
    v       = '0;
    v[3:0]  = 4'(T);
    v[11:8] = 4'(N);
    v[16]   = en();
    v[17]   = last_over;
    v[18]   = last_under;
    return v;
  endfunction

  // One cycle t: gsum is the group's sum of present weights in t, r the requested index in t.
  function void step(longint t, longint gsum, int r);
    T_n       = T;
    N_n       = N;
    over_n    = last_over;
    under_n   = last_under;
    last_ew_n = last_ew;
    evt_new   = '0;
    evt_clr   = '0;
    pulse_n   = 1'b0;
    dec_n     = -1;
    if (!en()) begin
      // Rule 1: no throttling, every window in progress or awaiting its decision abandoned
      if (win_on || cl_on) n_abandoned++;
      T_n    = NUM_OPP - 1;
      N_n    = 0;
      win_on = 1'b0;
      cl_on  = 1'b0;
      return;
    end
    // Rule 2: a window starts in the first enabled cycle and after each window's last cycle
    if (!win_on) begin
      win_on  = 1'b1;
      win_t0  = t;
      win_w   = win_exp();
      win_n   = 0;
      win_acc = 0;
    end
    // Rule 3: the group's present weights of every cycle of the window
    win_acc += gsum;
    win_n++;
    // Rules 4 and 5 of the window that ended before (its last cycle U, the load in U + 2 and the
    // decision in U + 3)
    if (cl_on && t == cl_u + 2) last_ew_n = cl_ew;
    if (cl_on && t == cl_u + 3) begin
      decide(t, r);
      cl_on = 1'b0;
    end
    if (win_n == (longint'(1) << win_w)) begin
      cl_on  = 1'b1;
      cl_u   = t;
      cl_w   = win_w;
      cl_ew  = win_acc;
      win_on = 1'b0;
      n_windows++;
    end
  endfunction

  // Rule 5 in cycle t with the window's energy and exponent, the registers and state of t
  function void decide(longint t, int r);
    int unsigned f;
    int unsigned n;
    bit          over;
    bit          under;
    longint      bw;
    longint      lw;
    int          m;
    f     = floor_pt();
    n     = nrel();
    bw    = longint'(budget) << cl_w;
    lw    = longint'(release_l) << cl_w;
    over  = cl_ew > bw;
    under = cl_ew < lw;
    if (over) begin
      m   = (T < r) ? T : r;
      m   = (m > 0) ? m - 1 : 0;
      T_n = (m > int'(f)) ? m : int'(f);
      N_n = 0;
      if (T_n < T) begin
        evt_new[0] = 1'b1;
        dec_n      = DEC_LOWERED;
      end else begin
        evt_new[1] = 1'b1;
        dec_n      = DEC_FLOOR;
      end
      pulse_n = 1'b1;
    end else if (under && N + 1 >= int'(n)) begin
      m   = (T + 1 < int'(NUM_OPP) - 1) ? T + 1 : int'(NUM_OPP) - 1;
      T_n = (m > int'(f)) ? m : int'(f);
      N_n = 0;
      if (T_n > T) begin
        evt_new[2] = 1'b1;
        pulse_n    = 1'b1;
        dec_n      = DEC_RAISED;
      end else begin
        dec_n = DEC_UNDER_TOP;
      end
    end else if (under) begin
      T_n   = (T > int'(f)) ? T : int'(f);
      N_n   = N + 1;
      dec_n = DEC_UNDER_CNT;
    end else begin
      T_n   = (T > int'(f)) ? T : int'(f);
      N_n   = 0;
      dec_n = DEC_HOLD;
    end
    over_n  = over;
    under_n = under;
    n_dec[dec_n]++;
    dec_log_t.push_back(t);
    dec_log_kind.push_back(dec_n);
    dec_log_cap.push_back(T_n);
  endfunction

  // End of cycle t: the next-state values become the present ones (the energy model sets
  // evt_clr before and applies the other register writes of t after this call)
  function void commit();
    T          = T_n;
    N          = N_n;
    last_over  = over_n;
    last_under = under_n;
    last_ew    = last_ew_n;
    // Rule 6: an event in the cycle of a clear stays set
    evt        = (evt & ~evt_clr) | evt_new;
    pulse      = pulse_n;
  endfunction

  static function string dec_name(int d);
    case (d)
      DEC_LOWERED:   return "lowered";
      DEC_FLOOR:     return "over at the floor";
      DEC_RAISED:    return "raised";
      DEC_HOLD:      return "hold";
      DEC_UNDER_CNT: return "under counting";
      DEC_UNDER_TOP: return "under at the top";
      default:       return "none";
    endcase
  endfunction
endclass
