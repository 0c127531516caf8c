// A masked domain in FAULT at the thermal emergency's OFF step (specification: thermal manager,
// emergency sequence, step 2, and after the trip): a domain in FAULT is not settled OFF (its
// switches may be on) until a software fault clear has taken it to OFF; until then step 2 waits,
// or the trip timeout ends it. Domain F goes ON with a logic segment that never acknowledges:
// FAULT (with the request to ON it was in, its status shows no transition in progress; only the
// fault keeps it from counting as settled OFF). A second masked domain is ON. The emergency
// (TH_TRIG) takes the DVFS domains to point 0 and the ON domain OFF; then:
// - without a trip timeout: step 2 waits, thermtrip_o stays low for a long time with F in FAULT;
//   the fault clear takes F to OFF and the trip follows (TH_STATUS not by timeout, the step
//   events, reset reason thermal);
// - with +TRIP_BY_TIMEOUT: the trip timeout ends step 2 with F in FAULT (TH_STATUS by timeout);
//   F stays in FAULT after the trip, and a fault clear while frozen still takes it to OFF.
// The unit checker holds thermtrip_o to every masked domain being settled OFF at the pins (F's
// switches are not, while it is in FAULT) or the timeout; expected values from the models.
class arp_test_emerg_fault extends arp_pdt_base;
  localparam int unsigned TIMEOUT = 200;  // acknowledge timeout (FAULT)

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pd_status(int unsigned d, output logic [31:0] v);
    env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
  endtask

  task pdt_body();
    int unsigned        df;
    int unsigned        don;
    int unsigned        n;
    int unsigned        to;
    bit                 by_to;
    longint             t_clr;
    logic        [31:0] v;
    by_to = $test$plusargs("TRIP_BY_TIMEOUT");
    df    = NUM_PD - 1;
    don   = NUM_PD - 2;
    env.wr(REG_ACK_TIMEOUT, 32'(TIMEOUT));
    req(don, 3);
    settle("second masked domain ON");
    // F goes ON; its first logic segment never acknowledges: FAULT
    env.drv.lseg[df][0].withhold_on = 1'b1;
    env.sb.fault_expect[df]         = 1'b1;
    req(df, 3);
    n = 0;
    do begin
      env.wait_cycles(20);
      pd_status(df, v);
      n += 20;
    end while (!v[PD_ST_FAULT] && n < 20 * TIMEOUT);
    check(v[PD_ST_FAULT], $sformatf("PD%0d: no FAULT after a withheld segment acknowledge", df));
    env.model.enter_fault(df, 1, 1);
    env.wait_cycles(20);
    pd_status(df, v);
    $display("PDT EMERG FAULT %s: PD%0d PD_STATUS in FAULT 0x%08h (mode %0d, busy %0b)", name, df,
             v, v[PD_ST_CUR_LSB+:2], v[PD_ST_BUSY]);
    check(env.pmu_vif.lgcpwrn[df] === 1'b0 && env.pmu_vif.lgc_seg_en[df][0] === 1'b1, $sformatf(
          "PD%0d: the switch of the faulted segment is not on (test error)", df));
    // Emergency: both masked, DVFS domains already at point 0
    to = by_to ? 100 : 0;
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_MASK), 32'((1 << df) | (1 << don)));
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_TIMING), {16'd16, 16'(to)});
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_TRIG), arp_pdt_regs::TH_TRIG_KEY);
    chk.therm.start_emergency(1'b1);
    n = 0;
    while (!(chk.therm.step == 2 && env.mon.settled[don] == 0 && env.mon.rec[don] == null) &&
           n < 4000) begin
      env.wait_cycles(1);
      n++;
    end
    check(chk.therm.step >= 2 && env.mon.settled[don] == 0, $sformatf(
          "PD%0d not OFF in emergency step 2 (model step %0d)", don, chk.therm.step));
    if (!by_to) begin
      // Step 2 waits for F
      env.wait_cycles(3000);
      check(env.pmu_vif.thermtrip === 1'b0, $sformatf(
            "thermtrip_o rose with masked PD%0d in FAULT and no trip timeout", df));
      chk.urd(chk.regs.th_addr(arp_pdt_regs::TH_STATUS), v);
      check(v[9:8] == 2'd2, $sformatf(
            "TH_STATUS 0x%08h: expected step 2 while PD%0d is in FAULT", v, df));
      pd_status(df, v);
      check(v[PD_ST_FAULT], $sformatf("PD%0d left FAULT without a clear", df));
      chk.check_regs("step 2 waiting for the domain in FAULT");
      // The clear takes F to OFF; then the trip
      env.drv.lseg[df][0].withhold_on = 1'b0;
      env.sb.fault_clr_pend[df]       = 1'b1;
      t_clr                           = chk.t;
      env.wr(env.regs.pd_addr(df, PD_FAULT_CLR), 32'h1);
      n = 0;
      while (env.pmu_vif.thermtrip !== 1'b1 && n < 3000) begin
        env.wait_cycles(1);
        n++;
      end
      check(env.pmu_vif.thermtrip === 1'b1, "thermtrip_o did not rise after the fault clear");
      check(env.mon.settled[df] == 0, $sformatf("PD%0d not OFF at the pins at the trip", df));
      check(!chk.therm.by_timeout, "model: trip by timeout (test error)");
      $display("PDT EMERG FAULT %s: trip %0d cycles after the fault clear", name, chk.t - t_clr);
    end else begin
      // The trip timeout ends step 2 with F in FAULT
      n = 0;
      while (env.pmu_vif.thermtrip !== 1'b1 && n < 16 * to + 2000) begin
        env.wait_cycles(1);
        n++;
      end
      check(env.pmu_vif.thermtrip === 1'b1, "thermtrip_o did not rise at the trip timeout");
      check(chk.t - chk.therm.t_start >= 16 * to - 20 && chk.t - chk.therm.t_start <= 16 * to + 20,
            $sformatf(
            "trip %0d cycles after the start, expected 16 x %0d", chk.t - chk.therm.t_start, to));
      chk.urd(chk.regs.th_addr(arp_pdt_regs::TH_STATUS), v);
      check(v[10] && v[9:8] == 2'd3, $sformatf("TH_STATUS 0x%08h: expected tripped by timeout", v));
      env.wait_cycles(500);
      pd_status(df, v);
      check(v[PD_ST_FAULT], $sformatf("PD%0d left FAULT after the trip without a clear", df));
      check(env.pmu_vif.lgc_seg_en[df][0] === 1'b1, $sformatf(
            "PD%0d: the segment of the FAULT changed after the trip", df));
      // A fault clear while frozen still takes the domain to OFF
      env.drv.lseg[df][0].withhold_on = 1'b0;
      env.sb.fault_clr_pend[df]       = 1'b1;
      env.wr(env.regs.pd_addr(df, PD_FAULT_CLR), 32'h1);
      n = 0;
      while (!(env.mon.settled[df] == 0 && env.mon.rec[df] == null) && n < 3000) begin
        env.wait_cycles(1);
        n++;
      end
      check(env.mon.settled[df] == 0 && env.mon.rec[df] == null, $sformatf(
            "PD%0d not OFF at the pins after a fault clear while frozen", df));
    end
    env.wait_cycles(100);
    pd_status(df, v);
    check(!v[PD_ST_FAULT] && v[PD_ST_CUR_LSB+:2] == 2'd0 && !v[PD_ST_BUSY], $sformatf(
          "PD%0d PD_STATUS 0x%08h after the clear, expected OFF, no FAULT", df, v));
    env.read(REG_RST_REASON, v, 1'b0);
    check(v[4], $sformatf("RST_REASON 0x%08h: thermal not recorded", v));
    settle("after the trip");
    chk.check_regs("tripped", 1'b0);
    $display("PDT FREEZE %s: %0d cycles checked after the trip, in progress at the trip:%s", name,
             chk.frz.n_checked, chk.frz.at_trip_text());
  endtask
endclass
