// Base of the tests that mix last-man-down clusters, energy counting and budget throttling under
// power traffic (specification: the cluster idle unit, the energy counters and budget throttling,
// the thermal manager's caps, the register section's cluster and energy ranges). On the energy
// tests' base (the PLL, DVFS and thermal checker, the energy model's throttle cap given to the
// DVFS reference model), it adds the cluster side: the cluster registers from the specification,
// the members as dependency children of the cluster domain (in dynamic mode woken by their own
// wake input, or in software mode), waits on the records at the pins, and the checks that no
// single model makes: IRQ_RAW bit 19 (ENERGY) and irq_s_o against the energy model's event
// pulses, DVFS_STATUS read at any time the DVFS model is settled over the whole read.
class arp_test_mix_base extends arp_test_energy_base;
  // Modes (arp_mode_e)
  localparam int ModeOff = 0;
  localparam int ModeMemRet = 1;
  localparam int ModeFullRet = 2;
  localparam int ModeOn = 3;
  // CL_STATUS states and bits, CL_EVT bits
  localparam int StIdle = 0;
  localparam int StRun = 1;
  localparam int StCount = 2;
  localparam int StHold = 3;
  localparam int unsigned StsMdown = 2;
  localparam int unsigned StsCdown = 3;
  localparam int unsigned StsErr = 4;
  // PD_STATUS last result (3 bits: [15], [7:6]) and abort stages ([26:24])
  localparam int ResAborted = 4;
  localparam int AbDevch = 1;
  localparam int AbClkStop = 2;
  localparam int AbIso = 3;
  localparam int AbSave = 4;
  localparam int AbRst = 5;
  // Most members of a cluster (the specification's parameter table)
  localparam int unsigned NumMember = (NUM_PD >= 24) ? 8 : 2;
  // A wake reaches the cluster domain's policy unit as a cancel within this many cycles of the
  // pin's edge (wake synchronizer, member target, dependency raise, cancel flop)
  localparam int CancelMax = 10;
  // Cycles between a pulse of the energy model and a read or clear whose value it may change
  localparam longint IrqSlack = 4;

  int cdom[NUM_CLUSTER];  // cluster domain of each cluster set up (-1 none)
  logic [31:0] members[NUM_CLUSTER];
  bit dyn_m[NUM_PD];  // member in dynamic mode (else software mode)
  // ENERGY interrupt bit: cycles of the energy model's event pulses, and the last clear window
  longint en_pulse_t[$];
  longint irq_clr_lo;
  longint irq_clr_hi;
  int unsigned n_irq_checked;
  int unsigned n_dvfs_checked;

  function new(arp_env env, string name);
    super.new(env, name);
    for (int k = 0; k < NUM_CLUSTER; k++) begin
      cdom[k]    = -1;
      members[k] = '0;
    end
    foreach (dyn_m[d]) dyn_m[d] = 1'b0;
    irq_clr_lo     = -1;
    irq_clr_hi     = -1;
    n_irq_checked  = 0;
    n_dvfs_checked = 0;
  endfunction

  // ---- Cluster registers ----------------------------------------------------------------------
  function logic [15:0] cl_addr(int unsigned k, logic [4:0] off);
    return CLUSTER_BASE + 16'(32 * k) + 16'(off);
  endfunction

  function logic [31:0] ctrl_word(bit en_b, int idle, int unsigned dom);
    logic [31:0] v;
    v       = '0;
    v[0]    = en_b;
    v[5:4]  = 2'(idle);
    v[12:8] = 5'(dom);
    return v;
  endfunction

  task cl_wr(int unsigned k, logic [4:0] off, logic [31:0] v);
    env.wr(cl_addr(k, off), v);
  endtask

  task cl_rd(int unsigned k, logic [4:0] off, output logic [31:0] v);
    env.read(cl_addr(k, off), v);
  endtask

  // PD_STATUS of d: settled mode, last result (3 bits), abort stage
  task pd_status(int unsigned d, output int cur, output int res, output int stage);
    logic [31:0] v;
    env.read(env.regs.pd_addr(d, PD_STATUS), v);
    cur   = v[1:0];
    res   = {v[15], v[7:6]};
    stage = v[26:24];
  endtask

  // ---- Power-domain set-up ----------------------------------------------------------------
  // PD_CTRL of d: dynamic mode with floor and idle hysteresis, or software mode
  task set_ctrl(int unsigned d, bit dyn_en, int floor_mode, int unsigned hyst);
    logic [31:0] v;
    v                       = '0;
    v[PD_CTRL_DYN_EN]       = dyn_en;
    v[PD_CTRL_FLOOR_LSB+:2] = 2'(floor_mode);
    v[PD_CTRL_HYST_LSB+:16] = 16'(hyst);
    env.wr(env.regs.pd_addr(d, PD_CTRL), v);
  endtask

  // Step delay (a PD_DLYn byte) of domain d; the other bytes keep their values
  task set_step_delay(int unsigned d, int unsigned step, int unsigned ticks);
    logic [15:0] a;
    logic [31:0] v;
    a                = env.regs.pd_addr(d, PD_DLY0 + 6'(4 * (step / 4)));
    v                = env.regs.get_rw(a);
    v[8*(step%4)+:8] = 8'(ticks);
    env.wr(a, v);
  endtask

  // Every device and bridge model without activity (a dynamic-mode member goes down once its
  // wake is low)
  function void all_inactive();
    for (int d = 0; d < NUM_PD; d++) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        env.drv.qdev[d][s].active_rand = 1'b0;
        env.drv.pdev[d][s].active_rand = 1'b0;
        env.drv.qdev[d][s].active_val  = 1'b0;
        env.drv.pdev[d][s].active_val  = 4'b0001;
      end
    end
    for (int b = 0; b < NUM_BRIDGE; b++) begin
      env.drv.brg[b].active_rand = 1'b0;
      env.drv.brg[b].active_val  = 1'b0;
    end
  endfunction

  // Device and clock Q-Channel latencies of domain d
  function void dom_latency(int unsigned d, int unsigned dev_lat, int unsigned clk_lat);
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[d][s].lat_min = dev_lat;
      env.drv.qdev[d][s].lat_max = dev_lat;
      env.drv.pdev[d][s].lat_min = dev_lat;
      env.drv.pdev[d][s].lat_max = dev_lat;
    end
    foreach (env.mon.dom_clks[d][i]) begin
      env.drv.cdev[env.mon.dom_clks[d][i]].lat_min = clk_lat;
      env.drv.cdev[env.mon.dom_clks[d][i]].lat_max = clk_lat;
    end
  endfunction

  // The cluster layout of the configuration: Bring-up one cluster (domain 0, members 1 and 2);
  // Phone four (domain 8 with members 9 to 16, 17 with 18 and 19, 20 with 21, 22 with 23)
  function void layout(int unsigned k, output int unsigned cd, output logic [31:0] mb);
    mb = '0;
    if (NUM_PD < 24) begin
      cd = 0;
      mb = 32'b110;
      return;
    end
    case (k)
      0: begin
        cd = 8;
        for (int d = 9; d < 9 + int'(NumMember); d++) mb[d] = 1'b1;
      end
      1: begin
        cd = 17;
        mb = 32'h1 << 18 | 32'h1 << 19;
      end
      2: begin
        cd = 20;
        mb = 32'h1 << 21;
      end
      default: begin
        cd = 22;
        mb = 32'h1 << 23;
      end
    endcase
  endfunction

  // Wake input of member m: its own
  function int unsigned wake_of(int unsigned m);
    return m % NUM_WAKE;
  endfunction

  task wake(int unsigned m, bit lvl);
    env.pmu_vif.wake[wake_of(m)] = lvl;
  endtask

  // Cluster k on domain cd with member set mb: each member a dependency child of cd, in dynamic
  // mode (dyn bit of the member: floor low, idle hysteresis mhyst, woken by its own wake input)
  // or in software mode at ON; cd ON in software mode; then CL_MEMBERS, CL_HYST and CL_CTRL with
  // the enable last (the order the cluster section asks for)
  task cl_setup(int unsigned k, int unsigned cd, logic [31:0] mb, logic [31:0] dyn_set, int idle,
                int unsigned hyst, int low, int unsigned mhyst);
    arp_apb_txn t;
    for (int d = 0; d < NUM_PD; d++) begin
      if (!mb[d]) continue;
      env.write(env.regs.pd_addr(d, PD_DEP), 32'h1 << cd, 4'hF, 0, t);
      check(!t.err, $sformatf("dependency row of member %0d refused", d));
      env.wr(env.regs.pd_addr(d, PD_WAKE_MASK), 32'h1 << wake_of(d));
      dyn_m[d] = dyn_set[d];
      if (dyn_m[d]) set_ctrl(d, 1'b1, low, mhyst);
      else req(d, ModeOn);
    end
    req(cd, ModeOn);
    settle($sformatf("cluster %0d: domain ON, members settled", k));
    cdom[k]    = cd;
    members[k] = mb;
    cl_wr(k, CL_MEMBERS, mb);
    cl_wr(k, CL_HYST, 32'(hyst));
    cl_wr(k, CL_CTRL, ctrl_word(1'b1, idle, cd));
  endtask

  // ---- Waits on the pins --------------------------------------------------------------------
  // Each ends the test at its bound, naming what it waited for; bg: a wait of a forked watcher,
  // counted for the stall watchdog but not named in the driver's stack of waits (which names the
  // main thread's wait)
  // Waits until a record of d opens from mode from_m (any mode when -1); null after timeout
  task wait_open_from(int unsigned d, int from_m, int unsigned timeout, string what,
                      output arp_dom_record r, input bit bg = 1'b0);
    int unsigned n;
    n = 0;
    env.drv.wait_begin(bg ? "" : what);
    while (!(env.mon.rec[d] != null && (from_m < 0 || env.mon.rec[d].from_mode == from_m)) &&
           n < timeout) begin
      env.wait_cycles(1);
      n++;
    end
    env.drv.wait_end(bg ? "" : what);
    r = env.mon.rec[d];
    if (r == null || (from_m >= 0 && r.from_mode != from_m)) begin
      r = null;
      wait_expired(what, timeout, $sformatf("PD%0d settled %0d", d, env.mon.settled[d]));
    end
  endtask

  // Waits until record r closes; returns the cycle
  task wait_rec_close(arp_dom_record r, int unsigned timeout, string what, output longint t,
                      input bit bg = 1'b0);
    int unsigned n;
    n = 0;
    t = -1;
    env.drv.wait_begin(bg ? "" : what);
    while (env.mon.rec[r.d] == r && n < timeout) begin
      env.wait_cycles(1);
      n++;
    end
    env.drv.wait_end(bg ? "" : what);
    if (env.mon.rec[r.d] == r) begin
      wait_expired(what, timeout, $sformatf("PD%0d's record opened at %0d", r.d, r.t_open));
    end
    t = r.t_close;
  endtask

  // Waits until d is settled at mode m at the pins
  task wait_mode(int unsigned d, int m, int unsigned timeout, string what, bit bg = 1'b0);
    int unsigned n;
    n = 0;
    env.drv.wait_begin(bg ? "" : what);
    while (!(env.mon.rec[d] == null && env.mon.settled[d] == m) && n < timeout) begin
      env.wait_cycles(1);
      n++;
    end
    env.drv.wait_end(bg ? "" : what);
    if (!(env.mon.rec[d] == null && env.mon.settled[d] == m)) begin
      wait_expired(what, timeout, $sformatf("PD%0d settled %0d", d, env.mon.settled[d]));
    end
  endtask

  // ---- ENERGY interrupt -------------------------------------------------------------------
  // Records the cycle of every ENERGY event pulse the energy model expects (rule 6: IRQ_RAW bit
  // 19 is set one cycle after it)
  task pulse_watch();
    forever begin
      bit any;
      @(negedge env.pmu_vif.aon_clk);
      any = 1'b0;
      for (int k = 0; k < NUM_DVFS; k++) any |= en.thr[k].pulse;
      if (any) en_pulse_t.push_back(env.cycle());
    end
  endtask

  function bit pulse_in(longint lo, longint hi);
    foreach (en_pulse_t[i]) if (en_pulse_t[i] >= lo && en_pulse_t[i] <= hi) return 1'b1;
    return 1'b0;
  endfunction

  // A write of one to IRQ_RAW bit 19; the clear lands somewhere in its window (the write's
  // arrival after the posted APB transfer)
  task irq_en_clear();
    irq_clr_lo = env.cycle();
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_ENERGY);
    env.wait_cycles(2);
    irq_clr_hi = env.cycle() + 30;
  endtask

  // Reads IRQ_RAW (its other bits checked by the register and reference models) and compares
  // bit 19, and irq_s_o with only ENERGY enabled, with the pulses since the last clear; not
  // compared when a pulse falls in the clear's or the read's window
  task irq_en_check(string what);
    logic   [31:0] v;
    longint        t0;
    longint        t1;
    bit            exp;
    bit            line;
    t0 = env.cycle();
    if (irq_clr_hi >= 0 && t0 <= irq_clr_hi) env.wait_cycles(int'(irq_clr_hi - t0 + 1));
    t0 = env.cycle();
    env.read(REG_IRQ_RAW, v);
    line = env.pmu_vif.irq;
    t1   = env.cycle();
    if (pulse_in(t0 - IrqSlack, t1 + IrqSlack)) return;
    if (irq_clr_hi < 0) begin
      exp = pulse_in(0, t0);
    end else if (pulse_in(irq_clr_hi + 1, t0)) begin
      exp = 1'b1;
    end else if (pulse_in(irq_clr_lo - IrqSlack, irq_clr_hi)) begin
      return;
    end else begin
      exp = 1'b0;
    end
    n_irq_checked++;
    check(v[IRQ_ENERGY] == exp, $sformatf(
          "%s: IRQ_RAW 0x%08h bit %0d (ENERGY) %0b, expected %0b (%0d event pulses, last at %0d)",
          what,
          v,
          IRQ_ENERGY,
          v[IRQ_ENERGY],
          exp,
          en_pulse_t.size(),
          (en_pulse_t.size() > 0) ? en_pulse_t[$] : -1
          ));
    check(line === exp, $sformatf(
          "%s: irq_s_o %b with only ENERGY enabled, expected %0b", what, line, exp));
  endtask

  // ---- DVFS status --------------------------------------------------------------------------
  // DVFS_STATUS of k (effective point, requested index, voltage and frequency points, capped)
  // against the DVFS model, when the model is settled before and after the read with no change
  // of its target or state in between
  task dvfs_status_check(int unsigned k, string what);
    logic   [31:0] r;
    logic   [31:0] e;
    logic   [31:0] m;
    longint        tg;
    longint        ts;
    if (!chk.dvfs.settled(k)) return;
    tg = chk.dvfs.t_tgt[k];
    ts = chk.dvfs.t_state[k];
    chk.urd(chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_STATUS), r);
    if (!chk.dvfs.settled(k) || chk.dvfs.t_tgt[k] != tg || chk.dvfs.t_state[k] != ts) return;
    chk.dvfs.status(k, e, m);
    n_dvfs_checked++;
    check(((r ^ e) & m) == 0, $sformatf(
          {
            "%s: DVFS_STATUS[%0d] 0x%08h, expected 0x%08h (mask 0x%08h: effective point %0d",
            " = min(%0d requested, thermal cap %0d, throttle cap %0d))"
          },
          what,
          k,
          r,
          e,
          m,
          chk.dvfs.eff(
              k
          ),
          chk.dvfs.req[k],
          chk.dvfs.cap[k],
          chk.dvfs.thr_cap[k]
          ));
  endtask
endclass
