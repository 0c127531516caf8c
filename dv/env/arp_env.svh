// Top-level verification environment: builds the APB agent, the pin driver with every model, the
// pin monitor, the reference model, the scoreboard and the coverage; runs the per-cycle loop
// (falling edge of aon_clk: models, monitor, checks) and the cycle watchdog; and gives tests
// register access checked against the model, power-on reset, and the wait for a settled state.
class arp_env;

  virtual arp_apb_intf apb_vif;
  virtual arp_pmu_intf pmu_vif;
  arp_apb_master       apb;
  arp_pmu_driver       drv;
  arp_pin_monitor      mon;
  arp_reg_model        regs;
  arp_ref_model        model;
  arp_scoreboard       sb;
  arp_coverage         cov;
  arp_sec_access       sec;  // accesses of either world (security split)
  arp_avs_env          avs;  // monitor and busy-input models, AVS and governor references
  arp_en_model         en;  // energy unit: cycle-exact model, checks every cycle and every read
  arp_stats_model      st;  // statistics unit: cycle-exact model, checks every read
  arp_trace_model      tr;  // trace buffer: cycle-exact model, checks the RAM port and every read
  longint              watchdog_cycles;  // the test fails after this many aon_clk cycles
  string               test_name;
  int unsigned         n_read_mismatch;
  int unsigned         post_por_cycles;  // idle aon_clk cycles after a power-on reset

  function new(virtual arp_apb_intf apb_vif, virtual arp_pmu_intf pmu_vif, string test_name);
    this.apb_vif    = apb_vif;
    this.pmu_vif    = pmu_vif;
    this.test_name  = test_name;
    regs            = new();
    model           = new(regs);
    cov             = new();
    sb              = new(model, cov);
    cov.clu_cov     = new(model);
    cov.sys_m       = model.sys;
    apb             = new(apb_vif);
    drv             = new(pmu_vif);
    mon             = new(pmu_vif, regs);
    mon.sb          = sb;
    model.mon       = mon;
    model.wk        = new(pmu_vif);
    model.wk.regs   = regs;
    model.dbg       = new(pmu_vif, regs);
    model.dbg.mon   = mon;
    model.dbg.m     = model;
    cov.wk          = model.wk;
    cov.dbg         = model.dbg;
    sec             = new(this);
    en              = new();
    en.vif          = pmu_vif;
    st              = new();
    tr              = new();
    watchdog_cycles = 200000;
    n_read_mismatch = 0;
    post_por_cycles = 64;
  endfunction

  // The ring-oscillator monitor and busy-input models on their pins (the test bench calls it
  // once, before the test): they run from then on; the AVS and governor reference models start
  // when a test calls avs.start()
  task attach_avs(virtual arp_avs_intf vif);
    avs = new(vif, pmu_vif, drv);
    fork
      avs.run_models();
    join_none
  endtask

  function bit [NUM_PD-1:0] mon_needs_on();
    bit [NUM_PD-1:0] v;
    for (int d = 0; d < NUM_PD; d++) v[d] = mon.pin_needs_on(d);
    return v;
  endfunction

  function longint cycle();
    return mon.t;
  endfunction

  task run_loops();
    fork
      apb.count_cycles();
      cycle_loop();
      watchdog();
    join_none
  endtask

  task cycle_loop();
    forever begin
      @(negedge pmu_vif.aon_clk);
      if (pmu_vif.por_n === 1'b1) drv.tick();
      mon.tick();
      en.tick();
      st.tick();
      tr.tick();
      model.wk.tick();
      model.dbg.tick(mon.t);
    end
  endtask

  task watchdog();
    longint n;
    n = 0;
    forever begin
      @(posedge pmu_vif.aon_clk);
      n++;
      if (n > watchdog_cycles) begin
        $error("WATCHDOG: test %s still running after %0d aon_clk cycles, %s", test_name,
               watchdog_cycles, drv.wait_text());
        $fatal(1, "watchdog expired");
      end
    end
  endtask

  task wait_cycles(int unsigned n);
    drv.wait_begin();
    repeat (n) @(negedge pmu_vif.aon_clk);
    drv.wait_end();
  endtask

  // Power-on reset: random input values and random model state during reset, then every model
  // at its reset state, then release. The reference model and monitor restart from reset.
  task por(int unsigned cycles = 10);
    $display("%t power-on reset (%0d cycles)", $realtime, cycles);
    sb.sys_rst_active  = 1'b1;
    mon.active         = 1'b0;
    pmu_vif.clk_mon_en = 1'b0;
    pmu_vif.por_n      = 1'b0;
    apb_vif.presetn    = 1'b0;
    repeat (cycles) begin
      @(negedge pmu_vif.aon_clk);
      drv.drive_random();
    end
    pmu_vif.sys_sleep_req = 1'b0;
    drv.reset_models();
    pmu_vif.wake = '0;
    model.reset();
    sec.irqm.reset();
    sb.reset();
    sb.sys_rst_active = 1'b1;
    wait_cycles(2);
    pmu_vif.por_n   = 1'b1;
    apb_vif.presetn = 1'b1;
    model.por_t     = mon.t;
    wait_cycles(1);
    mon.start();
    sb.sys_rst_active = 1'b0;
    wait_cycles(8);
    pmu_vif.clk_mon_en = 1'b1;
    wait_cycles(post_por_cycles);
  endtask

  // ---- Register access checked against the model --------------------------------------------
  function bit is_posted(logic [15:0] addr);
    arp_reg_model::cls_e  c;
    arp_reg_model::kind_e k;
    int unsigned          i;
    regs.decode(addr, c, k, i);
    return c inside {arp_reg_model::C_RW, arp_reg_model::C_W1C, arp_reg_model::C_CMD};
  endfunction

  // A write from the secure world, or from the non-secure world (nonsec: PPROT[1] high).
  task write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF, int unsigned idle = 0,
             output arp_apb_txn t, input bit nonsec = 1'b0);
    if (nonsec || sec.handles(addr)) begin
      sec.write(addr, data, strb, idle, nonsec, t);
      return;
    end
    if (regs.has_sec) sec.note_access(addr, 1'b1, 1'b0, regs.predict(addr, 1'b1, data, strb, 1'b0));
    t             = new(1'b1, addr, data, strb);
    t.idle_before = idle;
    write_model(addr, data, strb, t);
  endtask

  // A write that reaches its register: the reference model's prediction and effect (data: the
  // value that takes effect; t: the transfer to drive).
  task write_model(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, arp_apb_txn t);
    arp_reg_model::cls_e  c;
    arp_reg_model::kind_e k;
    int unsigned          i;
    regs.decode(addr, c, k, i);
    if (k == arp_reg_model::K_PD_DEP) begin
      // A dependency write: the child's rule check is suspended until the response
      sb.dep_inflight[i] = 1'b1;
      t.exp_err          = model.write(addr, data, strb);
      apb.xfer(t, 1'b0);
      model.cmd_completed(t.waits, 1'b0, 1'b1);
      model.dep_write_done(i);
      dep_written(i, data, t.exp_err);
      sb.dep_inflight[i] = 1'b0;
    end else begin
      t.exp_err = model.write(addr, data, strb);
      if (k == arp_reg_model::K_IRQ_RAW && !t.exp_err) begin
        sec.irqm.clear_kept(1'b0, data & {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}});
      end
      apb.xfer(t, is_posted(addr) && !t.exp_err);
      model.cmd_completed(t.waits, is_posted(addr) && !t.exp_err, !is_posted(addr));
      if (k == arp_reg_model::K_CLK_CFG && !t.exp_err) clk_cfg_written(i);
      if (k == arp_reg_model::K_DVFS_REQ && !t.exp_err) dvfs_req_written(i);
    end
  endtask

  task wr(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF, bit nonsec = 1'b0);
    arp_apb_txn t;
    write(addr, data, strb, 0, t, nonsec);
  endtask

  // After a dependency row write: coverage of the shape, and newly added parents of a child that
  // is ON are held (the child is not forced down; the parent is raised). A refused row is
  // classified from the row written (the table still holds the old one): a self dependency when
  // it names the child itself, a cycle when one of its other parents has the child as an
  // ancestor; a row that does both counts as both.
  function void dep_written(int unsigned c, logic [31:0] row, bit refused);
    int          npar;
    logic [31:0] others;
    npar = $countones(model.deps.parents[c]);
    if (refused) begin
      others    = row;
      others[c] = 1'b0;
      if (row[c]) cov.dep_refused_self++;
      if (model.deps.dep_row_refused(c, others)) cov.dep_refused_cycle++;
      return;
    end
    cov.sample_dep_row(npar, dep_depth());
    for (int p = 0; p < NUM_PD; p++) begin
      if (model.deps.parents[c][p] && mon.pin_needs_on(c) && !mon.pin_on(p))
        sb.dep_hold[c][p] = 1'b1;
    end
  endfunction

  // Longest parent chain in the model's table (number of domains).
  function int dep_depth();
    int depth[NUM_PD];
    int best;
    best = 0;
    for (int i = 0; i < NUM_PD; i++) depth[i] = 1;
    for (int it = 0; it < NUM_PD; it++) begin
      for (int c = 0; c < NUM_PD; c++) begin
        for (int p = 0; p < NUM_PD; p++) begin
          if (model.deps.parents[c][p] && depth[p] < depth[c] + 1) depth[p] = depth[c] + 1;
        end
      end
    end
    foreach (depth[i]) if (depth[i] > best) best = depth[i];
    return best;
  endfunction

  function void clk_cfg_written(int unsigned c);
    logic        [31:0] v;
    int unsigned        src;
    int unsigned        per;
    int unsigned        n;
    real                ph;
    v   = regs.get_rw(regs.clk_addr(c, CLK_CFG));
    src = v[3:0];
    n   = v[7:4] + 1;
    per = src_period_ps(src) * n;
    // The run window covers the slower of the old and the new setting
    if ((2.0 * per + AON_PERIOD_PS) / 1000.0 > mon.run_win[c]) mon.set_clk_period(c, per);
    // Shortest phase allowed: the shorter phase of the old and new settings
    if (n == 1) ph = src_period_ps(src) / 2.0;
    else if (n % 2 == 0) ph = src_period_ps(src) * n / 2.0;
    else ph = src_period_ps(src) * (n - 1) / 2.0;
    ph = ph / 1000.0;
    if (ph < pmu_vif.gclk_min_phase[c]) pmu_vif.gclk_min_phase[c] = ph;
  endfunction

  // A DVFS request of domain k: from its first divider command the DVFS controller owns the
  // ratio of k's clocks (specification: clock controller, source and divider), which then runs
  // at the ratio of an operating point, not CLK_CFG's. The target may be any point at or below
  // the request (caps, emergency), and a relock runs the clocks on the reference clock meanwhile,
  // so the run window covers the largest ratio of k's table on the slower of the clock's source
  // and the reference clock, and the shortest phase allowed the smallest ratio on the faster.
  function void dvfs_req_written(int unsigned k);
    int unsigned m1_max;
    int unsigned m1_min;
    for (int unsigned i = 0; i < NUM_OPP; i++) begin
      logic [31:0] v;
      v = regs.get_rw(regs.opp_addr(k, i));
      if (i == 0 || v[19:16] > m1_max) m1_max = v[19:16];
      if (i == 0 || v[19:16] < m1_min) m1_min = v[19:16];
    end
    for (int unsigned c = 0; c < NUM_CLK; c++) begin
      logic        [31:0] v;
      int unsigned        p_src;
      int unsigned        p_slow;
      int unsigned        p_fast;
      int unsigned        n;
      real                ph;
      if (clk_dvfs(c) != int'(k)) continue;
      v      = regs.get_rw(regs.clk_addr(c, CLK_CFG));
      p_src  = src_period_ps(v[3:0]);
      p_slow = (p_src > REF_PERIOD_PS) ? p_src : REF_PERIOD_PS;
      p_fast = (p_src < REF_PERIOD_PS) ? p_src : REF_PERIOD_PS;
      if ((2.0 * p_slow * (m1_max + 1) + AON_PERIOD_PS) / 1000.0 > mon.run_win[c]) begin
        mon.set_clk_period(c, p_slow * (m1_max + 1));
      end
      n = m1_min + 1;
      if (n == 1) ph = p_fast / 2.0;
      else if (n % 2 == 0) ph = p_fast * n / 2.0;
      else ph = p_fast * (n - 1) / 2.0;
      ph = ph / 1000.0;
      if (ph < pmu_vif.gclk_min_phase[c]) pmu_vif.gclk_min_phase[c] = ph;
    end
  endfunction

  // Read from the secure world, or from the non-secure world (nonsec), compare with the model
  // where it predicts the value; returns the data.
  task read(logic [15:0] addr, output logic [31:0] data, input bit check = 1'b1,
            input bit nonsec = 1'b0);
    arp_apb_txn t;
    if (nonsec || sec.handles(addr)) begin
      sec.read(addr, data, check, nonsec);
      unit_read_done(addr, data, nonsec);
      return;
    end
    if (regs.has_sec) sec.note_access(addr, 1'b0, 1'b0, regs.predict(addr, 1'b0, '0, '0, 1'b0));
    t = new(1'b0, addr);
    read_model(addr, data, check, t);
    unit_read_done(addr, data, nonsec);
  endtask

  // A read of the timer or debug range: compared with the value of its read strobe at the unit
  // (the models), as the world of the access sees it (a non-secure read of a secure comparator's
  // block reads zero, of the debug range the fields of non-secure domains only)
  function void unit_read_done(logic [15:0] addr, logic [31:0] data, bit nonsec);
    logic                 [ 4:0] ro;
    logic                 [31:0] vis;
    int                          j;
    arp_reg_model::cls_e         c;
    arp_reg_model::kind_e        k;
    int unsigned                 i;
    // An unmapped address reaches no unit (PSLVERR)
    regs.decode(addr, c, k, i);
    if (c == arp_reg_model::C_UNMAPPED) return;
    if (addr[15:10] == 6'(16'h4800 >> 10)) begin
      j = arp_ref_wkup::cmp_of(addr[9:0], ro);
      model.wk.check_apb(addr[9:0], data, !nonsec || j < 0 || pmu_vif.wk_cmp_ns[j] === 1'b1);
    end else if (addr[15:10] == 6'(16'h4C00 >> 10)) begin
      vis = nonsec ? 32'(pmu_vif.pd_ns) : '1;
      model.dbg.check_apb(addr[9:0], data, vis);
    end
  endfunction

  // A read that reaches its register, predicted by the reference model (t: the transfer).
  task read_model(logic [15:0] addr, output logic [31:0] data, input bit check, arp_apb_txn t);
    logic [31:0] ev;
    logic [31:0] em;
    logic [31:0] pv;
    logic [31:0] pm;
    bit          eerr;
    int          n;
    eerr = model.read(addr, ev, em);
    // Status and events of the next-release units: predicted by their own tests
    begin
      arp_reg_model::cls_e  c;
      arp_reg_model::kind_e k;
      int unsigned          i;
      regs.decode(addr, c, k, i);
      if (regs.unit_dynamic(k)) em = '0;
    end
    t.exp_err = eerr;
    n         = -1;
    if (!eerr) n = model.new_cmd(-1);
    apb.xfer(t, 1'b0);
    model.cmd_completed(t.waits, 1'b0, 1'b1);
    data = t.rdata;
    if (!eerr && !t.err && en.owns(addr)) en.check_read(addr, t.rdata, check);
    if (!eerr && !t.err && st.owns(addr)) st.check_read(addr, t.rdata, check);
    if (!eerr && !t.err && tr.owns(addr)) tr.check_read(addr, t.rdata, check);
    // The cluster model decides a cycle only some cycles after the pins showed it: a read of the
    // cluster range, or of the interrupt bits while a cluster is in use, waits for it
    begin
      arp_reg_model::cls_e  c;
      arp_reg_model::kind_e k;
      int unsigned          i;
      regs.decode(addr, c, k, i);
      if (model.clu.read_wait() > 0 && (k inside {arp_reg_model::K_CL_STATUS,
                                                  arp_reg_model::K_CL_MDOWN,
                                                  arp_reg_model::K_CL_COUNT,
                                                  arp_reg_model::K_CL_EVT,
                                                  arp_reg_model::K_IRQ_RAW,
                                                  arp_reg_model::K_IRQ_STATUS} ||
                                       (k == arp_reg_model::K_PD_STATUS && model.clu.named(
              i
          )))) begin
        wait_cycles(model.clu.read_wait());
      end
    end
    // With every attribute secure the secure bank is the first release's view: the sources read
    // pending are on the secure line
    if (regs.has_sec && !t.nonsec && !eerr && (addr[15:2] == REG_IRQ_RAW[15:2] ||
                                               addr[15:2] == REG_IRQ_STATUS[15:2])) begin
      sec.sample_lines(data, 1'b0);
    end
    // Bits whose value depends on when the read sampled, predicted once it has completed
    pm = '0;
    if (!eerr) model.read_post(addr, n, pv, pm);
    if (check && !eerr && ((t.rdata ^ ev) & em) != 0) begin
      n_read_mismatch++;
      $error("READ 0x%04h: 0x%08h, expected 0x%08h (compared bits 0x%08h)", addr, t.rdata, ev, em);
    end else if (check && !eerr && ((t.rdata ^ pv) & pm) != 0) begin
      n_read_mismatch++;
      $error("READ 0x%04h: 0x%08h, expected 0x%08h in the bits timed by the read (compared 0x%08h)",
             addr, t.rdata, pv, pm);
    end else if (check && !eerr && !model.read_done(addr, t.rdata)) begin
      n_read_mismatch++;
      $error("READ 0x%04h: 0x%08h matches none of the states the model allows", addr, t.rdata);
    end
  endtask

  task rd(logic [15:0] addr, bit nonsec = 1'b0);
    logic [31:0] v;
    read(addr, v, 1'b1, nonsec);
  endtask

  // ---- Settled state ------------------------------------------------------------------------
  // Waits until every domain is settled at the model's expected mode and no request is pending;
  // fails with the domains that did not get there.
  task wait_settled(int unsigned timeout = 20000, string what = "");
    int                 fm [NUM_PD];
    bit                 ok;
    int unsigned        n;
    logic        [31:0] id;
    // A read completes only after every earlier command has reached the aon_clk side: the model's
    // arrival bounds of the requests written so far become exact
    read(REG_ID, id);
    n = 0;
    do begin
      wait_cycles(1);
      ok = model.queues_empty();
      n++;
    end while (!ok && n < timeout);
    if (!ok) begin
      model.final_modes(fm);
      for (int d = 0; d < NUM_PD; d++) begin
        bit dok;
        dok = 1'b0;
        foreach (model.doms.hyp[d][j]) if (model.hyp_settled(d, model.doms.hyp[d][j])) dok = 1'b1;
        if (!dok) begin
          $error("SETTLE %s: PD%0d is %s%s, the model expects %s; model states: %s", what, d,
                 arp_dom_record::mode_name(mon.settled[d]),
                 mon.rec[d] != null ? " (in a transition)" : "", arp_dom_record::mode_name(fm[d]),
                 model.hyp_text(d));
        end
      end
      sb.n_errors++;
    end
    wait_cycles(40);
  endtask

  // Reads PD_STATUS of every domain and the event registers, compares them with the model.
  task check_status();
    for (int d = 0; d < NUM_PD; d++) rd(regs.pd_addr(d, PD_STATUS));
    rd(REG_PD_DONE);
    rd(REG_PD_DENY);
    rd(REG_PD_FAULT);
    rd(REG_PD_WAKE);
    rd(REG_IRQ_RAW);
    rd(REG_RST_STATUS);
  endtask

  function int unsigned total_errors();
    return sb.n_errors + model.n_errors + apb.n_err_mismatch + n_read_mismatch + en.n_errors +
        model.wk.n_errors + model.dbg.n_errors + regs.n_errors + st.n_errors + tr.n_errors;
  endfunction
endclass
