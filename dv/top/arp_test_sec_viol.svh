// Security violation test (specification: register section, "Security split", response on APB
// and violation record): every kind of violation from the non-secure world, each with SEC_CTRL
// ERR_EN clear and set: a read of a secure-only register and of a secure domain's register (zero,
// PSLVERR only with ERR_EN), a posted write of each (no PSLVERR, no effect), a checked PD_DEP
// write (PSLVERR only with ERR_EN, the dependency table unchanged), a W1C write with a one in a
// secure domain's bit of a split register (the non-secure ones still cleared) and a one in a
// secure-only source bit of IRQ_RAW. Decode errors from the non-secure world are no violations.
// SEC_VIOL_INFO keeps the first violation's word address and PWRITE after a clear, SEC_VIOL_COUNT
// counts every violation and saturates at 255 (300 violations, back to back), SEC_VIOL_CLR clears
// both; the SEC_VIOL interrupt is pending on the secure line only (irq_s_o with the source
// enabled, never irq_ns_o), a non-secure write of one to its IRQ_RAW bit does not clear it and is
// itself a violation, a secure one does.
class arp_test_sec_viol extends arp_test_sec_base;
  function new(arp_env env);
    super.new(env, "sec_viol");
  endfunction

  task kinds(string when);
    logic [15:0] a[$];
    // Domain 0 secure, the last domain non-secure
    a = {
      REG_INRUSH_BUDGET,
      REG_ACK_TIMEOUT,
      REG_RST_REASON,
      REG_WAKE_IN,
      env.regs.pd_addr(0, PD_CTRL),
      env.regs.pd_addr(0, PD_STATUS),
      env.regs.pd_addr(NUM_PD - 1, PD_WEIGHT),
      env.regs.clk_addr(0, CLK_CFG),
      env.regs.rst_addr(0),
      sec_reg(SEC_CTRL),
      sec_reg(SEC_VIOL_COUNT),
      env.regs.th_addr(TH_CTRL),
      env.regs.pll_glb_addr(PLL_TIMING),
      env.regs.pll_addr(0, PLL_STATUS),
      env.regs.dvfs_addr(0, DVFS_STATUS)
    };
    foreach (a[i]) begin
      env.rd(a[i], 1'b1);
      check_viol(when);
    end
    foreach (a[i]) begin
      if (cls_of(a[i]) inside {arp_reg_model::C_RW, arp_reg_model::C_W1C, arp_reg_model::C_CMD})
        env.wr(a[i], probe_value(a[i], 1'b1), 4'hF, 1'b1);
    end
    check_viol(when);
    env.wr(REG_SYS_RST, SYS_RST_KEY, 4'hF, 1'b1);
    env.wr(env.regs.pd_addr(0, PD_REQ), 32'd0, 4'hF, 1'b1);
    env.wr(env.regs.th_addr(TH_TRIG), TH_TRIG_KEY, 4'hF, 1'b1);
    // Checked write of a secure register (every PD_DEP is secure only)
    env.wr(env.regs.pd_addr(NUM_PD - 1, PD_DEP), 32'h1, 4'hF, 1'b1);
    env.wr(env.regs.pd_addr(0, PD_DEP), 32'h1, 4'hF, 1'b1);  // would also be refused (self)
    check_viol(when);
    // Split register: ones in the secure domain's bit and in the non-secure domain's bit
    env.wr(REG_PD_DONE, 32'h1 | (32'h1 << (NUM_PD - 1)), 4'hF, 1'b1);
    env.wr(REG_PD_DONE, 32'h1 << (NUM_PD - 1), 4'hF, 1'b1);  // no violation
    env.wr(pll_evt_addr(), 32'h0000_0001, 4'hF, 1'b1);
    // IRQ_RAW: a one in a secure-only source bit (DEP_ERR), and one in the non-secure bits only
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_DEP_ERR, 4'hF, 1'b1);
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_DONE, 4'hF, 1'b1);
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_SEC_VIOL, 4'hF, 1'b1);
    check_viol(when);
    irq_regs();
    lines(when);
    // Decode errors from the non-secure world: PSLVERR, no violation
    env.wr(16'h000C, 32'h1, 4'hF, 1'b1);
    env.wr(REG_ID, 32'h1, 4'hF, 1'b1);
    env.wr(env.regs.pd_addr(0, PD_REQ), 32'd5, 4'hF, 1'b1);
    env.wr(env.regs.pd_addr(0, PD_DEP), 32'h0, 4'h3, 1'b1);
    env.rd(16'h0700, 1'b1);
    check_viol(when);
  endtask

  function logic [15:0] pll_evt_addr();
    return env.regs.pll_glb_addr(PLL_EVT);
  endfunction

  task sec_body();
    arp_apb_txn t;
    setup_default();
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    req(NUM_PD - 1, 3);
    req(0, 3);
    settle("domains 0 and last ON");
    set_attrs(32'h1 << (NUM_PD - 1), 32'h0, 32'h0);
    env.wr(REG_IRQ_EN, 32'h1 << IRQ_SEC_VIOL);
    env.wr(REG_IRQ_EN, 32'hFFFF_FFFF, 4'hF, 1'b1);
    lines("before any violation");
    for (int e = 0; e < 2; e++) begin
      err_en(e[0]);
      kinds($sformatf("ERR_EN %0d", e));
      clear_viol();
      check_viol("after the clear");
      env.wr(REG_IRQ_RAW, 32'h1 << IRQ_SEC_VIOL);
      lines($sformatf("ERR_EN %0d: SEC_VIOL cleared", e));
    end
    // Saturation: 300 violations back to back (posted non-secure writes to a secure register)
    for (int n = 0; n < 300; n++) begin
      env.write(REG_DLY_PRESCALE, 32'(n), 4'hF, 0, t, 1'b1);
      check(t.waits == 0, $sformatf("violating posted write %0d: %0d wait states", n, t.waits));
    end
    check_viol("after 300 violations");
    env.rd(REG_DLY_PRESCALE);
    // First address and PWRITE after a clear: a read first, then writes
    clear_viol();
    env.rd(env.regs.pd_addr(0, PD_SLOT), 1'b1);
    env.wr(REG_ACK_TIMEOUT, 32'h1, 4'hF, 1'b1);
    check_viol("first violation a read");
    clear_viol();
    env.wr(REG_ACK_TIMEOUT, 32'h1, 4'hF, 1'b1);
    env.rd(env.regs.pd_addr(0, PD_SLOT), 1'b1);
    check_viol("first violation a write");
    irq_regs();
    lines("end");
    env.check_status();
  endtask
endclass
