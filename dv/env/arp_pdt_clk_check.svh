// Source and ratio of every output clock against the models (specification: PLL manager, DVFS
// controller; clock controller, source and divider; droop throttle), through the clock probe on
// every gclk_o. Once per aon_clk cycle, 1 ns after the rising edge, each clock's expected period:
// - the clock runs: its power domain settled ON at the pins, Q-Channel in RUN, no auto-gating;
// - source: CLK_CFG's (above NUM_PLL: the reference clock), for a clock of a DVFS domain the one
//   its CLK_CFG selected when the domain's controller took the ratio; a PLL that the PLL model has
//   OFF, in ERROR, in its minimum off time or in its lock wait gives the reference clock (the
//   fallback), a PLL settled in LOCKED its own clock, any other state (a loss being filtered, a
//   request pending, the switch back) no expectation;
// - ratio N: CLK_CFG's, or for a clock of a DVFS domain whose controller has taken the ratio the
//   DVFS model's ratio in use (none between a divider command and its acknowledge); T(N) =
//   min(2 N, 16) while DVFS_DROOP.EN of the clock's DVFS domain is set and its droop input is
//   high, none for THR_UP cycles plus 20 source cycles after that starts (synchronizers, period
//   boundary) and for HOLD + THR_DN cycles plus 36 source cycles after it ends (the hold, the
//   16-cycle stretch, synchronizers, boundary).
// A period counts once the expectation has held for SETTLE cycles and SETTLE_CFG cycles have
// passed since a CLK_CFG write of the clock (plus the acknowledge timeout for a source switch
// from or to a PLL the test bench may stop: it may need the forced release); each probe interval
// whose first edge came after that must have its shortest and longest period equal to it (n_ok
// counts them at the current expectation, n_thr_checked those at a throttled ratio).
class arp_pdt_clk_check;
  localparam realtime TOL_NS = 0.01;
  localparam int unsigned SETTLE = 20;
  localparam int unsigned SETTLE_CFG = 100;
  localparam int unsigned THR_UP = 2;
  localparam int unsigned THR_DN = 8;

  arp_env env;
  arp_pll_ref pll;
  arp_dvfs_ref dvfs;
  realtime exp_ns[NUM_CLK];  // expected period (ns), 0.0: none
  longint t_exp[NUM_CLK];  // cycle the expectation last changed
  logic [31:0] cfg_q[NUM_CLK];
  longint t_cfg[NUM_CLK];  // cycle CLK_CFG of the clock last changed
  int unsigned settle_c[NUM_CLK];  // cycles after that change before periods count
  int src_own[NUM_CLK];  // source of a DVFS domain's clock when its controller took the ratio
  realtime valid_rt[NUM_CLK];  // periods from this time on count (-1.0: not yet)
  realtime int_start[NUM_CLK];  // first edge of the probe's current interval
  int unsigned n_ok[NUM_CLK];  // intervals checked at the current expectation
  int unsigned n_checked;  // intervals checked, every clock
  int unsigned n_errors;
  int unsigned n_reported[NUM_CLK];
  bit thr_act[NUM_DVFS];  // droop input high with DVFS_DROOP.EN set
  realtime thr_t[NUM_DVFS];  // last change of thr_act (-1.0: none since reset)
  int unsigned n_thr_checked;  // intervals checked at a throttled ratio, every clock

  function new(arp_env env, arp_pll_ref pll, arp_dvfs_ref dvfs);
    this.env  = env;
    this.pll  = pll;
    this.dvfs = dvfs;
    reset();
  endfunction

  function void reset();
    n_checked     = 0;
    n_errors      = 0;
    n_thr_checked = 0;
    for (int k = 0; k < NUM_DVFS; k++) begin
      thr_act[k] = 1'b0;
      thr_t[k]   = -1.0;
    end
    for (int c = 0; c < NUM_CLK; c++) begin
      exp_ns[c]     = 0.0;
      t_exp[c]      = 0;
      cfg_q[c]      = '0;
      t_cfg[c]      = -100000;
      settle_c[c]   = SETTLE_CFG;
      src_own[c]    = -1;
      valid_rt[c]   = -1.0;
      int_start[c]  = -1.0;
      n_ok[c]       = 0;
      n_reported[c] = 0;
    end
  endfunction

  // Period (ps) of the reference clock: the test bench's, or the one a clock monitor test gives it
  function int unsigned ref_ps();
    if (env.pmu_vif.ref_half_ps != 0) return 2 * env.pmu_vif.ref_half_ps;
    return REF_PERIOD_PS;
  endfunction

  // Period (ps) of clock source s as the PLL model has it now (a PLL's frequency error of the
  // clock monitor tests included); 0: not defined
  function int unsigned src_ps(int unsigned s);
    int unsigned p;
    if (s == 0 || s > NUM_PLL) return ref_ps();
    p = s - 1;
    case (pll.st[p])
      arp_pll_ref::P_OFF, arp_pll_ref::P_ERROR, arp_pll_ref::P_OFF_WAIT, arp_pll_ref::P_LOCKWAIT:
      return ref_ps();
      arp_pll_ref::P_LOCKED:
      return pll.settled(p) ? env.drv.pll[p].out_period_ps(pll_period_ps(p)) : 0;
      default: return 0;
    endcase
  endfunction

  // Expected period (ns) of clock c now; 0.0: none
  function realtime exp_period(int unsigned c, logic [31:0] cfg);
    int unsigned pd;
    int          k;
    int          src;
    int          m1;
    int unsigned ps;
    pd = clk_pd(c);
    if (env.mon.rec[pd] != null || env.mon.settled[pd] != 3 || env.mon.autogate(c)) return 0.0;
    if (env.pmu_vif.clk_qreqn[c] !== 1'b1 || env.pmu_vif.clk_qacceptn[c] !== 1'b1) return 0.0;
    src = cfg[3:0];
    m1  = cfg[7:4];
    k   = clk_dvfs(c);
    if (k >= 0 && (dvfs.owned[k] || dvfs.st[k] == arp_dvfs_ref::S_FREQ)) begin
      if (src_own[c] < 0) src_own[c] = src;
      src = src_own[c];
      if (!dvfs.ratio_now(k, m1)) return 0.0;
    end
    ps = src_ps(src);
    if (ps == 0) return 0.0;
    if (k >= 0 && thr_t[k] >= 0.0) begin
      int unsigned pmax;
      realtime     since;
      pmax  = (ps > ref_ps()) ? ps : ref_ps();
      since = ($realtime - thr_t[k]) * 1000.0;  // ps
      if (thr_act[k]) begin
        if (since < THR_UP * AON_PERIOD_PS + 20.0 * pmax) return 0.0;
        return ps * ((m1 >= 7) ? 16 : 2 * (m1 + 1)) / 1000.0;
      end
      if (since < (thr_hold(k) + THR_DN) * AON_PERIOD_PS + 36.0 * pmax) return 0.0;
    end
    return ps * (m1 + 1) / 1000.0;
  endfunction

  // DVFS_DROOP of DVFS domain k as written (EN, HOLD)
  function bit thr_en(int unsigned k);
    return env.regs.get_rw(dvfs_reg(k, DVFS_DROOP)) [DVFS_DROOP_EN];
  endfunction

  function int unsigned thr_hold(int unsigned k);
    return env.regs.get_rw(dvfs_reg(k, DVFS_DROOP)) [DVFS_DROOP_HOLD_LSB+:16];
  endfunction

  // The throttle condition of every DVFS domain, at the sample
  function void thr_sample();
    for (int k = 0; k < NUM_DVFS; k++) begin
      bit a;
      a = env.pmu_vif.droop[k] === 1'b1 && thr_en(k);
      if (a != thr_act[k]) begin
        thr_act[k] = a;
        thr_t[k]   = $realtime;
      end
    end
  endfunction

  function void fail(int unsigned c, string msg);
    n_errors++;
    n_reported[c]++;
    if (n_reported[c] <= 3) $error("PDT CLOCK: %s", msg);
  endfunction

  // Source s is a PLL whose clock the test bench may stop (the PLL model's stop while unlocked)
  function bit may_stop(int unsigned s);
    return s >= 1 && s <= NUM_PLL && (env.drv.pll[s-1].stop_unlocked || env.drv.pll[s-1].may_halt);
  endfunction

  function void sample (longint t);
    thr_sample();
    for (int c = 0; c < NUM_CLK; c++) begin
      logic    [31:0] cfg;
      realtime        e;
      cfg = env.regs.get_rw(env.regs.clk_addr(c, CLK_CFG));
      if (cfg !== cfg_q[c]) begin
        // A source switch from or to a source that may stop may need the forced release, one
        // acknowledge timeout after the switch started
        settle_c[c] = SETTLE_CFG;
        if (cfg[3:0] != cfg_q[c][3:0] && (may_stop(cfg[3:0]) || may_stop(cfg_q[c][3:0])))
          settle_c[c] += env.regs.get_rw(REG_ACK_TIMEOUT) [15:0];
        cfg_q[c] = cfg;
        t_cfg[c] = t;
      end
      e = exp_period(c, cfg);
      if (e != exp_ns[c]) begin
        exp_ns[c]   = e;
        t_exp[c]    = t;
        valid_rt[c] = -1.0;
        n_ok[c]     = 0;
      end
      if (exp_ns[c] > 0.0 && valid_rt[c] < 0.0 && t - t_exp[c] >= SETTLE &&
          (src_own[c] >= 0 || t - t_cfg[c] >= settle_c[c]))
        valid_rt[c] = $realtime;
      if (arp_pdt_probe_pkg::clk_n[c] > 0) begin
        if (valid_rt[c] >= 0.0 && int_start[c] >= valid_rt[c]) begin
          n_ok[c]++;
          n_checked++;
          if (clk_dvfs(c) >= 0 && thr_act[clk_dvfs(c)]) n_thr_checked++;
          if (arp_pdt_probe_pkg::clk_per_min[c] < exp_ns[c] - TOL_NS ||
              arp_pdt_probe_pkg::clk_per_max[c] > exp_ns[c] + TOL_NS) begin
            fail(c, $sformatf(
                 "clock %0d: periods %.3f to %.3f ns from %.3f ns on, expected %.3f (CLK_CFG %02h)",
                 c,
                 arp_pdt_probe_pkg::clk_per_min[c],
                 arp_pdt_probe_pkg::clk_per_max[c],
                 int_start[c],
                 exp_ns[c],
                 cfg[7:0]
                 ));
          end
        end
        arp_pdt_probe_pkg::clk_n[c] = 0;
      end
      int_start[c] = arp_pdt_probe_pkg::clk_last_rise[c];
    end
  endfunction
endclass
