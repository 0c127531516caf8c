// Checker of the PLL manager, DVFS controllers and thermal manager at the top level: owns their
// reference models, feeds them the pins (and the clock controller's hook probe) once per aon_clk
// cycle, 1 ns after the rising edge, and checks at the pins what no single reference sees:
// - no clock of a DVFS domain runs faster than the voltage on the pins allows: the fastest
//   point of the table whose code is at or below the rail (the last acknowledged code, or the
//   lower of it and the code of a handshake in flight), edge by edge on a representative clock of
//   the domain and on every clock of the domain from the clock probe;
// - the PLL enable never falls while a running clock that selects the PLL is still on it;
// - the emergency order: no masked domain leaves its mode before every DVFS domain is at point 0
//   (or FAULT), thermtrip_o only once every masked domain is OFF or the trip timeout expired, and
//   within a few cycles of that;
// - the thermal trip freeze: no request of a new transition after the trip (arp_pdt_freeze);
// - the source and ratio of every output clock against the models (arp_pdt_clk_check), and the
//   rail check above on every clock of each DVFS domain, from the clock probe on every gclk_o;
// Expected register values (status and event words, interrupt bits 6 to 11) come from the
// reference models (check_regs).
class arp_pdt_checker;
  localparam realtime TOL_NS = 0.01;
  localparam int unsigned TRIP_SLACK = 12;  // cycles between the models' step 3 and the pin

  arp_env env;
  arp_pdt_regs regs;
  arp_pll_ref pll;
  arp_dvfs_ref dvfs;
  arp_therm_ref therm;
  arp_pdt_freeze frz;
  arp_pdt_clk_check clk;
  arp_pdt_irq_src irq_src;
  longint t;
  bit active;
  int unsigned n_errors;
  // Representative clock of each DVFS domain and its measured periods
  int rep_clk[NUM_DVFS];
  realtime rep_rise_t[NUM_DVFS];
  realtime rep_period[NUM_DVFS];
  int unsigned n_rep_edges[NUM_DVFS];
  realtime worst_ratio[NUM_DVFS];  // measured frequency over the allowed one (max)
  bit volt_check_en;
  int unsigned n_volt_checked;  // intervals of every DVFS domain's clocks checked against the rail
  // Emergency
  logic trip_q;
  int emg_step_q;  // emergency step of the previous cycle
  longint t_trip;  // cycle thermtrip_o rose (-1: not yet)
  longint t_step3;
  bit rec_open_q[NUM_PD];
  longint t_pd_leave[NUM_PD];  // first transition of a masked domain in the emergency
  logic pll_en_q[NUM_PLL];
  arp_pll_ref::st_e pll_st_q[NUM_PLL];
  // Thermal registers read against the model (TS_STATUS of each sensor, then TH_EVT0 and
  // TH_EVT1): the model's value of the previous cycle and the cycle it last changed
  localparam int unsigned TH_RD_QUIET = 6;
  localparam int unsigned TH_RD_TRIES = 8;
  localparam int unsigned TH_EVT0_IDX = NUM_SENSOR;
  localparam int unsigned TH_EVT1_IDX = NUM_SENSOR + 1;
  logic        [ 31:0] th_val_q    [NUM_SENSOR+2];
  longint              t_th_chg    [NUM_SENSOR+2];
  int unsigned         n_th_reread;

  // +PDT_TRACE: every change of the PLL, regulator and sensor pins, the hooks and thermtrip_o
  bit                  trace;
  logic        [255:0] trace_q;

  function new(arp_env env);
    this.env = env;
    regs     = new();
    pll      = new(regs);
    dvfs     = new(regs, pll);
    therm    = new(regs, dvfs);
    frz      = new(env.pmu_vif, env.mon);
    clk      = new(env, pll, dvfs);
    irq_src  = new(pll, dvfs, therm);
    // The power reference model predicts IRQ_RAW bits 6 to 11 from these models' events
    env.model.add_irq_src(irq_src);
    for (int k = 0; k < NUM_DVFS; k++) begin
      rep_clk[k] = -1;
      for (int c = NUM_CLK - 1; c >= 0; c--) if (clk_dvfs(c) == k) rep_clk[k] = c;
      env.drv.vreg[k].vif = env.pmu_vif;
      env.drv.vreg[k].idx = k;
    end
    volt_check_en = 1'b1;
    trace         = $test$plusargs("PDT_TRACE");
    trace_q       = '0;
    reset();
  endfunction

  function void reset();
    pll.reset();
    dvfs.reset();
    therm.reset();
    frz.reset();
    clk.reset();
    t          = 0;
    active     = 1'b0;
    n_errors   = 0;
    trip_q     = 1'b0;
    emg_step_q = 0;
    t_trip     = -1;
    t_step3    = -1;
    for (int d = 0; d < NUM_PD; d++) begin
      rec_open_q[d] = 1'b0;
      t_pd_leave[d] = -1;
    end
    for (int i = 0; i < NUM_SENSOR + 2; i++) begin
      th_val_q[i] = '0;
      t_th_chg[i] = 0;
    end
    n_th_reread    = 0;
    n_volt_checked = 0;
    for (int k = 0; k < NUM_DVFS; k++) begin
      rep_rise_t[k]  = -1.0;
      rep_period[k]  = 0.0;
      n_rep_edges[k] = 0;
      worst_ratio[k] = 0.0;
    end
  endfunction

  function void fail(string msg);
    n_errors++;
    $error("PDT CHECK: %s", msg);
  endfunction

  function int unsigned total_errors();
    return n_errors + pll.n_errors + dvfs.n_errors + therm.n_errors + frz.n_errors + clk.n_errors;
  endfunction

  task start();
    active = 1'b1;
    fork
      cycle_loop();
    join_none
    for (int k = 0; k < NUM_DVFS; k++) begin
      automatic int kk = k;
      if (rep_clk[kk] >= 0) begin
        fork
          clk_watch(kk);
        join_none
      end
    end
  endtask

  // ---- Voltage against frequency ------------------------------------------------------------
  // Shortest period allowed at rail code v on domain k: the fastest table point whose code is at
  // or below v; 0.0 when no point is (nothing is allowed: reported by the caller)
  function realtime min_period_ns(int unsigned k, logic [7:0] v);
    realtime best;
    best = 0.0;
    for (int i = 0; i < NUM_OPP; i++) begin
      realtime per;
      if (dvfs.vfloor(k, i) > v) continue;
      per = src_period_ps(1 + dvfs_pll(k)) * (dvfs.div_m1(k, i) + 1) / 1000.0;
      if (best == 0.0 || per < best) best = per;
    end
    return best;
  endfunction

  // The rail on the pins: the last acknowledged code, or the lower of it and the code of a
  // handshake in flight (the rail moves between them)
  function bit rail_now(int unsigned k, output logic [7:0] v);
    if (!dvfs.rail_known[k]) return 1'b0;
    v = dvfs.rail[k];
    if ((env.pmu_vif.vreg_req[k] === 1'b1 || env.pmu_vif.vreg_ack[k] === 1'b1) &&
        env.pmu_vif.vreg_code[k] < v)
      v = env.pmu_vif.vreg_code[k];
    return 1'b1;
  endfunction

  task clk_watch(int k);
    int c;
    c = rep_clk[k];
    forever begin
      @(posedge env.pmu_vif.gclk[c]);
      if (rep_rise_t[k] >= 0.0) begin
        logic    [7:0] v;
        realtime       mp;
        rep_period[k] = $realtime - rep_rise_t[k];
        n_rep_edges[k]++;
        if (active && volt_check_en && dvfs.owned[k] && rail_now(k, v)) begin
          mp = min_period_ns(k, v);
          if (mp == 0.0) begin
            fail($sformatf(
                 "DVFS %0d: clock %0d runs (period %.3f ns) at rail code 0x%02h, %s",
                 k,
                 c,
                 rep_period[k],
                 v,
                 "which allows no point of the table"
                 ));
          end else begin
            if (mp / rep_period[k] > worst_ratio[k]) worst_ratio[k] = mp / rep_period[k];
            if (rep_period[k] < mp - TOL_NS) begin
              fail($sformatf(
                   "DVFS %0d: clock %0d period %.3f ns, the rail (code 0x%02h) %s %.3f",
                   k,
                   c,
                   rep_period[k],
                   v,
                   "allows no period below",
                   mp
                   ));
            end
          end
        end
      end
      rep_rise_t[k] = $realtime;
    end
  endtask

  // Every clock of each DVFS domain, from the clock probe: the shortest period of the last
  // interval (the periods that ended since the previous cycle) against the rail now
  function void volt_all();
    for (int c = 0; c < NUM_CLK; c++) begin
      int            k;
      logic    [7:0] v;
      realtime       mp;
      realtime       per;
      k = clk_dvfs(c);
      if (k < 0 || arp_pdt_probe_pkg::clk_n[c] == 0) continue;
      if (!active || !volt_check_en || !dvfs.owned[k] || !rail_now(k, v)) continue;
      mp  = min_period_ns(k, v);
      per = arp_pdt_probe_pkg::clk_per_min[c];
      n_volt_checked++;
      if (mp == 0.0) begin
        fail($sformatf(
             "DVFS %0d: clock %0d runs (period %.3f ns) at rail code 0x%02h, %s",
             k,
             c,
             per,
             v,
             "which allows no point of the table"
             ));
      end else if (per < mp - TOL_NS) begin
        fail($sformatf(
             "DVFS %0d: clock %0d period %.3f ns, the rail (code 0x%02h) %s %.3f",
             k,
             c,
             per,
             v,
             "allows no period below",
             mp
             ));
      end
    end
  endfunction

  // ---- Per cycle ----------------------------------------------------------------------------
  task cycle_loop();
    forever begin
      @(posedge env.pmu_vif.aon_clk);
      #(1ns);
      if (env.pmu_vif.por_n !== 1'b1 || !env.mon.active) continue;
      t++;
      sample ();
    end
  endtask

  function void trace_pins();
    logic                [255:0] cur;
    virtual arp_pmu_intf         v;
    v = env.pmu_vif;
    cur = {
      v.pll_en,
      v.pll_lock,
      v.vreg_req,
      v.vreg_ack,
      v.ts_req,
      v.ts_ack,
      v.thermtrip,
      arp_pdt_probe_pkg::div_req[0],
      arp_pdt_probe_pkg::div_ack[0],
      arp_pdt_probe_pkg::fb_req[0],
      arp_pdt_probe_pkg::fb_ack[0],
      arp_pdt_probe_pkg::fb_req[NUM_PLL-1],
      arp_pdt_probe_pkg::fb_ack[NUM_PLL-1]
    };
    if (cur !== trace_q) begin
      $display("%t PDT t=%0d pll_en %b lock %b cfg0 %02h vreq %b vack %b code0 %02h", $realtime, t,
               v.pll_en, v.pll_lock, v.pll_cfg[0], v.vreg_req, v.vreg_ack, v.vreg_code[0]);
      $display("%t PDT     ts_req %b ts_ack %b trip %b div0 %b/%b m1 %0d fb0 %b/%b fbL %b/%b",
               $realtime, v.ts_req, v.ts_ack, v.thermtrip, arp_pdt_probe_pkg::div_req[0],
               arp_pdt_probe_pkg::div_ack[0], arp_pdt_probe_pkg::div_m1[0],
               arp_pdt_probe_pkg::fb_req[0], arp_pdt_probe_pkg::fb_ack[0],
               arp_pdt_probe_pkg::fb_req[NUM_PLL-1], arp_pdt_probe_pkg::fb_ack[NUM_PLL-1]);
      trace_q = cur;
    end
  endfunction

  function void sample ();
    virtual arp_pmu_intf v;
    bit                  all_off;
    v = env.pmu_vif;
    if (trace) trace_pins();
    for (int p = 0; p < NUM_PLL; p++) begin
      pll_en_q[p] = pll.en_q[p];
      pll_st_q[p] = pll.st[p];
    end
    // The order matters: the DVFS model announces its relock to the PLL model first
    dvfs.tick(t, v.vreg_req, v.vreg_ack, v.vreg_code);
    pll.tick(t, v.pll_en, v.pll_cfg, v.pll_lock);
    therm.tick(t, v.ts_req, v.ts_ack, v.ts_data);
    th_track();
    // The power model learns the emergency OFF requests when the thermal model enters step 2
    if (therm.step == 2 && emg_step_q != 2 && therm.emg_mask != '0)
      env.model.emergency_off(therm.emg_mask);
    emg_step_q = therm.step;
    // PLL enable falling from LOCKED: every clock on the PLL must be on the reference clock,
    // which the clock controller's fallback acknowledge states (sampled before the models
    // advance: en_q is the previous cycle's enable)
    for (int p = 0; p < NUM_PLL; p++) begin
      if (v.pll_en[p] !== 1'b1 && pll_en_q[p] === 1'b1 && pll_st_q[p] == arp_pll_ref::P_LOCKED &&
          arp_pdt_probe_pkg::fb_ack[p] !== 1'b1) begin
        fail($sformatf("PLL %0d: pll_en_o fell from LOCKED without the fallback acknowledge", p));
      end
    end
    // Emergency step 2: every masked domain settled OFF
    all_off = 1'b1;
    for (int d = 0; d < NUM_PD; d++) begin
      bit open;
      open = env.mon.rec[d] != null;
      if (therm.emg_mask[d] && (open || env.mon.settled[d] != 0)) all_off = 1'b0;
      if (open && !rec_open_q[d] && therm.step != 0 && t_pd_leave[d] < 0) begin
        t_pd_leave[d] = t;
        if (therm.step == 1) begin
          fail($sformatf(
               "PD%0d started a transition in the emergency before %s",
               d,
               "every DVFS domain reached point 0"
               ));
        end
      end
      rec_open_q[d] = open;
    end
    therm.pd_off_ok = (therm.step == 2) && all_off;
    // Trip at the pin against the model's step 3
    if (therm.step == 3 && t_step3 < 0) t_step3 = t;
    if (v.thermtrip === 1'b1 && trip_q !== 1'b1) begin
      t_trip = t;
      if (therm.step == 2 && !therm.by_timeout) begin
        // The model sees the last domain OFF from the pins a few cycles after the design
        if (!all_off) fail("thermtrip_o rose before every masked domain was OFF");
      end else if (therm.step < 2) begin
        fail($sformatf("thermtrip_o rose in emergency step %0d", therm.step));
      end
      env.sb.sys_rst_active = 1'b1;
    end
    if (t_step3 >= 0 && t_trip < 0 && t - t_step3 > TRIP_SLACK) begin
      fail($sformatf("thermtrip_o still low %0d cycles after the trip condition", t - t_step3));
      t_step3 = t;
    end
    trip_q = v.thermtrip;
    frz.sample(t);
    // The clock probe's intervals: the rail check on every clock of a DVFS domain, then the
    // source and ratio check (which starts the next interval)
    volt_all();
    clk.sample(t);
  endfunction

  // ---- Thermal register reads ----------------------------------------------------------------
  // The cycle of the last change of the model's value of each thermal register that is read
  // while sampling runs
  function void th_track();
    logic [31:0] e;
    logic [31:0] m;
    for (int i = 0; i < NUM_SENSOR + 2; i++) begin
      if (i < NUM_SENSOR) therm.ts_status(i, e, m);
      else e = (i == TH_EVT0_IDX) ? therm.evt0 : therm.evt1;
      if (e !== th_val_q[i]) begin
        th_val_q[i] = e;
        t_th_chg[i] = t;
      end
    end
  endfunction

  // A read of TS_STATUS of sensor which (or TH_EVT0, TH_EVT1: TH_EVT0_IDX, TH_EVT1_IDX) at a time
  // the value in effect is defined. The model changes its value in the cycle the acknowledge of
  // a sample is seen at the pins; the unit shows a new average, with its level and events, 4
  // cycles after that acknowledge (5 with a late synchronizer; thermal manager
  // microarchitecture, sampler and filter latency), and a read samples the register in its
  // execute cycle, between the transfer's start and its end (register block, read latency). So
  // when the model's value did not change from TH_RD_QUIET cycles before the transfer's start to
  // its end, the register holds that value at the sampling; otherwise the expected value depends
  // on the sampling cycle within the transfer and the read is repeated (TH_RD_TRIES times at
  // most, then a failure). ok: the read may be compared exactly with the model's current value.
  task th_read(int unsigned which, logic [15:0] addr, output logic [31:0] r, output bit ok);
    longint t0;
    ok = 1'b0;
    for (int i = 0; i < TH_RD_TRIES && !ok; i++) begin
      t0 = t;
      urd(addr, r);
      if (t_th_chg[which] < t0 - TH_RD_QUIET) ok = 1'b1;
      else n_th_reread++;
    end
    if (!ok) begin
      fail($sformatf(
           "read of 0x%04h: the model's value changed within each of %0d reads (no defined value)",
           addr,
           TH_RD_TRIES
           ));
    end
  endtask

  // ---- Accessors of the unit ranges --------------------------------------------------------
  // A read: PSLVERR is a failure (every address used is mapped)
  task urd(logic [15:0] addr, output logic [31:0] data);
    arp_apb_txn t;
    t         = new(1'b0, addr);
    t.chk_err = 1'b0;
    env.apb.xfer(t, 1'b0);
    data = t.rdata;
    if (t.err) fail($sformatf("read of 0x%04h answered PSLVERR", addr));
  endtask

  // A write with PSTRB all ones; exp_err: PSLVERR expected (the specification's value checks).
  // The value of a RW register is kept for the models.
  task uwr(logic [15:0] addr, logic [31:0] data, bit exp_err = 1'b0);
    arp_apb_txn t;
    t         = new(1'b1, addr, data, 4'hF);
    t.chk_err = 1'b0;
    env.apb.xfer(t, !exp_err);
    if (t.err !== exp_err) begin
      fail($sformatf("write 0x%08h to 0x%04h: PSLVERR %0b, expected %0b", data, addr, t.err, exp_err
           ));
    end
    if (!t.err && regs.is_rw(addr)) regs.put_rw(addr, data);
  endtask

  // ---- Registers against the models ---------------------------------------------------------
  // Reads the status and event words of every settled unit and compares them with the models
  task check_regs(string what, bit check_irq = 1'b1);
    logic [31:0] r;
    logic [31:0] e;
    logic [31:0] m;
    for (int p = 0; p < NUM_PLL; p++) begin
      if (!pll.settled(p)) continue;
      urd(regs.pll_addr(p, arp_pdt_regs::PLL_STATUS), r);
      pll.status(p, env.pmu_vif.pll_lock[p], e, m);
      if (((r ^ e) & m) != 0) begin
        fail($sformatf("%s: PLL_STATUS[%0d] 0x%08h, expected 0x%08h (mask 0x%08h)", what, p, r, e, m
             ));
      end
    end
    urd(regs.pll_glb_addr(arp_pdt_regs::PLL_EVT), r);
    if (r !== pll.evt) fail($sformatf("%s: PLL_EVT 0x%08h, expected 0x%08h", what, r, pll.evt));
    for (int k = 0; k < NUM_DVFS; k++) begin
      if (!dvfs.settled(k)) continue;
      urd(regs.dvfs_addr(k, arp_pdt_regs::DVFS_STATUS), r);
      dvfs.status(k, e, m);
      if (((r ^ e) & m) != 0) begin
        fail($sformatf(
             "%s: DVFS_STATUS[%0d] 0x%08h, expected 0x%08h (mask 0x%08h)", what, k, r, e, m));
      end
      urd(regs.dvfs_addr(k, arp_pdt_regs::DVFS_EVT), r);
      if (r[1:0] !== dvfs.evt[k]) begin
        fail($sformatf("%s: DVFS_EVT[%0d] 0x%08h, expected 0x%0h", what, k, r, dvfs.evt[k]));
      end
    end
    for (int s = 0; s < NUM_SENSOR; s++) begin
      bit ok;
      th_read(s, regs.ts_addr(s, arp_pdt_regs::TS_STATUS), r, ok);
      therm.ts_status(s, e, m);
      if (ok && ((r ^ e) & m) != 0) begin
        fail($sformatf("%s: TS_STATUS[%0d] 0x%08h, expected 0x%08h", what, s, r, e));
      end
    end
    urd(regs.th_addr(arp_pdt_regs::TH_STATUS), r);
    therm.th_status(e, m);
    if (((r ^ e) & m) != 0) fail($sformatf("%s: TH_STATUS 0x%08h, expected 0x%08h", what, r, e));
    begin
      bit ok;
      th_read(TH_EVT0_IDX, regs.th_addr(arp_pdt_regs::TH_EVT0), r, ok);
      if (ok && r !== therm.evt0)
        fail($sformatf("%s: TH_EVT0 0x%08h, expected 0x%08h", what, r, therm.evt0));
      th_read(TH_EVT1_IDX, regs.th_addr(arp_pdt_regs::TH_EVT1), r, ok);
      if (ok && r !== therm.evt1)
        fail($sformatf("%s: TH_EVT1 0x%08h, expected 0x%08h", what, r, therm.evt1));
    end
    if (check_irq) begin
      // IRQ_RAW is also compared with the power reference model, which places each event of
      // these models in a window; then bits 6 to 11 are cleared and read again against it
      env.read(16'h0010, r);
      e       = '0;
      e[6]    = pll.irq;
      e[7]    = dvfs.irq;
      e[11:8] = therm.irq;
      if (r[11:6] !== e[11:6]) begin
        fail($sformatf("%s: IRQ_RAW bits 11:6 %06b, expected %06b", what, r[11:6], e[11:6]));
      end
      env.wr(16'h0010, 32'h0000_0FC0);
      pll.irq   = 1'b0;
      dvfs.irq  = 1'b0;
      therm.irq = '0;
      env.read(16'h0010, r);
    end
  endtask
endclass
