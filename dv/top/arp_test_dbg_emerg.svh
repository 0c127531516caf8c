// Debug power request under the thermal emergency (specification: debug power requests, ports
// and behaviour: the emergency wins, the acknowledge falls while the request is high and rises
// again only for a new request; thermal manager, emergency sequence): domain D brought ON by its
// debug request (acknowledge), domain S ON by software, both in the emergency mask. The
// emergency (TH_TRIG) takes both OFF: D's acknowledge falls with its request still high, its
// DBG_EVT bit is set again, D reaches OFF and the trip follows; the request kept high, then
// dropped and raised again, never brings D back (frozen after the trip) and the acknowledge stays
// low (compared every cycle). Cycle budget: 4,000 cycles to the trip.
class arp_test_dbg_emerg extends arp_pdt_base;
  localparam logic [15:0] DbgBase = 16'h4C00;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task dbg_set(int unsigned d, bit v);
    #($urandom_range(1, AON_PERIOD_PS - 1) * 1ps);
    env.pmu_vif.dbg_req[d] = v;
    env.wait_cycles(1);
  endtask

  task pdt_body();
    int unsigned        d;
    int unsigned        s;
    logic        [31:0] r;
    d = NUM_PD - 1;
    s = NUM_PD - 2;
    // The DBG pending bits are left to the debug model (unknown to the interrupt model)
    env.sec.irqm.set_active(22, 1'b1);
    for (int i = 0; i < NUM_PD; i++) env.sec.irqm.pend[22][i] = arp_sec_irq::P_X;
    req(s, 3);
    settle("software domain ON");
    dbg_set(d, 1'b1);
    `ARP_WAIT_UNTIL(env.pmu_vif.dbg_ack[d] === 1'b1, 4000, "acknowledge of the debug request")
    env.wr(DbgBase + 10'h008, 32'd1 << d);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_MASK), 32'((1 << d) | (1 << s)));
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_TIMING), {16'd16, 16'd0});
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_TRIG), arp_pdt_regs::TH_TRIG_KEY);
    chk.therm.start_emergency(1'b1);
    `ARP_WAIT_UNTIL(env.pmu_vif.dbg_ack[d] === 1'b0, 4000, "acknowledge fall to the emergency")
    check(env.pmu_vif.dbg_req[d] === 1'b1,
          "request not high at the acknowledge's fall (test error)");
    `ARP_WAIT_UNTIL(env.pmu_vif.thermtrip === 1'b1, 4000, "thermal trip")
    check(env.mon.settled[d] == 0 && env.mon.rec[d] == null,
          "debug-held domain not OFF at the trip");
    env.read(DbgBase + 10'h008, r, 1'b1);
    check(r[d], $sformatf("DBG_EVT 0x%08h: the emergency fall not recorded", r));
    env.wait_cycles(300);
    dbg_set(d, 1'b0);
    env.wait_cycles(20);
    dbg_set(d, 1'b1);
    env.wait_cycles(500);
    check(env.pmu_vif.dbg_ack[d] === 1'b0 && env.mon.settled[d] == 0,
          "acknowledge or power back after the trip");
    dbg_set(d, 1'b0);
    check(env.model.dbg.c_emerg > 0, "no acknowledge fall to the emergency (cover point)");
    settle("after the trip");
    env.model.dbg.final_check();
  endtask
endclass
