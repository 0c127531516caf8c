// The clock monitors' registers, interrupt and security (specification: clock frequency
// monitors, registers, events and interrupt, security; register section, security split):
// - every block at its reset values; the offsets past CM_EVT, the blocks of absent PLLs and the
//   offsets past the reference clock's block unmapped (PSLVERR), CM_STATUS read-only (PSLVERR);
//   the read-back masks of CM_CTRL (FB_EN not stored in the reference block), CM_WIN, CM_LOW and
//   CM_HIGH, and their byte enables;
// - a range fault (limits no count meets) sets CM_EVT and the pending bit of source 24 with
//   IRQ_EN bit 24 raising irq_s_o; a CM_EVT clear leaves the pending bit, an IRQ_RAW clear leaves
//   CM_EVT; on a monitor that faults every window (window 32) clears of CM_EVT, each followed by
//   a read, until a clear executes in the cycle of a fault pulse (the bit stays set);
// - security: with PLL p secure its block and the reference clock's block read zero to the
//   non-secure world and ignore its writes (violations, counted in SEC_VIOL_COUNT); with SEC_PLL_NS
//   bit p set the non-secure world reaches PLL p's block and PLL p's pending bit is in the
//   non-secure bank; moved back to secure, the bit moves to the secure bank; with
//   SEC_CTRL.ERR_EN a non-secure read of a secure block answers PSLVERR.
class arp_test_clkmon_regs extends arp_test_clkmon_base;
  localparam int unsigned R = NUM_PLL;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task check_all(string what);
    for (int m = 0; m <= NUM_PLL; m++) begin
      for (int o = 0; o < 6; o++) cm_check(m, 5'(4 * o), what);
    end
  endtask

  // A fault of monitor m (limits no count meets), then the monitor disabled
  task one_fault(int unsigned m, bit nonsec, string what);
    cm_wr(m, arp_cm_model::O_WIN, 32'd64, 4'hF, nonsec);
    cm_wr(m, arp_cm_model::O_LOW, 32'd1, 4'hF, nonsec);
    cm_wr(m, arp_cm_model::O_HIGH, 32'd1, 4'hF, nonsec);
    cm_wr(m, arp_cm_model::O_CTRL, cm_ctrl(1'b1, 1'b0, 1), 4'hF, nonsec);
    wait_fault(m, 1'b0, 4, what);
    cm_wr(m, arp_cm_model::O_CTRL, '0, 4'hF, nonsec);
    env.wait_cycles(10);
  endtask

  task cm_body();
    int unsigned        p;
    logic        [31:0] v;
    p = NUM_PLL - 1;
    // Reset values and the map
    check_all("reset");
    cm_rd_addr(cm_addr(0, 5'h18), v);
    cm_rd_addr(cm_addr(0, 5'h1C), v);
    cm_rd_addr(16'h5800 + 16'h120, v);
    cm_rd_addr(16'h5800 + 16'h3FC, v);
    if (NUM_PLL < 8) cm_rd_addr(16'(16'h5800 + 32 * NUM_PLL), v);
    cm_wr(0, arp_cm_model::O_STATUS, 32'hFFFF_FFFF);
    cm_wr_addr(cm_addr(R, 5'h18), 32'hFFFF_FFFF);
    for (int m = 0; m <= NUM_PLL; m++) begin
      cm_wr(m, arp_cm_model::O_CTRL, 32'hFFFF_FFFE);
      cm_wr(m, arp_cm_model::O_WIN, 32'hFFFF_FFFF);
      cm_wr(m, arp_cm_model::O_LOW, 32'hFFFF_FFFF);
      cm_wr(m, arp_cm_model::O_HIGH, 32'h0);
    end
    check_all("all ones written");
    for (int m = 0; m <= NUM_PLL; m++) begin
      cm_wr(m, arp_cm_model::O_CTRL, 32'h0000_0000, 4'b0010);
      cm_wr(m, arp_cm_model::O_WIN, 32'h0000_1234, 4'b0010);
      cm_wr(m, arp_cm_model::O_LOW, 32'h0005_6789, 4'b0100);
      cm_wr(m, arp_cm_model::O_HIGH, 32'h000A_BCDE, 4'b0011);
    end
    check_all("byte enables");
    for (int m = 0; m <= NUM_PLL; m++) begin
      cm_wr(m, arp_cm_model::O_CTRL, 32'h0);
      cm_wr(m, arp_cm_model::O_WIN, 32'h400);
      cm_wr(m, arp_cm_model::O_LOW, 32'h0);
      cm_wr(m, arp_cm_model::O_HIGH, 32'hF_FFFF);
    end
    check_all("back at the reset values");
    // Interrupt and CM_EVT
    pll_timing(1024, 4, 2, 2);
    pll_start(p, 8'h12, "start");
    // The PLL's locked event and its pending bit compared and cleared (no PLL event follows)
    chk.check_regs("PLL started");
    env.wr(REG_IRQ_EN, 32'h1 << IRQ_CLKMON);
    one_fault(p, 1'b0, "first fault");
    cm_check(p, arp_cm_model::O_EVT, "after a fault");
    check_irq("after a fault");
    check(env.pmu_vif.irq === 1'b1, "irq_s_o low with source 24 pending and enabled");
    cm_wr(p, arp_cm_model::O_EVT, 32'h3);
    cm_check(p, arp_cm_model::O_EVT, "CM_EVT cleared");
    check_irq("CM_EVT cleared");
    check(env.pmu_vif.irq === 1'b1, "irq_s_o fell with the CM_EVT clear");
    clear_irq();
    one_fault(p, 1'b0, "second fault");
    clear_irq();
    env.wait_cycles(4);
    check_irq("IRQ_RAW cleared");
    cm_check(p, arp_cm_model::O_EVT, "IRQ_RAW cleared");
    check(env.pmu_vif.irq === 1'b0, "irq_s_o high with no source pending");
    // Clears in the cycle of a fault pulse
    cm_wr(p, arp_cm_model::O_WIN, 32'd32);
    cm_wr(p, arp_cm_model::O_CTRL, cm_ctrl(1'b1, 1'b0, 1));
    wait_fault(p, 1'b0, 4, "faults every window");
    // Each clear followed by a read, which executes before the next pulse (the window is 32
    // cycles): a clear in the cycle of a pulse must leave the bit set for that read
    for (int i = 0; i < 400 && cm.n_clr_hit[p] < 2; i++) begin
      cm_wr(p, arp_cm_model::O_EVT, 32'h1);
      cm_check(p, arp_cm_model::O_EVT, "a clear of CM_EVT, then a read");
    end
    check(cm.n_clr_hit[p] != 0, "no CM_EVT clear executed in the cycle of a fault pulse");
    cm_disable(p);
    env.wait_cycles(10);
    cm_wr(p, arp_cm_model::O_EVT, 32'h3);
    clear_irq();
    // Security: PLL p secure, the reference clock's block secure only
    cm_check(p, arp_cm_model::O_CTRL, "PLL secure, non-secure read", 1'b1);
    cm_wr(p, arp_cm_model::O_LOW, 32'h123, 4'hF, 1'b1);
    cm_check(p, arp_cm_model::O_LOW, "PLL secure, after a non-secure write");
    cm_check(R, arp_cm_model::O_WIN, "reference block, non-secure read", 1'b1);
    cm_wr(R, arp_cm_model::O_HIGH, 32'h55, 4'hF, 1'b1);
    cm_check(R, arp_cm_model::O_HIGH, "reference block, after a non-secure write");
    env.rd(sec_reg(SEC_VIOL_COUNT));
    // PLL p non-secure
    env.wr(sec_reg(SEC_PLL_NS), 32'h1 << p);
    cm_wr(p, arp_cm_model::O_LOW, 32'h321, 4'hF, 1'b1);
    cm_check(p, arp_cm_model::O_LOW, "PLL non-secure, non-secure read", 1'b1);
    cm_check(p, arp_cm_model::O_LOW, "PLL non-secure, secure read");
    if (p > 0) cm_check(p - 1, arp_cm_model::O_CTRL, "another PLL still secure", 1'b1);
    cm_check(R, arp_cm_model::O_CTRL, "reference block with a PLL non-secure", 1'b1);
    cm_wr(p, arp_cm_model::O_LOW, 32'h0, 4'hF, 1'b1);
    one_fault(p, 1'b1, "fault of a non-secure PLL's monitor");
    check_irq("non-secure PLL's fault, secure bank", 1'b0);
    check_irq("non-secure PLL's fault, non-secure bank", 1'b1);
    cm_check(p, arp_cm_model::O_EVT, "non-secure PLL's fault", 1'b1);
    env.wr(sec_reg(SEC_PLL_NS), 32'h0);
    check_irq("PLL secure again, secure bank", 1'b0);
    check_irq("PLL secure again, non-secure bank", 1'b1);
    clear_irq();
    check_irq("cleared", 1'b0);
    // Violations answer PSLVERR with ERR_EN
    env.wr(sec_reg(SEC_CTRL), 32'h1 << SEC_CTRL_ERR_EN);
    cm_check(p, arp_cm_model::O_CTRL, "ERR_EN, PLL secure", 1'b1);
    cm_check(R, arp_cm_model::O_STATUS, "ERR_EN, reference block", 1'b1);
    env.rd(sec_reg(SEC_VIOL_COUNT));
    env.rd(sec_reg(SEC_VIOL_INFO));
    env.wr(sec_reg(SEC_CTRL), 32'h0);
  endtask
endclass
