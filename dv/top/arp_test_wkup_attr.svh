// Wake-up timer, an attribute change with a pending WKUP bit (specification: wake-up timer,
// events and interrupt; register section, interrupt lines and banks: an attribute change moves
// the pending bits of its instances from one bank and line to the other in the cycle the
// attribute register takes its new value). Comparator 0 matches while secure: pending on
// irq_s_o; SEC_WKUP_NS bit 0 is set: the bit moves to irq_ns_o in that cycle, and back when the
// bit is cleared (the model compares both lines every cycle with the pending bit in the bank of
// the attribute of that cycle). Cycle budget: 1,000 cycles to the match.
class arp_test_wkup_attr extends arp_test_wkup_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    logic [63:0] v;
    wkdv_setup();
    irq_only((32'd1 << IrqWkup) | (32'd1 << IrqDbg), 1'b1);
    v = wk.T + 64'd800;
    program_cmp(0, v, 1'b0, 32'h0, 32'h0);
    wait_matches(0, 1, 1000, "match of comparator 0");
    env.wait_cycles(10);
    check(env.pmu_vif.irq === 1'b1 && env.pmu_vif.irq_ns === 1'b0, "secure pending: lines");
    env.wr(sec_reg(SEC_WKUP_NS), 32'h1);
    env.rd(sec_reg(SEC_WKUP_NS));
    env.wait_cycles(10);
    check(env.pmu_vif.irq === 1'b0 && env.pmu_vif.irq_ns === 1'b1, $sformatf(
          "after the attribute change: irq_s_o %b irq_ns_o %b", env.pmu_vif.irq, env.pmu_vif.irq_ns
          ));
    env.wr(sec_reg(SEC_WKUP_NS), 32'h0);
    env.rd(sec_reg(SEC_WKUP_NS));
    env.wait_cycles(10);
    check(env.pmu_vif.irq === 1'b1 && env.pmu_vif.irq_ns === 1'b0, "moved back: lines");
    check(wk.c_attr_move >= 2, $sformatf("%0d pending-bit moves seen", wk.c_attr_move));
    irq_clear();
    wkdv_finish();
  endtask
endclass
