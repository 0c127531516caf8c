// Acknowledge timeout test: a withheld switch segment acknowledge (logic and RAM chains) puts the
// domain in FAULT within the programmed timeout: isolation held, outputs held, PD_STATUS fault
// step and code, PD_FAULT and the FAULT interrupt; PD_FAULT_CLR drives it to OFF; then ON works.
class arp_test_timeout extends arp_test_base;
  localparam int unsigned TIMEOUT = 200;

  function new(arp_env env);
    super.new(env, "timeout");
  endfunction

  task one_fault(int unsigned d, bit ram, int unsigned seg);
    logic        [           31:0] v;
    int unsigned                   n;
    logic        [NUM_LGC_SEG-1:0] held_lgc;
    logic        [NUM_RAM_SEG-1:0] held_ram;
    logic        [    NUM_RST-1:0] held_rst;
    if (ram) env.drv.rseg[d][seg].withhold_on = 1'b1;
    else env.drv.lseg[d][seg].withhold_on = 1'b1;
    env.sb.fault_expect[d] = 1'b1;
    req(d, 3);
    // The fault must come within the timeout after the segment is enabled (plus the steps before)
    n = 0;
    do begin
      env.wait_cycles(20);
      env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
      n += 20;
    end while (!v[5] && n < 20 * TIMEOUT);
    check(
        v[5], $sformatf(
        "PD%0d: no FAULT after a withheld %s segment %0d acknowledge", d, ram ? "RAM" : "logic", seg
        ));
    env.model.enter_fault(d, ram ? 7 : 1, ram ? 2 : 1);
    env.wait_cycles(10);
    env.check_status();
    check(env.pmu_vif.irq === 1'b1, $sformatf("PD%0d: irq_o low in FAULT", d));
    check(env.pmu_vif.iso_en[d] === 1'b1, $sformatf("PD%0d: isolation not held in FAULT", d));
    // Outputs hold while in FAULT
    held_lgc = env.pmu_vif.lgc_seg_en[d];
    held_ram = env.pmu_vif.ram_seg_en[d];
    held_rst = env.pmu_vif.rst_n;
    env.wait_cycles(3 * TIMEOUT);
    check(
        env.pmu_vif.lgc_seg_en[d] === held_lgc && env.pmu_vif.ram_seg_en[d] === held_ram &&
          env.pmu_vif.iso_en[d] === 1'b1 && env.pmu_vif.rst_n === held_rst,
        $sformatf("PD%0d: outputs changed in FAULT", d));
    env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
    check(v[5], $sformatf("PD%0d: FAULT cleared without software", d));
    // Software clear: the domain goes OFF
    env.sb.fault_clr_pend[d] = 1'b1;
    env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1);
    settle($sformatf("PD%0d OFF after the fault clear", d));
    env.check_status();
    env.wr(REG_PD_FAULT, 32'hFFFF_FFFF);
    env.wr(REG_PD_DONE, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, IRQ_ALL);
    // The switch answers again: ON works, then OFF
    if (ram) env.drv.rseg[d][seg].withhold_on = 1'b0;
    else env.drv.lseg[d][seg].withhold_on = 1'b0;
    req(d, 3);
    settle($sformatf("PD%0d ON after the fault", d));
    env.check_status();
    req(d, 0);
    settle($sformatf("PD%0d OFF", d));
  endtask

  task body();
    setup_default();
    env.wr(REG_ACK_TIMEOUT, 32'(TIMEOUT));
    env.wr(REG_IRQ_EN, 32'h0000_0004);  // FAULT interrupt enabled
    one_fault(0, 1'b0, 0);
    one_fault(NUM_PD - 1, 1'b0, NUM_LGC_SEG - 1);
    one_fault(1, 1'b1, NUM_RAM_SEG - 1);
    env.rd(REG_ACK_TIMEOUT);
  endtask
endclass
