// Attribute changes with transitions and interrupts pending (specification: register section,
// "Security split": what the split does not change, and interrupt lines and banks):
// - requests queued for a domain and its transition in flight while its attribute changes back
//   and forth: every request completes (the model checks each transition and the results), and
//   the DONE pending bit is in the bank of the attribute in effect;
// - one pending bit (DONE of one domain), the source enabled in both banks: back-to-back
//   attribute writes move it between the banks; in every aon_clk cycle exactly one of irq_s_o and
//   irq_ns_o is high (never both, never neither), and after each write the line of the new
//   attribute is the high one; IRQ_RAW of both banks shows it in one bank only;
// - a clear from the bank that does not hold the bit leaves it; a clear from the holding bank
//   removes it; a bit moved with its bank's IRQ_EN clear drives no line.
class arp_test_sec_attr extends arp_test_sec_base;
  bit          watching;
  int unsigned n_both;
  int unsigned n_none;
  int unsigned n_watched;

  function new(arp_env env);
    super.new(env, "sec_attr");
  endfunction

  // Every aon_clk cycle while watching: exactly one line high.
  task watch_lines();
    forever begin
      @(negedge env.pmu_vif.aon_clk);
      if (!watching) continue;
      n_watched++;
      if (env.pmu_vif.irq === 1'b1 && env.pmu_vif.irq_ns === 1'b1) n_both++;
      if (env.pmu_vif.irq !== 1'b1 && env.pmu_vif.irq_ns !== 1'b1) n_none++;
    end
  endtask

  task sec_body();
    int unsigned        d;
    int unsigned        o;
    logic        [31:0] m;
    fork
      watch_lines();
    join_none
    setup_default();
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    d = NUM_PD - 1;
    o = 0;
    // Transitions in flight and queued while the attribute changes
    env.wr(REG_IRQ_EN, 32'h1 << IRQ_DONE);
    env.wr(REG_IRQ_EN, 32'h1 << IRQ_DONE, 4'hF, 1'b1);
    for (int r = 0; r < 4; r++) begin
      set_attrs(32'h1 << d, 0, 0);
      for (int q = 0; q < QDEPTH; q++)
      env.wr(env.regs.pd_addr(d, PD_REQ), 32'((q + r) % 2 ? 0 : 3), 4'hF, 1'b1);
      for (int n = 0; n < 6; n++) begin
        env.wait_cycles($urandom_range(40, 0));
        set_attrs((n % 2) ? 32'h1 << d : 32'h0, 0, 0);
      end
      settle($sformatf("round %0d: queued requests done", r));
      env.check_status();
      irq_regs();
      lines($sformatf("round %0d", r));
      env.wr(REG_IRQ_RAW, 32'h1 << IRQ_DONE);
      env.wr(REG_IRQ_RAW, 32'h1 << IRQ_DONE, 4'hF, 1'b1);
    end
    // One pending bit: DONE of domain o only
    set_attrs(32'h0, 0, 0);
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    req(o, 3);
    settle("domain 0 ON: DONE pending");
    irq_regs();
    lines("DONE of domain 0 pending in the secure bank");
    check(env.pmu_vif.irq === 1'b1 && env.pmu_vif.irq_ns === 1'b0,
          "DONE pending: lines not s=1 ns=0");
    watching = 1'b1;
    for (int n = 0; n < 40; n++) begin
      env.wr(sec_reg(SEC_PD_NS), (n % 2 == 0) ? 32'h1 : 32'h0);
      if (n % 8 == 7) begin
        irq_regs();
        lines($sformatf("after attribute write %0d", n));
      end
    end
    irq_regs();
    lines("after 40 attribute writes");
    env.wait_cycles(10);
    watching = 1'b0;
    check(n_both == 0 && n_none == 0, $sformatf(
          "pending bit moved: %0d cycles with both lines high, %0d with none, of %0d",
          n_both,
          n_none,
          n_watched
          ));
    check(n_watched > 100, $sformatf("line watch covered only %0d cycles", n_watched));
    // Clear from the other bank, then from the holding bank
    set_attrs(32'h1, 0, 0);
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_DONE);
    irq_regs();
    lines("secure clear of a non-secure pending bit");
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_DONE, 4'hF, 1'b1);
    irq_regs();
    lines("non-secure clear");
    // A bit moved into a bank whose IRQ_EN is clear drives no line
    req(o, 0);
    settle("domain 0 OFF");
    env.wr(REG_IRQ_EN, 32'h0, 4'hF, 1'b1);
    set_attrs(32'h0, 0, 0);
    irq_regs();
    lines("DONE pending, secure bank enabled");
    set_attrs(32'h1, 0, 0);
    irq_regs();
    lines("DONE moved to the non-secure bank, its enable clear");
    env.check_status();
  endtask
endclass
