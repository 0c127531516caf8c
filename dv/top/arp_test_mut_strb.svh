// Byte-enable test: every read/write register whose writes have no side effect on the power,
// clock or reset path (the global inrush, timeout and prescale registers, per domain the slot
// types, wake mask, weights and step delays, and the PLL, DVFS and thermal configuration
// registers) is read first (its reset value: the set-up writes none of them), then takes writes
// under each single byte lane and under mixed lane patterns, each followed by a read; the
// environment checks every read against the register model: the specification's reset values
// and its RW rule "byte enables honoured", so a lane whose PSTRB bit is low keeps its old value.
// Every register is written back to its value before the test, and a domain then goes ON and OFF.
class arp_test_mut_strb extends arp_test_base;
  function new(arp_env env);
    super.new(env, "mut_strb");
  endfunction

  // Registers of the test, in the order they are exercised
  function void targets(ref logic [15:0] a[$]);
    a = {REG_INRUSH_BUDGET, REG_INRUSH_AGE, REG_ACK_TIMEOUT, REG_DLY_PRESCALE};
    if (env.regs.has_devch_to) a.push_back(REG_DEVCH_TIMEOUT);
    for (int d = 0; d < NUM_PD; d++) begin
      a.push_back(env.regs.pd_addr(d, PD_SLOT));
      a.push_back(env.regs.pd_addr(d, PD_WAKE_MASK));
      a.push_back(env.regs.pd_addr(d, PD_WEIGHT));
      a.push_back(env.regs.pd_addr(d, PD_DLY0));
      a.push_back(env.regs.pd_addr(d, PD_DLY3));
    end
    if (env.regs.has_pll) a.push_back(env.regs.pll_glb_addr(PLL_TIMING));
    if (env.regs.has_dvfs) begin
      for (int k = 0; k < NUM_DVFS; k++) begin
        a.push_back(env.regs.dvfs_addr(k, DVFS_TIMING));
        for (int i = 0; i < NUM_OPP; i++) a.push_back(env.regs.opp_addr(k, i));
      end
    end
    if (env.regs.has_thermal) begin
      a.push_back(env.regs.th_addr(TH_PERIOD));
      a.push_back(env.regs.th_addr(TH_EMG_MASK));
      a.push_back(env.regs.th_addr(TH_EMG_TIMING));
      a.push_back(env.regs.th_addr(TH_MAP));
      a.push_back(env.regs.th_addr(TH_CAP));
      for (int s = 0; s < NUM_SENSOR; s++) begin
        a.push_back(env.regs.ts_addr(s, TS_THR));
        a.push_back(env.regs.ts_addr(s, TS_CRIT));
        a.push_back(env.regs.ts_addr(s, TS_HYST));
      end
    end
  endfunction

  task body();
    logic        [15:0] a    [$];
    logic        [31:0] keep [$];
    logic        [ 3:0] lanes[$];
    logic        [31:0] v;
    int unsigned        n;
    setup_default();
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
    $display("STRB: %0d registers, %0d partial writes read back", a.size(), n);
    // The configuration is back: a domain still goes ON and OFF
    req(0, 3);
    settle("domain 0 ON after the byte-lane writes");
    req(0, 0);
    settle("domain 0 OFF after the byte-lane writes");
    env.check_status();
  endtask
endclass
