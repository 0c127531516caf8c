// Base of the system controller's unit tests: reset, the cycle loop (compare the controller's
// flops with the model after each edge, drive the next inputs, let the behavioural policy units
// settle, step the model with what the controller samples), and helpers for directed tests.
class sys_test_base;
  virtual sys_if vif;
  sys_model      m;
  int unsigned   errors;
  int unsigned   cyc;
  arp_sys_evt_t  seen;  // events seen since the test last cleared it

  function new(virtual sys_if vif);
    this.vif = vif;
    m        = new(vif.num_pd, vif.num_dvfs, vif.num_opp, vif.num_wake, vif.num_cmp, vif.num_row);
  endfunction

  function void err(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  // Inputs to their idle values
  function void drive_idle();
    vif.cfg       = '0;
    vif.row       = '0;
    vif.cmd       = '0;
    vif.sleep_req = 1'b0;
    vif.wake      = '0;
    vif.wkup      = '0;
    vif.irq_s     = 1'b0;
    vif.irq_ns    = 1'b0;
    vif.emerg     = '0;
    vif.frozen    = 1'b0;
    vif.b_raise   = '0;
    vif.b_deny    = '0;
    vif.b_fault   = '0;
    vif.b_fclr    = '0;
    vif.b_dly     = '0;
  endfunction

  task reset_dut();
    drive_idle();
    vif.rst_n = 1'b0;
    repeat (3) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    m.reset();
    cyc = 0;
  endtask

  // Compare every flop the model predicts
  function void compare();
    for (int d = 0; d < m.num_pd; d++) begin
      if (vif.tgt[d].valid !== m.act[d]) begin
        err($sformatf(
            "domain %0d system target valid %0b, expected %0b", d, vif.tgt[d].valid, m.act[d]));
      end else if (m.act[d] && vif.tgt[d].mode !== m.tgt[d]) begin
        err($sformatf(
            "domain %0d system target mode %0d, expected %0d", d, vif.tgt[d].mode, m.tgt[d]));
      end
      if (vif.tgt[d].load !== m.ldc[d]) begin
        err($sformatf(
            "domain %0d system target load %0b, expected %0b", d, vif.tgt[d].load, m.ldc[d]));
      end
      if (vif.sts.partial[d] !== m.part[d]) begin
        err($sformatf("SYS_PARTIAL bit %0d %0b, expected %0b", d, vif.sts.partial[d], m.part[d]));
      end
    end
    if (vif.sleep_ack !== m.ack)
      err($sformatf("acknowledge %0b, expected %0b", vif.sleep_ack, m.ack));
    if (vif.evt !== m.evt) err($sformatf("events %b, expected %b", vif.evt, m.evt));
    if (vif.sts.cur_row !== 3'(m.cur_row))
      err($sformatf("current row %0d, expected %0d", vif.sts.cur_row, m.cur_row));
    if (vif.sts.tgt_row !== 3'(m.tgt_row))
      err($sformatf("target row %0d, expected %0d", vif.sts.tgt_row, m.tgt_row));
    if (vif.sts.entry !== (m.st inside {sys_model::S_MOVE, sys_model::S_ENTER})) begin
      err("status ENTRY");
    end
    if (vif.sts.exit !== ((m.st == sys_model::S_EXIT) || (m.st == sys_model::S_MOVE && m.ret)))
    begin
      err("status EXIT");
    end
    if (vif.sts.sleep !== m.ack) err("status SLEEP");
    if (vif.sts.req !== m.req_sync) err("status REQ");
    if (vif.sts.cause !== m.cause)
      err($sformatf("wake cause %b, expected %b", vif.sts.cause, m.cause));
    if (vif.sts.sleep_cnt !== 16'(m.sleep_cnt)) err("sleep count");
    if (vif.sts.part_cnt !== 16'(m.part_cnt)) err("partial count");
    begin
      bit any;
      any = 0;
      for (int d = 0; d < m.num_pd; d++) any |= m.act[d];
      if (vif.sts.hold !== any) err("status HOLD");
    end
    for (int k = 0; k < m.num_dvfs; k++) begin
      if (vif.dvfs_v[k] !== m.dvfs_v[k])
        err($sformatf("DVFS %0d request %0b, expected %0b", k, vif.dvfs_v[k], m.dvfs_v[k]));
      else if (m.dvfs_v[k] && vif.dvfs_opp[k] !== m.dvfs_opp[k]) err("DVFS point");
    end
  endfunction

  // Stimulus of one cycle (directed tests drive through their own steps)
  virtual function void stim();
  endfunction

  // One cycle from a falling edge to the next: compare, drive, settle, step the model
  task cycle();
    sys_snap s;
    seen = seen | vif.evt;
    compare();
    stim();
    #1;
    s           = new();
    s.cfg       = vif.cfg;
    s.row       = vif.row;
    s.cmd       = vif.cmd;
    s.sleep_req = vif.sleep_req;
    s.wake      = vif.wake;
    s.wkup      = vif.wkup;
    s.irq_s     = vif.irq_s;
    s.irq_ns    = vif.irq_ns;
    s.pd_sts    = vif.pd_sts;
    s.drop      = vif.drop;
    s.emerg     = vif.emerg;
    s.frozen    = vif.frozen;
    m.step(s);
    @(negedge vif.clk);
    // A command lasts one cycle
    vif.cmd = '0;
    cyc++;
  endtask

  // Cycles until cond() holds, at most limit (the watchdog names what was waited for)
  virtual function bit cond(int unsigned what);
    return 1'b0;
  endfunction

  task wait_for(int unsigned what, int unsigned limit, string name);
    int unsigned n;
    n = 0;
    while (!cond(
        what
    )) begin
      if (n == limit) begin
        err($sformatf("watchdog: %s not seen within %0d cycles", name, limit));
        return;
      end
      cycle();
      n++;
    end
  endtask

  function bit all_at(arp_mode_e mode, logic [MAX_PD-1:0] mask);
    for (int d = 0; d < m.num_pd; d++) begin
      if (mask[d] && (vif.pd_sts[d].cur_mode != mode || vif.pd_sts[d].busy)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function logic [MAX_PD-1:0] pd_all();
    return MAX_PD'((64'd1 << m.num_pd) - 1);
  endfunction

  virtual task run();
  endtask
endclass
