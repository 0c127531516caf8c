// Trace filters and record types (specification: transition trace buffer, "Capture", the types
// and payloads): TR_TYPE_EN without type 10 (violations produce records that are not captured),
// then with it; TR_PD_MASK with one domain (the others' transition ends not captured); records
// of a PLL's lock (type 2, the PLL disabled and enabled again), DVFS points reached (type 1), a
// system state move (type 7), a sleep entry and its wake (types 8 and 9), power domain ends with
// the cause of a system move, a software request, a deny (DENIED) and a fault and its clear
// (FAULT, then a clear end); the enable cleared with records in flight (they are still written).
// Every record captured is read back, each read and each RAM access checked by the trace model.
class arp_test_trace_filter extends arp_test_stats_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task viols(int unsigned n);
    for (int i = 0; i < n; i++) env.wr(sec_reg(SEC_CTRL), 32'(i), 4'hF, 1'b1);
  endtask

  // DVFS domain 0 to point i, polled until DVFS_STATUS shows it (frequency and voltage points)
  task dvfs_to(int unsigned i);
    logic        [31:0] v;
    int unsigned        n;
    env.wr(env.regs.dvfs_addr(0, DVFS_REQ), 32'(i));
    n = 0;
    do begin
      env.wait_cycles(50);
      env.read(env.regs.dvfs_addr(0, DVFS_STATUS), v, 1'b0);
      n++;
    end while (!(v[3:0] == i && v[7:4] == i && !v[16]) && n < 200);
    check(v[3:0] == i && v[7:4] == i && !v[16], $sformatf("DVFS domain 0 not at point %0d", i));
  endtask

  task obs_body();
    int unsigned n0;
    setup_default();
    tr_ctrl(1'b1, 1'b0, 1'b0);
    // One domain's type 0 records
    env.wr(tr_reg(TR_PD_MASK), 32'h2);
    env.rd(tr_reg(TR_PD_MASK));
    all_to(pd_all(), ModeOn, "every domain ON, PD1 traced");
    env.wr(tr_reg(TR_PD_MASK), 32'hFFFF_FFFF);
    env.rd(tr_reg(TR_PD_MASK));
    // PLL 0 off and on again: a lock record
    env.wr(env.regs.pll_addr(0, PLL_CTRL), 32'h0);
    env.wait_cycles(200);
    env.wr(env.regs.pll_addr(0, PLL_CTRL), 32'h1);
    pll_bringup();
    // DVFS domain 0 to point 1 and back: a point-reached record each
    dvfs_to(1);
    dvfs_to(0);
    // A system move of every domain to MEM_RET, then software back ON
    masks[0] = pd_all();
    for (int d = 0; d < NUM_PD; d++) modes[0][d] = ModeMemRet;
    write_row(0);
    sys_cmd(0);
    wait_sys_idle("a move of every domain to MEM_RET");
    all_to(pd_all(), ModeOn, "every domain ON by software");
    // A sleep to row 1 (every domain MEM_RET) and the wake by a wake input to row 2 (every domain
    // ON): a sleep entry and a wake record
    masks[1]    = pd_all();
    masks[2]    = pd_all();
    wake_row[1] = 2;
    for (int d = 0; d < NUM_PD; d++) begin
      modes[1][d] = ModeMemRet;
      modes[2][d] = ModeOn;
    end
    write_row(1);
    write_row(2);
    sleep_once(1, CauseWake, "a sleep and its wake");
    sys_ctrl(1'b0, 1'b0, 0);
    settle("after the wake");
    // A deny, a fault and its clear
    deny_once(NUM_PD - 1, ModeOff);
    fault_once(0, 64);
    // Types: violations off (last: from the first non-secure access on, the interrupt
    // registers are read through the security split's interrupt model)
    env.wr(tr_reg(TR_TYPE_EN), TR_TYPE_EN_RST & ~(32'h1 << 10));
    env.rd(tr_reg(TR_TYPE_EN));
    n0 = tr.n_written;
    viols(6);
    tr_drain("violations filtered");
    check(tr.n_written == n0, "a violation record written with type 10 disabled");
    env.wr(tr_reg(TR_TYPE_EN), 32'hFFFF_FFFF);
    env.rd(tr_reg(TR_TYPE_EN));
    viols(3);
    // The enable cleared right after requests: the records in flight are still written
    all_to(pd_all(), ModeOff, "every domain OFF");
    for (int d = 0; d < NUM_PD; d++) req(d, ModeOn);
    settle("every domain ON");
    tr_ctrl(1'b0, 1'b0, 1'b0);
    tr_drain("records in flight at the enable's clear");
    tr_status();
    tr_dump(0, tr.WPTR + 1);
    for (int i = 0; i <= 10; i++) begin
      if (i inside {3, 4, 5, 6}) continue;
      check(tr.cov_type[i] > 0, $sformatf("no record of type %0d written", i));
    end
  endtask
endclass
