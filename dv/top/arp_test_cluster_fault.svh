// A FAULT of the held cluster domain (the cluster unit section of the specification, state
// table: HOLD to RUN when the domain entered FAULT, the residency count starting again; the
// sequences' FAULT section): cluster 0 with one member, idle mode OFF, residency hysteresis Hyst;
// the cluster domain's logic segments withhold their acknowledge of the switch-off, so its way
// down under the hold ends in FAULT at the acknowledge timeout (PD_STATUS fault, step LGC_OFF,
// code logic switch). Then the hold falls and the count starts again: CL_STATUS reads COUNT with
// the member down and the cluster not down, and HOLD only once the whole hysteresis has run
// again, the domain still in FAULT (the fault is an event of the state table, not a level). The
// software clear takes the domain to OFF under the hold (cluster down), the member's wake brings
// it up (RUN), and the member down again holds it after the hysteresis.
class arp_test_cluster_fault extends arp_test_cluster_base;
  localparam int unsigned Timeout = 150;  // ACK_TIMEOUT, aon_clk cycles
  localparam int unsigned Hyst = 600;  // CL_HYST
  localparam int unsigned StepLgcOff = 2;  // arp_step_e STEP_LGC_OFF
  localparam int unsigned FltSwLgc = 1;  // arp_fault_e FLT_SW_LGC

  function new(arp_env env);
    super.new(env, "cluster_fault");
  endfunction

  // Waits until every logic segment enable of d is low; returns the cycle (-1 after timeout).
  task wait_lgc_off(int unsigned d, int unsigned timeout, string what, output longint t);
    int unsigned n;
    n = 0;
    t = -1;
    while (env.pmu_vif.lgc_seg_en[d] !== '0 && n < timeout) begin
      env.wait_cycles(1);
      n++;
    end
    if (env.pmu_vif.lgc_seg_en[d] === '0) t = env.cycle();
    check(t >= 0, $sformatf(
          "%s: PD%0d logic segments still enabled after %0d cycles", what, d, timeout));
  endtask

  task body();
    int unsigned          k;
    int unsigned          cd;
    int unsigned          mb0;
    logic          [31:0] mb;
    logic          [31:0] v;
    arp_dom_record        r;
    longint               t_off;
    longint               t_flt;
    int unsigned          n;
    setup_default();
    env.drv.set_dev_behaviour(0, 0, 0);
    env.drv.set_brg_behaviour(0, 0, 0);
    env.drv.set_clk_behaviour(0, 0, 0, 1'b0);
    env.drv.set_seg_behaviour(0, 0, 0, 0);
    all_inactive();
    env.wr(RegDlyPrescale, 32'h0);
    env.wr(REG_ACK_TIMEOUT, 32'(Timeout));
    k = 0;
    layout(k, cd, mb);
    mb0 = 0;
    while (!mb[mb0]) mb0++;
    // The cluster domain comes up normally; only its switch-off is withheld
    cl_setup(k, cd, 32'h1 << mb0, ModeOff, Hyst, ModeOff, 8, 1'b0);
    for (int s = 0; s < NUM_LGC_SEG; s++) env.drv.lseg[cd][s].withhold_off = 1'b1;
    env.sb.fault_expect[cd] = 1'b1;
    cl_wr(k, ClCtrl, ctrl_word(1'b1, ModeOff, cd));
    // The member is down: after the hysteresis the hold takes the domain down, into FAULT
    wait_open(cd, Hyst + 2000, "held: the cluster domain's way down", r);
    wait_lgc_off(cd, 2000, "held: the logic switch-off", t_off);
    if (t_off < 0) return;
    // The timeout expires Timeout cycles after the wait began (the enables' fall at the pins,
    // give or take the output and synchronizer flops)
    env.model.clu.fault_seen(cd, t_off + Timeout - 8, t_off + Timeout + 8);
    n = 0;
    do begin
      env.wait_cycles(10);
      env.read(env.regs.pd_addr(cd, PdStatus), v, 1'b0);
      n += 10;
    end while (!v[PD_ST_FAULT] && n < 4 * Timeout);
    check(v[PD_ST_FAULT], $sformatf(
          "PD%0d: no FAULT %0d cycles after the withheld switch-off", cd, 4 * Timeout));
    t_flt = env.cycle();
    env.model.enter_fault(cd, StepLgcOff, FltSwLgc);
    // Checked against the model: fault step and code
    env.read(env.regs.pd_addr(cd, PdStatus), v);
    check(v[PD_ST_FSTEP_LSB+:4] == 4'(StepLgcOff) && v[PD_ST_FCODE_LSB+:3] == 3'(FltSwLgc),
          $sformatf("PD%0d in FAULT: PD_STATUS 0x%08h, expected step LGC_OFF, code 1", cd, v));
    // The hold fell when the domain entered FAULT: counting again from the start
    expect_status(k, StCount, "the cluster domain entered FAULT", 1, 0, 0);
    check(int'(env.cycle() - t_flt) < int'(Hyst) - 100, $sformatf(
          "the FAULT seen too late for the count check (%0d cycles)", env.cycle() - t_flt));
    // The whole hysteresis again, then HOLD with the domain still in FAULT
    env.wait_cycles(Hyst + 40);
    expect_status(k, StHold, "the count ran again with the cluster domain in FAULT", 1, 0, 0);
    check(env.mon.rec[cd] == r, $sformatf("PD%0d left FAULT without a clear", cd));
    env.read(env.regs.pd_addr(cd, PdStatus), v);
    check(v[PD_ST_FAULT], $sformatf("PD%0d: FAULT cleared without software", cd));
    // Software clear: OFF under the hold
    for (int s = 0; s < NUM_LGC_SEG; s++) env.drv.lseg[cd][s].withhold_off = 1'b0;
    env.sb.fault_clr_pend[cd] = 1'b1;
    env.wr(env.regs.pd_addr(cd, PD_FAULT_CLR), 32'h1);
    wait_mode(cd, ModeOff, "the fault clear", 4000);
    env.wait_cycles(20);
    expect_status(k, StHold, "cleared to OFF under the hold", 1, 1, 0);
    env.wr(REG_PD_FAULT, 32'hFFFF_FFFF);
    // The member's wake raises the domain; software asks for ON again (the own target after a
    // FAULT is OFF); the member down again holds it after the hysteresis
    member_up(mb0, "member wakes after the clear");
    expect_status(k, StRun, "member up", 0, 0, 0);
    req(cd, ModeOn);
    env.wait_cycles(20);
    begin
      longint t_m;
      longint t_c;
      member_down(mb0, ModeOff, "member down again", t_m);
      wait_open(cd, Hyst + 2000, "held again", r);
      check(r == null || r.t_open - t_m >= Hyst, $sformatf(
            "the cluster domain went down %0d cycles after the member (hysteresis %0d)",
            (r != null) ? r.t_open - t_m : -1,
            Hyst
            ));
      wait_close(r, 4000, "held again", t_c);
    end
    cl_wr(k, ClEvt, 32'h7);
    env.wr(RegIrqRaw, IRQ_ALL);
    env.wr(RegPdWake, 32'hFFFF_FFFF);
    env.wr(RegPdDone, 32'hFFFF_FFFF);
    settle("end");
    env.check_status();
  endtask
endclass
