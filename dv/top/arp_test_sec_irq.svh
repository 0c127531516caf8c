// Interrupt sources on both lines (specification: register section, "Interrupt lines and banks"):
// every source of the interrupt table made to fire for a known instance, its pending bit read in
// both banks (IRQ_RAW, IRQ_STATUS) and both lines compared, then the instance's attribute flipped
// so that the bit moves to the other bank and line, and read again; cleared from the holding
// bank. Per-domain sources on one domain: DONE (a request), DENIED (a device deny), WAKE (an
// enabled wake input), DEVCH_TO (a device answering after the device channel timeout), FAULT
// (the clocks' RUN timeout with a clock device that does not answer), FCLR_FAIL (the clear of
// that fault abandoned because the clocks do not stop) and FCLR_DONE (the second clear); PLL (the
// locked events of the PLL bring-up) by PLL attribute; DVFS (a completed operating-point change)
// by DVFS attribute; CLUSTER (a configuration error of a cluster whose cluster domain is that
// domain); the secure-only sources DEP_ERR (a refused dependency row), INRUSH_CFG (a
// weight above the budget) and SEC_VIOL (a violation) on the secure line only, never in the
// non-secure bank. The thermal sources are secure only; the thermal tests show them on the secure
// line.
class arp_test_sec_irq extends arp_test_sec_base;
  localparam int unsigned TIMEOUT = 300;
  localparam int unsigned DEVCH_TMO = 60;

  int unsigned d;
  int unsigned clk0;

  function new(arp_env env);
    super.new(env, "sec_irq");
  endfunction

  // Both banks and lines, then the attribute of the instance flipped, then both banks again.
  task both_lines(string what, bit pd, bit pll, bit dvfs);
    logic [31:0] a_pd;
    logic [31:0] a_pll;
    logic [31:0] a_dvfs;
    irq_regs();
    lines({what, ": first bank"});
    a_pd   = env.regs.get_rw(sec_reg(SEC_PD_NS));
    a_pll  = env.regs.get_rw(sec_reg(SEC_PLL_NS));
    a_dvfs = env.regs.get_rw(sec_reg(SEC_DVFS_NS));
    if (pd) a_pd[d] = !a_pd[d];
    if (pll) a_pll[0] = !a_pll[0];
    if (dvfs) a_dvfs[0] = !a_dvfs[0];
    set_attrs(a_pd, a_dvfs, a_pll);
    irq_regs();
    lines({what, ": other bank"});
  endtask

  task wait_fault();
    logic        [31:0] v;
    int unsigned        n;
    n = 0;
    phase($sformatf("PD%0d in FAULT (the clocks' RUN timeout)", d), acc_cycles(TIMEOUT + 10
          ) + 20 * TIMEOUT);
    do begin
      env.wait_cycles(20);
      env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
      n += 20;
    end while (!v[PD_ST_FAULT] && n < 20 * TIMEOUT);
    check(v[PD_ST_FAULT], $sformatf("PD%0d: no FAULT with the clock device not answering", d));
  endtask

  task sec_body();
    logic [31:0] v;
    bit          err;
    d    = 1;
    clk0 = d;  // clock c belongs to domain c % NUM_PD
    // The PLL bring-up sets every PLL's locked event (the base's setup marks them)
    setup_default();
    set_attrs(32'h1 << d, 32'h1, 32'h1);
    env.wr(REG_IRQ_EN, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_EN, 32'hFFFF_FFFF, 4'hF, 1'b1);
    irq_regs();
    lines("after the PLL bring-up");
    both_lines("PLL", 1'b0, 1'b1, 1'b0);
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF, 4'hF, 1'b1);
    set_attrs(32'h1 << d, 32'h1, 32'h1);
    // DONE, then DENIED (slot 0 denies the entry), then OFF
    env.wr(env.regs.pd_addr(d, PD_REQ), 32'd3, 4'hF, 1'b1);
    settle("DONE");
    env.drv.qdev[d][0].force_next = 1;
    env.wr(env.regs.pd_addr(d, PD_REQ), 32'd0, 4'hF, 1'b1);
    settle("DENIED");
    check(env.drv.qdev[d][0].n_deny > 0, "slot 0 did not deny (the case is not provoked)");
    env.wr(env.regs.pd_addr(d, PD_REQ), 32'd0, 4'hF, 1'b1);
    settle("OFF");
    // WAKE: wake input 0 routed to domain d
    env.wr(env.regs.pd_addr(d, PD_WAKE_MASK), 32'h1, 4'hF, 1'b1);
    env.pmu_vif.wake[0] = 1'b1;
    env.wait_cycles(20);
    env.sec.irqm.event_inst(IRQ_WAKE, d);
    env.pmu_vif.wake[0] = 1'b0;
    env.wr(env.regs.pd_addr(d, PD_WAKE_MASK), 32'h0, 4'hF, 1'b1);
    env.wait_cycles(20);
    // DEVCH_TO: slot 0 answers the exit after the timeout
    env.wr(REG_DEVCH_TIMEOUT, DEVCH_TMO);
    env.drv.qdev[d][0].lat_min = DEVCH_TMO + 40;
    env.drv.qdev[d][0].lat_max = DEVCH_TMO + 40;
    env.wr(env.regs.pd_addr(d, PD_REQ), 32'd3, 4'hF, 1'b1);
    settle("ON with a slow device");
    env.sec.irqm.event_inst(IRQ_DEVCH_TO, d);
    env.drv.qdev[d][0].lat_min = 0;
    env.drv.qdev[d][0].lat_max = 3;
    env.wr(REG_DEVCH_TIMEOUT, 0);
    env.wr(env.regs.pd_addr(d, PD_REQ), 32'd0, 4'hF, 1'b1);
    settle("OFF");
    // CLUSTER: cluster 0 on domain d enabled with no member, a configuration error (its CFG_ERR
    // event); then disabled
    if (env.regs.has_cluster) begin
      // Named by the secure world (the cluster's domain field still names secure domain 0)
      env.wr(16'(CLUSTER_BASE + CL_CTRL), 32'h1 | (d << 8));
      env.wait_cycles(20);
      env.sec.irqm.event_inst(IRQ_CLUSTER, 0);
      env.rd(16'(CLUSTER_BASE + CL_STATUS), 1'b1);
      env.wr(16'(CLUSTER_BASE + CL_CTRL), d << 8, 4'hF, 1'b1);
    end
    both_lines("DONE, DENIED, WAKE, DEVCH_TO, CLUSTER", 1'b1, 1'b0, 1'b0);
    // FAULT by the clocks' RUN timeout; the first clear abandoned (the clocks do not stop); the
    // second reaches OFF
    env.wr(REG_ACK_TIMEOUT, TIMEOUT);
    env.drv.cdev[clk0].hold = 1'b1;
    env.sb.fault_expect[d]  = 1'b1;
    env.wr(env.regs.pd_addr(d, PD_REQ), 32'd3, 4'hF, env.regs.pd_ns(d));
    wait_fault();
    env.model.enter_fault(d, int'(arp_pkg::STEP_ISO), int'(arp_pkg::FLT_CLK));
    env.wait_cycles(40);
    env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1, 4'hF, env.regs.pd_ns(d));
    phase("the fault clear abandoned (the clocks do not stop)", acc_cycles(2) + TIMEOUT + 200);
    env.wait_cycles(TIMEOUT + 200);
    env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
    check(v[PD_ST_FAULT], "FAULT left by a clear whose clocks did not stop");
    env.model.fault_report(d, int'(arp_pkg::STEP_LGC_OFF), int'(arp_pkg::FLT_CLK));
    env.sec.irqm.event_inst(IRQ_FCLR_FAIL, d);
    both_lines("FAULT, FCLR_FAIL", 1'b1, 1'b0, 1'b0);
    env.drv.cdev[clk0].hold = 1'b0;
    env.wait_cycles(200);
    env.sb.fault_clr_pend[d] = 1'b1;
    env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1, 4'hF, env.regs.pd_ns(d));
    settle("OFF after the fault clear");
    env.sec.irqm.event_inst(IRQ_FCLR_DONE, d);
    env.check_status();
    both_lines("FCLR_DONE", 1'b1, 1'b0, 1'b0);
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF, 4'hF, 1'b1);
    // DVFS: domain 0 to point 1 and back; the done event of each change
    env.wr(env.regs.dvfs_addr(0, DVFS_REQ), 32'd1, 4'hF, env.regs.dvfs_ns(0));
    wait_dvfs(1);
    env.sec.irqm.event_inst(IRQ_DVFS, 0);
    both_lines("DVFS", 1'b0, 1'b0, 1'b1);
    env.wr(env.regs.dvfs_addr(0, DVFS_REQ), 32'd0, 4'hF, env.regs.dvfs_ns(0));
    wait_dvfs(0);
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF, 4'hF, 1'b1);
    // Secure-only sources: DEP_ERR, INRUSH_CFG, SEC_VIOL
    dep(0, 32'h1, err);
    check(err, "a self dependency was not refused");
    env.wr(REG_INRUSH_BUDGET, 32'h1);
    env.wr(env.regs.pd_addr(0, PD_WEIGHT), 32'h0202);
    req(0, 3);
    settle("ON with a weight above the budget");
    env.sec.irqm.event_inst(IRQ_INRUSH_CFG, 0);
    env.rd(REG_ACK_TIMEOUT, 1'b1);
    both_lines("DEP_ERR, INRUSH_CFG, SEC_VIOL", 1'b1, 1'b1, 1'b1);
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF, 4'hF, 1'b1);
    irq_regs();
    lines("after a non-secure clear of every bit");
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    irq_regs();
    lines("after a secure clear of every bit");
    env.wr(REG_INRUSH_BUDGET, 32'h3FF);
    env.wr(env.regs.pd_addr(0, PD_WEIGHT), 32'h0101);
    req(0, 0);
    settle("end");
    env.check_status();
  endtask

  // Waits until DVFS domain 0 is settled at point i (frequency and voltage point, not busy).
  task wait_dvfs(int unsigned i);
    logic        [31:0] v;
    int unsigned        n;
    n = 0;
    phase($sformatf("DVFS domain 0 settled at point %0d", i), acc_cycles(200) + 200 * 50);
    do begin
      env.wait_cycles(50);
      env.read(env.regs.dvfs_addr(0, DVFS_STATUS), v, 1'b0);
      n++;
    end while (!(v[3:0] == i && v[7:4] == i && !v[16]) && n < 200);
    check(v[3:0] == i && v[7:4] == i && !v[16], $sformatf("DVFS domain 0 not at point %0d", i));
    env.wait_cycles(5);
  endtask
endclass
