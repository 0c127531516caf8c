// A row's DVFS request against a software DVFS_REQ and the governor (specification: system
// power-state controller section, "DVFS domains": every load sends the row's point as a one-cycle
// request on the software request path; a software DVFS_REQ in the same cycle is served after it,
// the row's request winning that cycle; with the governor selected its decisions replace it as
// they replace a software request; DVFS controller, requests coalesce, one step in flight; DVFS
// governor, request path: while select is high DVFS_REQ writes are ignored). DVFS domain 0 only
// (its PLL locked, its power domains ON), no power domain in the rows. Two runs of the same
// bench set-up: (a) alone (top_sys_dvfsreq_*), (b) and (c) with +SYS_DVFS_GOV (top_sys_dvfsgov_*).
// (a) Same cycle: a step to point M in flight (long settle), a SYS_CMD to row 1 (point A) and a
// DVFS_REQ of point B written behind it with 0 to 7 idle APB cycles between; the probes on the
// two request pulses give their aon_clk edges, from which the final requested index follows: B
// when the DVFS_REQ pulse came in the row's cycle or later (the same cycle: A served first, so the
// requested index shows A before B), A when it came earlier. Each outcome is checked in
// DVFS_STATUS, at the regulator and clock pins through the DVFS model (given the two requests in
// that order), and the sweep must reach the same cycle. (b) Governor enabled and selected
// (thresholds that never decide): a row's point is not followed, the requested index stays;
// enabled and not selected: it is followed. (c) A sleep entry to row 2 (point S) and the wake to
// row 3 (point W): each load's point reached. The count of the rows' requests seen at the probe
// equals the system state model's. Cycle budget: 8,000 cycles per DVFS settle, MoveMax per move.
class arp_test_sys_dvfsreq extends arp_pdt_base;
  localparam int unsigned MoveMax = 4000;
  localparam int unsigned SettleLong = 200;  // DVFS_TIMING settle: the in-flight step of (a)
  localparam int unsigned NGaps = 8;

  int unsigned kk;
  int unsigned n_fwd;  // requests handed to the DVFS model from the probes
  int unsigned n_row_pulses;  // rows' request pulses seen at the probe
  int unsigned n_same;  // sweeps whose two pulses fell in the same cycle
  int unsigned n_sw_first;
  int unsigned n_sw_later;
  bit          gov_sel;  // the governor selected: a row's request is not forwarded

  function new(arp_env env);
    super.new(env, "sys_dvfsreq");
    kk           = 0;
    n_fwd        = 0;
    n_row_pulses = 0;
    n_same       = 0;
    n_sw_first   = 0;
    n_sw_later   = 0;
    gov_sel      = 1'b0;
  endfunction

  // ---- Range 9 -------------------------------------------------------------------------------
  // Row r: no power domain, DVFS domain kk at point p, wake row wr.
  task dvfs_row(int r, int p, int wr);
    env.wr(sys_row_reg(r, SYS_ROW_MASK), 32'h0);
    env.wr(sys_row_reg(r, SYS_ROW_CFG), (32'h1 << (8 + kk)) | 32'(wr));
    env.wr(sys_row_reg(r, SYS_ROW_OPP), 32'(p) << (4 * kk));
  endtask

  task wait_sys_idle(string what);
    logic [31:0] v;
    env.read(REG_ID, v);
    `ARP_WAIT_UNTIL(env.model.sys.st == arp_ref_sys::ST_IDLE && env.model.sys.quiet(), MoveMax,
                    what)
  endtask

  task check_sys();
    env.rd(sys_reg(SYS_STATUS));
    env.rd(sys_reg(SYS_COUNT));
    env.rd(sys_reg(SYS_EVT));
    env.wr(sys_reg(SYS_EVT), 32'hF);
  endtask

  // The system state model's DVFS requests are consumed (the probes give the design's); the
  // count is compared at the end.
  task drain_model();
    forever begin
      env.wait_cycles(1);
      while (env.model.sys.dv_k.size() > 0) begin
        void'(env.model.sys.dv_k.pop_front());
        void'(env.model.sys.dv_opp.pop_front());
        void'(env.model.sys.dv_t.pop_front());
      end
    end
  endtask

  // ---- Helpers --------------------------------------------------------------------------------
  task dvfs_req_gap(int unsigned i, int unsigned gap);
    arp_apb_txn t;
    t             = new(1'b1, chk.regs.dvfs_addr(kk, arp_pdt_regs::DVFS_REQ), 32'(i), 4'hF);
    t.idle_before = gap;
    t.chk_err     = 1'b0;
    env.apb.xfer(t, 1'b1);
    check(!t.err, "DVFS_REQ answered PSLVERR");
  endtask

  // Waits for a pulse in q beyond index n (bounded).
  task wait_pulse(ref realtime q[$], input int unsigned n, input string what);
    `ARP_WAIT_UNTIL(q.size() > n, 200, what)
  endtask

  function int cycles_between(realtime a, realtime b);
    return int'((b - a) / (AON_PERIOD_PS * 1ps));
  endfunction

  task expect_point(int p, string what);
    logic [31:0] v;
    wait_dvfs(kk, 8000, what);
    check(chk.dvfs.req[kk] == p && chk.dvfs.freq[kk] == p && chk.dvfs.volt[kk] == p, $sformatf(
          "%s: DVFS %0d requested %0d at %0d/%0d in the model, %0d expected",
          what,
          kk,
          chk.dvfs.req[kk],
          chk.dvfs.volt[kk],
          chk.dvfs.freq[kk],
          p
          ));
    env.read(chk.regs.dvfs_addr(kk, arp_pdt_regs::DVFS_STATUS), v, 1'b0);
    check(int'(v[15:12]) == p && int'(v[3:0]) == p && int'(v[7:4]) == p, $sformatf(
          "%s: DVFS_STATUS 0x%08h, requested, frequency and voltage point %0d expected", what, v, p
          ));
  endtask

  // A software move to row r; the row's pulse seen at the probe and handed to the DVFS model
  // (not while the governor is selected).
  task move_row(int r, string what);
    int unsigned n0;
    n0 = arp_sys_probe_pkg::row_t[kk].size();
    env.wr(sys_reg(SYS_CMD), 32'(r));
    wait_pulse(arp_sys_probe_pkg::row_t[kk], n0, {what, ": the row's request pulse"});
    n_row_pulses++;
    if (!gov_sel) begin
      chk.dvfs.set_req(kk, env.model.sys.row_opp(r, kk));
      n_fwd++;
    end
    wait_sys_idle({what, ": the move done"});
    check_sys();
  endtask

  // ---- (a) the same cycle ---------------------------------------------------------------------
  task same_cycle(int unsigned gap, int pm, int pa, int pb);
    int unsigned nr;
    int unsigned ns;
    int unsigned nq0 [arp_sys_probe_pkg::MAXK];
    int          dt;
    int          fin;
    string       w;
    w = $sformatf("(a) gap %0d", gap);
    // A step to M in flight: the regulator's raise and its long settle
    dvfs_req(kk, pm);
    `ARP_WAIT_UNTIL(chk.dvfs.st[kk] != arp_dvfs_ref::S_IDLE, 400, {w, ": the step to M started"})
    nr = arp_sys_probe_pkg::row_t[kk].size();
    ns = arp_sys_probe_pkg::sw_t[kk].size();
    foreach (nq0[i]) nq0[i] = arp_sys_probe_pkg::rq_v[i].size();
    env.wr(sys_reg(SYS_CMD), 32'h1);
    dvfs_req_gap(pb, gap);
    wait_pulse(arp_sys_probe_pkg::row_t[kk], nr, {w, ": the row's request pulse"});
    wait_pulse(arp_sys_probe_pkg::sw_t[kk], ns, {w, ": the DVFS_REQ pulse"});
    n_row_pulses++;
    dt = cycles_between(arp_sys_probe_pkg::row_t[kk][nr], arp_sys_probe_pkg::sw_t[kk][ns]);
    check(chk.dvfs.st[kk] != arp_dvfs_ref::S_IDLE, {
          w, ": the step to M over before both requests (the case is not provoked)"});
    // The order of service: the row's first unless the DVFS_REQ pulse came strictly earlier
    if (dt < 0) begin
      chk.dvfs.set_req(kk, pb);
      chk.dvfs.set_req(kk, pa);
      fin = pa;
      n_sw_first++;
    end else begin
      chk.dvfs.set_req(kk, pa);
      chk.dvfs.set_req(kk, pb);
      fin = pb;
      if (dt == 0) n_same++;
      else n_sw_later++;
    end
    n_fwd += 2;
    $display("%t %s: %s: DVFS_REQ pulse %0d cycles after the row's, point %0d expected", $realtime,
             name, w, dt, fin);
    wait_sys_idle({w, ": the move done"});
    expect_point(fin, w);
    // Same cycle: the requested index showed A before B (the row's request won that cycle), on
    // the one controller whose requested index moved (only DVFS domain kk gets requests)
    if (dt == 0) begin
      int ia;
      int ib;
      int id;
      id = -1;
      for (int i = 0; i < arp_sys_probe_pkg::n_req_probe && i < arp_sys_probe_pkg::MAXK; i++) begin
        if (arp_sys_probe_pkg::rq_v[i].size() > nq0[i]) id = i;
      end
      ia = -1;
      ib = -1;
      if (id >= 0) begin
        for (int i = nq0[id]; i < arp_sys_probe_pkg::rq_v[id].size(); i++) begin
          if (arp_sys_probe_pkg::rq_v[id][i] == pa && ia < 0) ia = i;
          if (arp_sys_probe_pkg::rq_v[id][i] == pb && ib < 0) ib = i;
        end
      end
      check(id >= 0 && ia >= 0 && ib > ia, $sformatf(
            "%s: same cycle: the requested index did not show A (%0d) before B (%0d):%s",
            w,
            pa,
            pb,
            (id >= 0) ? rq_text(
                id, nq0[id]
            ) : " no change seen"
            ));
    end
    check_sys();
  endtask

  function string rq_text(int id, int unsigned from);
    string s;
    s = "";
    for (int i = from; i < arp_sys_probe_pkg::rq_v[id].size(); i++) begin
      s = {s, $sformatf(" %0d", arp_sys_probe_pkg::rq_v[id][i])};
    end
    return s;
  endfunction

  task pdt_body();
    fork
      drain_model();
    join_none
    arp_sys_probe_pkg::clear();
    check(arp_sys_probe_pkg::n_req_probe == NUM_DVFS, $sformatf(
          "%0d requested-index probes bound, %0d DVFS controllers",
          arp_sys_probe_pkg::n_req_probe,
          NUM_DVFS
          ));
    dvfs_setup(kk, 8'h10, SettleLong);
    for (int r = 0; r < NUM_SYS_ROW; r++) dvfs_row(r, 0, 0);
    dvfs_go(kk, 0, "start at point 0");
    if ($test$plusargs("SYS_DVFS_GOV")) begin
      dvfs_timing(kk, 8, 400);
      gov_and_sleep();
    end else begin
      same_cycle_sweep();
    end
    check(
        env.model.sys.n_dv_req == n_row_pulses &&
          arp_sys_probe_pkg::row_t[kk].size() == n_row_pulses,
        $sformatf(
        "rows' DVFS requests: %0d in the system state model, %0d at the probe, %0d made",
        env.model.sys.n_dv_req,
        arp_sys_probe_pkg::row_t[kk].size(),
        n_row_pulses
        ));
  endtask

  // (a) The gap between the SYS_CMD and the DVFS_REQ write swept until the pulses met.
  task same_cycle_sweep();
    int pa;
    int pb;
    int pm;
    pa = 1;
    pb = 2;
    pm = NUM_OPP - 1;
    dvfs_row(1, pa, 0);
    for (int unsigned g = 0; g < NGaps; g++) begin
      same_cycle(g, pm, pa, pb);
      if (n_same > 0 && n_sw_later > 0) break;
    end
    check(n_same > 0, $sformatf(
          "(a) the two pulses never fell in the same cycle (%0d earlier, %0d later)",
          n_sw_first,
          n_sw_later
          ));
    $display("%t %s: (a) %0d same-cycle, %0d DVFS_REQ-earlier, %0d DVFS_REQ-later cases",
             $realtime, name, n_same, n_sw_first, n_sw_later);
  endtask

  // (b) The governor selected and not; (c) a sleep row's and a wake row's points.
  task gov_and_sleep();
    int prev;
    int pr;
    // (b) Enabled and selected, never deciding (up threshold 256, down threshold 0)
    chk.uwr(16'(GOV_BASE + GOV_THR), {7'd0, 9'd0, 7'd0, 9'd256});
    chk.uwr(16'(GOV_BASE + GOV_CTRL), 32'h3);
    gov_sel = 1'b1;
    prev    = chk.dvfs.req[kk];
    pr      = (prev == NUM_OPP - 1) ? 1 : NUM_OPP - 1;
    dvfs_row(2, pr, 0);
    move_row(2, "(b) governor selected");
    env.wait_cycles(100);
    expect_point(prev, "(b) governor selected: the row's point not followed");
    chk.uwr(16'(GOV_BASE + GOV_CTRL), 32'h1);
    gov_sel = 1'b0;
    move_row(2, "(b) governor enabled, not selected");
    expect_point(pr, "(b) governor not selected: the row's point followed");
    chk.uwr(16'(GOV_BASE + GOV_CTRL), 32'h0);
    // (c) Sleep entry to row 2 (point 1), the wake to its wake row 3 (point 2)
    dvfs_row(2, 1, 3);
    dvfs_row(3, 2, 3);
    env.wr(sys_reg(SYS_WAKE_EN), 32'h1 << (NUM_WAKE - 1));
    env.wr(sys_reg(SYS_CTRL), (32'h2 << SYS_CTRL_ROW_LSB) | (32'h1 << SYS_CTRL_SLEEP_EN));
    wait_sys_idle("(c) idle before the sleep request");
    sleep_rows();
  endtask

  task sleep_rows();
    int unsigned n0;
    n0 = arp_sys_probe_pkg::row_t[kk].size();
    env.drv.sleep_req(1'b1);
    wait_pulse(arp_sys_probe_pkg::row_t[kk], n0, "(c) the sleep row's request pulse");
    n_row_pulses++;
    chk.dvfs.set_req(kk, 1);
    n_fwd++;
    `ARP_WAIT_UNTIL(env.pmu_vif.sys_sleep_ack === 1'b1 && env.model.sys.st == arp_ref_sys::ST_SLEEP,
                    MoveMax, "(c) asleep")
    expect_point(1, "(c) asleep: the sleep row's point");
    check_sys();
    n0                           = arp_sys_probe_pkg::row_t[kk].size();
    env.pmu_vif.wake[NUM_WAKE-1] = 1'b1;
    wait_pulse(arp_sys_probe_pkg::row_t[kk], n0, "(c) the wake row's request pulse");
    n_row_pulses++;
    chk.dvfs.set_req(kk, 2);
    n_fwd++;
    `ARP_WAIT_UNTIL(env.pmu_vif.sys_sleep_ack === 1'b0, MoveMax, "(c) the acknowledge's fall")
    env.drv.sleep_req(1'b0);
    env.pmu_vif.wake[NUM_WAKE-1] = 1'b0;
    wait_sys_idle("(c) idle after the wake");
    expect_point(2, "(c) awake: the wake row's point");
    check_sys();
  endtask
endclass
