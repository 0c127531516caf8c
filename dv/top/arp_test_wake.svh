// Wake test (software mode): each wake input is synchronized and routed by the per-domain wake
// masks (the specification's register section: WAKE_IN, PD_WAKE_MASK, PD_WAKE, IRQ_RAW bit 5).
// A rising wake input sets PD_WAKE of exactly the domains whose mask has it, sets the WAKE
// interrupt source and, with the source enabled, raises irq_o; write-one-to-clear clears them
// while the input stays high (the event is the rising edge); in software mode a wake changes no
// domain's mode. Expected values follow the specification, not the design: the test's own
// expectations, and the reference model's wake prediction on the PD_WAKE and IRQ_RAW reads.
class arp_test_wake extends arp_test_base;
  function new(arp_env env);
    super.new(env, "wake");
  endfunction

  task rd_nc(logic [15:0] addr, output logic [31:0] data);
    env.read(addr, data, 1'b0);
  endtask

  task body();
    logic        [      31:0] v;
    logic        [      31:0] mask   [NUM_PD];
    logic        [NUM_PD-1:0] exp_pd;
    int unsigned              w;
    setup_default();
    // Every domain listens to one wake input; domain 0 listens to none.
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      mask[d] = (d == 0) ? 32'h0 : (32'h1 << (d % NUM_WAKE));
      env.wr(env.regs.pd_addr(d, PD_WAKE_MASK), mask[d]);
    end
    env.wr(REG_IRQ_EN, 32'h1 << IRQ_WAKE);
    env.wait_cycles(10);
    rd_nc(REG_WAKE_IN, v);
    check(v == 0, $sformatf("WAKE_IN 0x%08h with every wake input low", v));
    env.read(REG_PD_WAKE, v);
    check(v == 0, $sformatf("PD_WAKE 0x%08h before any wake", v));
    check(env.pmu_vif.irq === 1'b0, "irq_o high before any wake");
    for (int unsigned k = 0; k < NUM_WAKE && k < 6; k++) begin
      w      = (k * 5 + 1) % NUM_WAKE;
      exp_pd = '0;
      for (int unsigned d = 0; d < NUM_PD; d++) exp_pd[d] = mask[d][w];
      env.pmu_vif.wake[w] = 1'b1;
      env.wait_cycles(8);
      rd_nc(REG_WAKE_IN, v);
      check(v == (32'h1 << w), $sformatf("WAKE_IN 0x%08h with wake input %0d high", v, w));
      env.read(REG_PD_WAKE, v);
      check(v[NUM_PD-1:0] == exp_pd, $sformatf(
            "wake %0d: PD_WAKE 0x%08h, expected 0x%08h", w, v, 32'(exp_pd)));
      env.read(REG_IRQ_RAW, v);
      check(v[IRQ_WAKE] == (exp_pd != '0), $sformatf("wake %0d: IRQ_RAW 0x%08h", w, v));
      env.wait_cycles(2);
      check(env.pmu_vif.irq === (exp_pd != '0), $sformatf("wake %0d: irq_o %b", w, env.pmu_vif.irq
            ));
      // Clear while the input is still high: no new event
      env.wr(REG_PD_WAKE, 32'hFFFF_FFFF);
      env.wr(REG_IRQ_RAW, 32'h1 << IRQ_WAKE);
      env.wait_cycles(8);
      env.read(REG_PD_WAKE, v);
      check(v == 0, $sformatf("wake %0d held high: PD_WAKE 0x%08h after clear", w, v));
      check(env.pmu_vif.irq === 1'b0, $sformatf("wake %0d: irq_o high after clear", w));
      env.pmu_vif.wake[w] = 1'b0;
      env.wait_cycles(8);
      rd_nc(REG_WAKE_IN, v);
      check(v == 0, $sformatf("WAKE_IN 0x%08h after wake %0d fell", v, w));
    end
    // Software mode: no domain left OFF
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      rd_nc(env.regs.pd_addr(d, PD_STATUS), v);
      check(v[1:0] == 2'd0 && v[4] == 1'b0, $sformatf(
            "domain %0d: PD_STATUS 0x%08h, a wake in software mode moved it", d, v));
    end
  endtask
endclass
