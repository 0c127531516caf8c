// Wake-up timer, comparator attributes from both worlds (specification: wake-up timer, rule 2 and
// registers; register section, security split): comparator 1 non-secure (SEC_WKUP_NS bit 1),
// comparator 0 secure, power domain 0 non-secure and the others secure. The non-secure world
// programs comparator 1 with a mask of every domain: its match wakes domain 0 only (a non-secure
// comparator's mask has no effect on a secure domain) and its WKUP pending bit is on irq_ns_o;
// the secure world programs comparator 0 with the same mask: it wakes every domain, pending on
// irq_s_o. The non-secure world reads the public timestamp words, reads zero from comparator 0's
// block and cannot write it (the comparator keeps its value); the secure world reads both blocks.
// Lines checked every cycle by the model. Cycle budget: 2,000 cycles to the matches.
class arp_test_wkup_sec extends arp_test_wkup_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    logic   [63:0] v0;
    logic   [63:0] v1;
    logic   [63:0] ts;
    logic   [31:0] r;
    logic   [31:0] all_pd;
    longint        tv;
    wkdv_setup();
    all_pd = (NUM_PD >= 32) ? 32'hFFFF_FFFF : ((32'd1 << NUM_PD) - 1);
    env.wr(sec_reg(SEC_PD_NS), 32'h1);
    env.wr(sec_reg(SEC_WKUP_NS), 32'h2);
    env.rd(sec_reg(SEC_WKUP_NS));
    irq_only((32'd1 << IrqWkup) | (32'd1 << IrqDbg), 1'b1);
    // Non-secure comparator 1, programmed by the non-secure world
    v1 = wk.T + 64'd1500;
    program_cmp(1, v1, 1'b0, 32'h0, all_pd, 1'b1);
    tv = wk.cycle_of(v1);
    // Secure comparator 0: the non-secure world cannot program it
    v0 = wk.T + 64'd1800;
    program_cmp(0, v0, 1'b0, 32'h0, all_pd);
    wk_wr(0, WkValLo, 32'h0000_0010, 1'b1);
    wk_wr(0, WkValHi, 32'h0, 1'b1);
    check(wk.V[0] == v0, $sformatf(
          "secure comparator 0: value 0x%016h after non-secure writes", wk.V[0]));
    wk_read(cmp_addr(0, WkValLo), r, 1'b1);
    check(r == 32'h0, $sformatf("non-secure read of secure WK_VAL_LO_0: 0x%08h, expected 0", r));
    wk_read(cmp_addr(0, WkValLo), r);
    check(r == v0[31:0], $sformatf(
          "secure read of WK_VAL_LO_0: 0x%08h, expected 0x%08h", r, v0[31:0]));
    wk_read(cmp_addr(1, WkValLo), r, 1'b1);
    check(r == v1[31:0], $sformatf(
          "non-secure read of WK_VAL_LO_1: 0x%08h, expected 0x%08h", r, v1[31:0]));
    read_ts(1'b1, ts, 1'b1);
    read_ts(1'b0, ts, 1'b1);
    wait_matches(1, 1, 2000, "match of the non-secure comparator");
    check(wk.first_match_t[1] == tv + MatchLag, "non-secure comparator: match not in t_V + 2");
    env.wait_cycles(10);
    check(
        env.pmu_vif.irq_ns === 1'b1 && env.pmu_vif.irq === 1'b0, $sformatf(
        "non-secure comparator pending: irq_s_o %b irq_ns_o %b", env.pmu_vif.irq, env.pmu_vif.irq_ns
        ));
    env.read(RegPdWake, r);
    check(r[NUM_PD-1:0] == NUM_PD'(1), $sformatf(
          "PD_WAKE 0x%08h after the non-secure comparator's match: expected domain 0 only", r));
    env.wr(RegPdWake, all_pd);
    wait_matches(0, 1, 2000, "match of the secure comparator");
    env.wait_cycles(10);
    check(env.pmu_vif.irq === 1'b1, "secure comparator pending: irq_s_o low");
    env.read(RegPdWake, r);
    check(r[NUM_PD-1:0] == NUM_PD'(all_pd), $sformatf(
          "PD_WAKE 0x%08h after the secure comparator's match: expected every domain", r));
    env.read(RegIrqRaw, r, 1'b0, 1'b1);
    check(r[IrqWkup], $sformatf("non-secure IRQ_RAW 0x%08h: WKUP not pending", r));
    wk_read(cmp_addr(1, WkEvt), r, 1'b1);
    check(r[1:0] == 2'b01, $sformatf("non-secure read of WK_EVT_1: 0x%08h", r));
    wk_read(cmp_addr(0, WkEvt), r, 1'b1);
    check(r == 32'h0, $sformatf("non-secure read of secure WK_EVT_0: 0x%08h, expected 0", r));
    irq_clear();
    check(wk.c_attr_mask > 0, "no mask bit dropped by the attribute");
    env.check_status();
    wkdv_finish();
  endtask
endclass
