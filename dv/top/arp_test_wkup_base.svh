// Base of the wake-up timer and debug power request tests (specification: wake-up timer, debug
// power requests, registers of ranges 10 and 11): the ranges' offsets typed in from those
// sections, comparator programming, timestamp reads, the timestamp jump of the test bench, debug
// requests driven at the pins asynchronously to aon_clk, waits on the models, and the end-of-test
// checks. The wake-up timer and debug models (arp_ref_wkup, arp_ref_dbg) check every cycle;
// expected cycles in these tests come from the timer model's timestamp, the section's timing and
// the test's own stimulus.
class arp_test_wkup_base extends arp_test_dyn_base;
  localparam logic [15:0] WkBase = 16'h4800;
  localparam logic [15:0] DbgBase = 16'h4C00;
  localparam logic [15:0] RegIrqEn = 16'h0014;
  localparam logic [9:0] WkTsLo = 10'h000;
  localparam logic [9:0] WkTsHi = 10'h004;
  localparam logic [9:0] WkTsNsLo = 10'h008;
  localparam logic [9:0] WkTsNsHi = 10'h00C;
  localparam logic [4:0] WkCtrl = 5'h00;
  localparam logic [4:0] WkValLo = 5'h04;
  localparam logic [4:0] WkValHi = 5'h08;
  localparam logic [4:0] WkIval = 5'h0C;
  localparam logic [4:0] WkMask = 5'h10;
  localparam logic [4:0] WkEvt = 5'h14;
  localparam logic [9:0] DbgReq = 10'h000;
  localparam logic [9:0] DbgAck = 10'h004;
  localparam logic [9:0] DbgEvt = 10'h008;
  localparam int unsigned IrqWkup = 21;
  localparam int unsigned IrqDbg = 22;
  localparam int unsigned IrqPll = 6;
  localparam int unsigned NC = NUM_WKUP_CMP;
  // The section's timing: a value written ahead of time matches (wkup_match_o) in t_V + 2; a
  // value in the past, written by a strobe in cycle w, in w + 2
  localparam int unsigned MatchLag = 2;

  arp_ref_wkup wk;
  arp_ref_dbg  dbg;
  bit          ns_used;  // the non-secure bank's IRQ_EN was written

  function new(arp_env env, string name);
    super.new(env, name);
    wk      = env.model.wk;
    dbg     = env.model.dbg;
    ns_used = 1'b0;
  endfunction

  // The common set-up, and the WKUP and DBG pending bits left to the models' line check: the
  // interrupt model of the security split does not predict them (unknown in IRQ_RAW reads)
  task wkdv_setup();
    setup_default();
    unpredict_irq();
  endtask

  function void unpredict_irq();
    env.sec.irqm.set_active(IrqWkup, 1'b1);
    env.sec.irqm.set_active(IrqDbg, 1'b1);
    for (int i = 0; i < NUM_PD; i++) begin
      env.sec.irqm.pend[IrqWkup][i] = arp_sec_irq::P_X;
      env.sec.irqm.pend[IrqDbg][i]  = arp_sec_irq::P_X;
    end
  endfunction

  // ---- Timer registers ----------------------------------------------------------------------
  function logic [15:0] cmp_addr(int unsigned j, logic [4:0] ro);
    return arp_ref_wkup::addr(j, ro);
  endfunction

  task wk_wr(int unsigned j, logic [4:0] ro, logic [31:0] v, bit nonsec = 1'b0);
    env.wr(cmp_addr(j, ro), v, 4'hF, nonsec);
  endtask

  // A read of the timer range, compared by the timer model with the value of its read strobe and
  // by the register model with its prediction at the read's execute cycle (either failing fails
  // the test, so the two models must agree)
  task wk_read(logic [15:0] a, output logic [31:0] v, input bit nonsec = 1'b0);
    env.read(a, v, 1'b1, nonsec);
  endtask

  // Programs comparator j (disabled first: the section's advice for a value of two words) and
  // enables it.
  task program_cmp(int unsigned j, logic [63:0] v, bit periodic, logic [31:0] ival,
                   logic [31:0] mask, bit nonsec = 1'b0);
    wk_wr(j, WkCtrl, 32'h0, nonsec);
    wk_wr(j, WkValLo, v[31:0], nonsec);
    wk_wr(j, WkValHi, v[63:32], nonsec);
    wk_wr(j, WkIval, ival, nonsec);
    wk_wr(j, WkMask, mask, nonsec);
    wk_wr(j, WkCtrl, {30'd0, periodic, 1'b1}, nonsec);
  endtask

  // Reads a timestamp pair (LO then HI) of the world given, compared by the model at the port and
  // at APB; returns the 64-bit value
  task read_ts(bit ns_pair, output logic [63:0] ts, input bit nonsec = 1'b0);
    logic [31:0] lo;
    logic [31:0] hi;
    wk_read(WkBase + (ns_pair ? WkTsNsLo : WkTsLo), lo, nonsec);
    wk_read(WkBase + (ns_pair ? WkTsNsHi : WkTsHi), hi, nonsec);
    ts = {hi, lo};
  endtask

  // Waits until comparator j has matched n times in all (the model's count, which is compared
  // with the design's pulses every cycle)
  task wait_matches(int unsigned j, int unsigned n, int unsigned timeout, string what);
    `ARP_WAIT_UNTIL(wk.n_match[j] >= n, timeout, $sformatf("%s: %0d matches of comparator %0d",
                                                           what, n, j))
  endtask

  // The timestamp jump of the test bench: the counter continues from v
  task jump(logic [63:0] v);
    env.pmu_vif.wk_jump_to  = v;
    env.pmu_vif.wk_jump_req = 1'b1;
    env.wait_cycles(3);
    env.pmu_vif.wk_jump_req = 1'b0;
    env.wait_cycles(1);
    check(wk.T >= v && wk.T < v + 8, $sformatf(
          "timestamp jump to 0x%016h: the model is at 0x%016h (test bench error)", v, wk.T));
  endtask

  // Interrupt enables: only the given sources in the secure bank, and in the non-secure bank with
  // ns (a non-secure access: the interrupt model of the security split predicts IRQ_RAW from
  // then on, and some sources are left unknown to it); the models' line check on
  task irq_only(logic [31:0] bits, bit ns = 1'b0);
    env.wr(RegIrqEn, bits);
    if (ns) begin
      env.wr(RegIrqEn, bits, 4'hF, 1'b1);
      // Not predicted in the banks' IRQ_RAW from then on: the wake events of the timer's wake
      // pulses, and the PLL events of the bring-up (the security split's interrupt model keeps
      // no PLL pending bits of its own)
      env.sec.irqm.set_active(IrqWake, 1'b1);
      env.sec.irqm.set_active(IrqPll, 1'b1);
      for (int i = 0; i < NUM_PD; i++) env.sec.irqm.pend[IrqWake][i] = arp_sec_irq::P_X;
      for (int i = 0; i < NUM_PLL; i++) env.sec.irqm.pend[IrqPll][i] = arp_sec_irq::P_X;
    end
    ns_used = ns_used || ns;
    env.wait_cycles(20);
    wk.en_s    = bits;
    wk.en_ns   = ns_used ? bits : 32'h0;
    wk.irq_chk = 1'b1;
  endtask

  // Clears the WKUP and DBG pending bits of the banks in use (the line check is off around the
  // writes)
  task irq_clear();
    wk.irq_chk = 1'b0;
    env.wr(RegIrqRaw, (32'd1 << IrqWkup) | (32'd1 << IrqDbg));
    if (ns_used) env.wr(RegIrqRaw, (32'd1 << IrqWkup) | (32'd1 << IrqDbg), 4'hF, 1'b1);
    env.rd(16'h0000);
    env.wait_cycles(4);
    wk.irq_cleared(1'b1, ns_used);
    wk.irq_chk = 1'b1;
  endtask

  // ---- Debug requests -----------------------------------------------------------------------
  // Sets the request pin of d to v at a random point of an aon_clk cycle (asynchronous)
  task dbg_set(int unsigned d, bit v);
    #($urandom_range(1, AON_PERIOD_PS - 1) * 1ps);
    env.pmu_vif.dbg_req[d] = v;
    env.wait_cycles(1);
  endtask

  // Waits until the acknowledge of d is at level v (checked against the model every cycle)
  task wait_ack(int unsigned d, bit v, int unsigned timeout, string what);
    `ARP_WAIT_UNTIL(env.pmu_vif.dbg_ack[d] === v, timeout, $sformatf("%s: dbg_pwrup_ack_o[%0d] %s",
                                                                     what, d, v ? "high" : "low"))
  endtask

  // A read of the debug range, compared by the debug model with the value of its read strobe and
  // by the register model with its prediction at the read's execute cycle
  task dbg_read(logic [9:0] off, output logic [31:0] v, input bit nonsec = 1'b0);
    env.read(DbgBase + off, v, 1'b1, nonsec);
  endtask

  // A software request of d for mode m, noted for the cover point of a request under the hold
  task sw_req(int unsigned d, int m);
    dbg.note_sw_req(d, m);
    req(d, m);
  endtask

  // ---- End of test ----------------------------------------------------------------------------
  // Both models' counts; the event pulses of the debug range against their causes
  task wkdv_finish();
    dbg.final_check();
    $display("WKUP %s: %0d cycles compared, matches per comparator:%s", name, wk.n_checked,
             match_text());
    $display("DBG %s: acknowledge rises per domain:%s", name, ack_text());
    $display("REGISTER MODEL %s: %s", name, env.regs.live_text());
  endtask

  function string match_text();
    string s;
    s = "";
    for (int j = 0; j < NC; j++) s = {s, $sformatf(" %0d", wk.n_match[j])};
    return s;
  endfunction

  function string ack_text();
    string s;
    s = "";
    for (int d = 0; d < NUM_PD; d++) s = {s, $sformatf(" %0d", dbg.n_ack_rise[d])};
    return s;
  endfunction
endclass
