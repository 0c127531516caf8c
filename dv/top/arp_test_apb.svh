// APB4 test: back-to-back PD_REQ writes (no idle cycle between transfers) to domains whose
// queues have room complete with PREADY high in the first access cycle (any wait state fails);
// back-to-back posted configuration writes likewise; decode errors (unmapped address, write to a
// read-only register, partial PSTRB on a command or checked register, PD_REQ mode 4 to 7, a wrong
// SYS_RST key) answer PSLVERR with no wait state and have no effect.
class arp_test_apb extends arp_test_base;
  function new(arp_env env);
    super.new(env, "apb");
  endfunction

  // Back-to-back burst of posted writes; checks zero wait states and no idle cycle between.
  task burst(logic [15:0] addr[$], logic [31:0] data[$], string what);
    arp_apb_txn t;
    longint     t_prev;
    int         max_w;
    max_w  = 0;
    t_prev = -1;
    foreach (addr[i]) begin
      env.write(addr[i], data[i], 4'hF, 0, t);
      if (t.waits > max_w) max_w = t.waits;
      check(t.waits == 0, $sformatf(
            "%s: write %0d to 0x%04h took %0d wait states", what, i, addr[i], t.waits));
      if (t_prev >= 0) begin
        check(t.t_done - t_prev == 2, $sformatf(
              {
                "%s: write %0d completed %0d apb_clk cycles after the previous one ",
                "(not back to back)"
              },
              what,
              i,
              t.t_done - t_prev
              ));
      end
      t_prev = t.t_done;
    end
    $display("APB %s: %0d back-to-back posted writes, largest wait state count %0d", what,
             addr.size(), max_w);
  endtask

  task expect_err(bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strb, string what);
    arp_apb_txn        t;
    logic       [31:0] v;
    if (write) begin
      env.write(addr, data, strb, 1, t);
      check(t.exp_err, $sformatf("%s: model does not expect an error (test error)", what));
      check(t.waits == 0, $sformatf("%s: decode error took %0d wait states", what, t.waits));
    end else begin
      env.read(addr, v);
    end
  endtask

  task body();
    logic [15:0] a      [$];
    logic [31:0] v      [$];
    int          rounds;
    setup_default();
    // Posted configuration writes, back to back
    for (int d = 0; d < NUM_PD; d++) begin
      a.push_back(env.regs.pd_addr(d, PD_WEIGHT));
      v.push_back(32'h0000_0202);
      a.push_back(env.regs.pd_addr(d, PD_DLY0));
      v.push_back(32'h0000_0000);
    end
    burst(a, v, "configuration");
    // Policy requests: every domain gets up to QDEPTH requests, each domain's queue has room
    rounds = (QDEPTH < 3) ? QDEPTH : 3;
    a.delete();
    v.delete();
    for (int r = 0; r < rounds; r++) begin
      for (int d = 0; d < NUM_PD; d++) begin
        a.push_back(env.regs.pd_addr(d, PD_REQ));
        v.push_back(((rounds - 1 - r) % 2 == 0) ? 32'd3 : 32'd0);
      end
    end
    burst(a, v, "PD_REQ");
    settle("after the PD_REQ burst");
    env.check_status();
    // Decode errors: unmapped addresses (holes of the map, indices past the configured counts,
    // and the register groups the specification reserves until their unit is built)
    a.delete();
    a = {16'h000C, 16'h0034, 16'h006C, 16'h00FC, 16'h0100, 16'h0700, 16'h2C00, 16'h3000, 16'hFFFC};
    // The bases of the ranges of the next release that are not served yet; and only what the
    // register model decodes as unmapped (a range served in this release is no hole)
    if (!env.regs.has_gov) a.push_back(GOV_BASE);
    if (!env.regs.has_cluster) a.push_back(CLUSTER_BASE);
    if (!env.regs.has_energy) begin
      a.push_back(ENERGY_BASE);
      a.push_back(ENERGY2_BASE);
    end
    begin
      logic [15:0] holes[$];
      foreach (a[i]) if (!env.regs.mapped(a[i])) holes.push_back(a[i]);
      a = holes;
    end
    if (!env.regs.has_devch_to) begin
      a.push_back(REG_DEVCH_TIMEOUT);
      a.push_back(REG_PD_DEVCH_TO);
      a.push_back(env.regs.pd_addr(0, PD_TO_SLOT));
    end
    if (!env.regs.has_pll) a.push_back(PLL_BASE);
    if (!env.regs.has_dvfs) a.push_back(DVFS_BASE);
    if (!env.regs.has_thermal) a.push_back(THERMAL_BASE);
    a.push_back(env.regs.pd_addr(0, 6'h34));
    a.push_back(env.regs.pd_addr(NUM_PD - 1, 6'h3C));
    if (NUM_PD < 32) a.push_back(env.regs.pd_addr(NUM_PD, PD_REQ));
    if (NUM_CLK < 64) a.push_back(env.regs.clk_addr(NUM_CLK, CLK_CFG));
    if (NUM_RST < 32) a.push_back(env.regs.rst_addr(NUM_RST));
    foreach (a[i]) begin
      expect_err(1'b1, a[i], 32'hFFFF_FFFF, 4'hF, $sformatf("unmapped write 0x%04h", a[i]));
      expect_err(1'b0, a[i], 0, 4'hF, $sformatf("unmapped read 0x%04h", a[i]));
    end
    // Writes to read-only registers
    a = {
      REG_ID,
      REG_CONFIG0,
      REG_CONFIG1,
      REG_IRQ_STATUS,
      REG_WAKE_IN,
      REG_INRUSH_STATUS,
      REG_DEP_STATUS,
      REG_RST_REASON,
      REG_RST_STATUS
    };
    a.push_back(env.regs.pd_addr(0, PD_STATUS));
    a.push_back(env.regs.pd_addr(NUM_PD - 1, PD_STATUS));
    a.push_back(env.regs.clk_addr(0, CLK_STATUS));
    a.push_back(env.regs.clk_addr(NUM_CLK - 1, CLK_STATUS));
    foreach (a[i]) expect_err(1'b1, a[i], 32'h5A5A_A5A5, 4'hF, $sformatf("RO write 0x%04h", a[i]));
    // Partial PSTRB on command and checked registers; PD_REQ modes 4 to 7; wrong key
    for (int d = 0; d < NUM_PD; d += (NUM_PD > 4 ? 5 : 1)) begin
      expect_err(1'b1, env.regs.pd_addr(d, PD_REQ), 32'd0, 4'b0111, "PD_REQ PSTRB 0111");
      expect_err(1'b1, env.regs.pd_addr(d, PD_REQ), 32'd0, 4'b0001, "PD_REQ PSTRB 0001");
      expect_err(1'b1, env.regs.pd_addr(d, PD_REQ), 32'd0, 4'b1000, "PD_REQ PSTRB 1000");
      for (int m = 4; m < 8; m++) begin
        expect_err(1'b1, env.regs.pd_addr(d, PD_REQ), 32'(m), 4'hF, $sformatf("PD_REQ mode %0d", m
                   ));
      end
      expect_err(1'b1, env.regs.pd_addr(d, PD_FAULT_CLR), 32'd1, 4'b0001,
                 "PD_FAULT_CLR PSTRB 0001");
      expect_err(1'b1, env.regs.pd_addr(d, PD_DEP), 32'd0, 4'b0011, "PD_DEP PSTRB 0011");
    end
    expect_err(1'b1, REG_SYS_RST, 32'h5AFE_0002, 4'hF, "SYS_RST wrong key");
    expect_err(1'b1, REG_SYS_RST, SYS_RST_KEY, 4'b0111, "SYS_RST PSTRB 0111");
    // No effect: nothing moves, every register still reads as the model holds it
    env.wait_cycles(200);
    for (int d = 0; d < NUM_PD; d++) begin
      check(env.mon.rec[d] == null && env.mon.settled[d] == 3, $sformatf(
            "PD%0d changed after refused writes", d));
    end
    env.check_status();
    for (int d = 0; d < NUM_PD; d++) begin
      env.rd(env.regs.pd_addr(d, PD_DEP));
      env.rd(env.regs.pd_addr(d, PD_CTRL));
    end
    env.rd(REG_ID);
    env.rd(REG_CONFIG0);
    env.rd(REG_CONFIG1);
    env.rd(REG_RST_REASON);
    // Everything still works
    for (int d = 0; d < NUM_PD; d++) req(d, 0);
    settle("all OFF after the refused writes");
    env.check_status();
    $display("APB: reads and checked writes took up to %0d wait states", env.apb.max_wait_other);
  endtask
endclass
