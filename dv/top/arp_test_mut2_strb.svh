// Byte-enable test of the attribute and system table registers (specification: register section,
// RW rule "byte enables honoured"; security range SEC_PD_NS, SEC_DVFS_NS, SEC_PLL_NS and
// SEC_WKUP_NS; system state range, each row's SYS_ROW_MASK, SYS_ROW_CFG, SYS_ROW_OPP and
// SYS_ROW_MODE0/1). Each register is read first (its reset value: the set-up writes none of
// them), then takes a write of every lane and writes under each single byte lane and under mixed
// lane patterns, each followed by a read; the environment checks every read against the register
// model, which holds the specification's reset values, field masks and the row index rule (a
// wake row at or above NUM_SYS_ROW keeps its old value). The registers are written in turn, so
// the other attribute registers hold values of their own while one takes partial writes. Every
// register is written back to its value before the test, then both interrupt lines are checked
// against their banks and a domain goes ON and OFF.
class arp_test_mut2_strb extends arp_test_base;
  function new(arp_env env);
    super.new(env, "mut2_strb");
  endfunction

  // Registers of the test, in the order they are exercised
  function void targets(ref logic [15:0] a[$]);
    a = {sec_reg(SEC_PD_NS), sec_reg(SEC_DVFS_NS), sec_reg(SEC_PLL_NS)};
    if (NUM_WKUP_CMP > 0) a.push_back(sec_reg(SEC_WKUP_NS));
    for (int r = 0; r < NUM_SYS_ROW; r++) begin
      a.push_back(sys_row_reg(r, SYS_ROW_MASK));
      a.push_back(sys_row_reg(r, SYS_ROW_CFG));
      a.push_back(sys_row_reg(r, SYS_ROW_OPP));
      a.push_back(sys_row_reg(r, SYS_ROW_MODE0));
      if (NUM_PD > 16) a.push_back(sys_row_reg(r, SYS_ROW_MODE1));
    end
  endfunction

  task body();
    logic        [15:0] a    [$];
    logic        [31:0] keep [$];
    logic        [ 3:0] lanes[$];
    logic        [31:0] v;
    int unsigned        n;
    setup_default();
    // Each PLL's lock at the bring-up leaves the PLL source pending in the bank of the PLL's
    // attribute (register section: interrupt sources, PLL): the attribute writes move it
    if (!skip_pll_bringup) for (int p = 0; p < NUM_PLL; p++) env.sec.irqm.event_inst(IRQ_PLL, p);
    targets(a);
    lanes = {4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0101, 4'b1010, 4'b0110, 4'b1001, 4'b1110};
    n     = 0;
    foreach (a[i]) begin
      env.rd(a[i]);
      keep.push_back(env.regs.get_rw(a[i]));
      // A known start value in every lane, then each lane pattern with data that differs from
      // the stored value in every bit: only the enabled lanes may change
      env.wr(a[i], 32'h5AA5_C33C);
      env.rd(a[i]);
      foreach (lanes[j]) begin
        v = ~env.regs.get_rw(a[i]);
        env.wr(a[i], v, lanes[j]);
        env.rd(a[i]);
        n++;
      end
    end
    foreach (a[i]) env.wr(a[i], keep[i]);
    foreach (a[i]) env.rd(a[i]);
    $display("MUT2 STRB: %0d registers, %0d partial writes read back", a.size(), n);
    // Both banks and both lines against the interrupt model
    for (int w = 0; w < 2; w++) begin
      env.rd(REG_IRQ_RAW, w[0]);
      env.rd(REG_IRQ_EN, w[0]);
      env.rd(REG_IRQ_STATUS, w[0]);
    end
    env.wait_cycles(4);
    n_local_errors += env.sec.check_lines("after the byte-lane writes");
    // The configuration is back: a domain still goes ON and OFF
    req(0, 3);
    settle("domain 0 ON after the byte-lane writes");
    req(0, 0);
    settle("domain 0 OFF after the byte-lane writes");
    env.check_status();
  endtask
endclass
