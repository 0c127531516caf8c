// Fault clear after the device exit (the specification's sequences section, FAULT, and the
// policy unit's errors): a domain going ON whose clock device never answers the clock Q-Channel
// exit enters FAULT by the clocks' RUN timeout (STEP_ISO, FLT_CLK) after its devices have
// exited. The software clear must then quiesce the devices first: every present device slot is
// entered to OFF (Q-Channel QREQn low and accepted, P-Channel PSTATE OFF accepted) before any
// clock of the domain is asked to stop and before any switch segment is turned off. Second case:
// a device denies that entry: the clear is refused (still FAULT, nothing switched, the devices
// backed out and running, last result DENIED and the deny event); a second clear, accepted, goes
// to OFF. In these two cases the clock device answers again before each clear. Third case: it
// still does not answer at the clear, so after the device entry the clocks cannot stop: the
// clear is abandoned after the acknowledge timeout (still FAULT, reported at STEP_LGC_OFF with
// FLT_CLK, nothing switched, devices still quiesced), and stays so once the clock device
// answers, until a second clear goes to OFF. Then ON and OFF work.
class arp_test_faultexit extends arp_test_base;
  localparam int unsigned TIMEOUT = 300;

  int unsigned d;
  int unsigned clk0;
  int unsigned n_bad;  // switch-off or clock stop with a device not quiesced
  int unsigned n_entry[NUM_SLOT];  // entry requests per slot since the clear was written
  bit watching;

  function new(arp_env env);
    super.new(env, "faultexit");
  endfunction

  // Every cycle while watching: at a segment enable falling or a clock QREQn of the domain
  // falling, every present device slot must be quiesced; entry requests are counted.
  task watch();
    forever begin
      @(posedge env.pmu_vif.aon_clk);
      if (!watching) continue;
      for (int s = 0; s < NUM_SLOT; s++) if (env.mon.slot_entry_ev(d, s)) n_entry[s]++;
      if (((env.mon.p_lgc_en[d] & ~env.mon.c_lgc_en[d]) != 0 ||
           (env.mon.p_ram_en[d] & ~env.mon.c_ram_en[d]) != 0) && !env.mon.dev_quiesced(
              d
          )) begin
        n_bad++;
        check(1'b0, $sformatf("PD%0d: switch segment turned off with a device not quiesced", d));
      end
      foreach (env.mon.dom_clks[d][i]) begin
        int unsigned c;
        c = env.mon.dom_clks[d][i];
        if (env.mon.p_cqreqn[c] && !env.mon.c_cqreqn[c] && !env.mon.dev_quiesced(d)) begin
          n_bad++;
          check(1'b0, $sformatf("PD%0d: clock %0d stop requested with a device not quiesced", d, c
                ));
        end
      end
    end
  endtask

  function bit devs_exited();
    for (int s = 0; s < NUM_SLOT; s++) if (!env.mon.slot_exited(d, s)) return 1'b0;
    return 1'b1;
  endfunction

  task wait_fault();
    logic        [31:0] v;
    int unsigned        n;
    n = 0;
    do begin
      env.wait_cycles(20);
      env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
      n += 20;
    end while (!v[PD_ST_FAULT] && n < 20 * TIMEOUT);
    check(v[PD_ST_FAULT], $sformatf("PD%0d: no FAULT with the clock device not answering", d));
  endtask

  // kind 0: plain clear; 1: the entry is denied first; 2: the clocks do not stop in the first clear
  task one_case(int kind);
    logic        [31:0] v;
    int unsigned        sd;
    bit                 deny;
    deny                    = (kind == 1);
    // The FAULT: the clocks' RUN times out after the devices exited
    env.drv.cdev[clk0].hold = 1'b1;
    env.sb.fault_expect[d]  = 1'b1;
    req(d, 3);
    wait_fault();
    check(devs_exited(), $sformatf(
          "PD%0d: devices not exited at the RUN timeout (the case is not provoked)", d));
    env.model.enter_fault(d, int'(arp_pkg::STEP_ISO), int'(arp_pkg::FLT_CLK));
    env.check_status();
    // The clock device answers again (not in the third case); then the clear
    if (kind != 2) env.drv.cdev[clk0].hold = 1'b0;
    env.wait_cycles(40);
    sd = 0;
    if (deny) env.drv.qdev[d][sd].force_next = 1;
    for (int s = 0; s < NUM_SLOT; s++) n_entry[s] = 0;
    watching = 1'b1;
    if (deny) begin
      env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1);
      env.wait_cycles(300);
      env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
      check(v[PD_ST_FAULT], $sformatf("PD%0d: FAULT left after a clear whose entry was denied", d));
      check(
          env.mon.c_tup[d] == 4'b0101 && env.mon.segs_on(d), $sformatf(
          "PD%0d: switched after a clear whose entry was denied (controls %b)", d, env.mon.c_tup[d]
          ));
      check(devs_exited(), $sformatf(
            "PD%0d: devices not backed out after a clear whose entry was denied", d));
      check(env.drv.qdev[d][sd].n_deny > 0, $sformatf(
            "PD%0d: slot %0d did not deny (the case is not provoked)", d, sd));
      env.model.fault_clear_refused(d);
      env.check_status();
      for (int s = 0; s < NUM_SLOT; s++) n_entry[s] = 0;
    end
    if (kind == 2) begin
      env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1);
      env.wait_cycles(TIMEOUT + 200);
      env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
      check(v[PD_ST_FAULT], $sformatf("PD%0d: FAULT left by a clear whose clocks did not stop", d));
      check(
          env.mon.c_tup[d] == 4'b0101 && env.mon.segs_on(d), $sformatf(
          "PD%0d: switched by a clear whose clocks did not stop (controls %b)", d, env.mon.c_tup[d]
          ));
      check(env.mon.dev_quiesced(d), $sformatf(
            "PD%0d: devices not quiesced after an abandoned clear", d));
      env.model.fault_report(d, int'(arp_pkg::STEP_LGC_OFF), int'(arp_pkg::FLT_CLK));
      env.check_status();
      // The clock device answers now: the domain still waits for a new clear
      env.drv.cdev[clk0].hold = 1'b0;
      env.wait_cycles(200);
      env.read(env.regs.pd_addr(d, PD_STATUS), v, 1'b0);
      check(v[PD_ST_FAULT], $sformatf("PD%0d: FAULT left without a new clear", d));
      check(env.mon.c_tup[d] == 4'b0101 && env.mon.segs_on(d), $sformatf(
            "PD%0d: switched without a new clear (controls %b)", d, env.mon.c_tup[d]));
    end
    env.sb.fault_clr_pend[d] = 1'b1;
    env.wr(env.regs.pd_addr(d, PD_FAULT_CLR), 32'h1);
    settle($sformatf("PD%0d OFF after the fault clear", d));
    watching = 1'b0;
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (env.mon.slot_type(d, s) inside {2'd1, 2'd2}) begin
        check(n_entry[s] > 0, $sformatf(
              "PD%0d: no device entry at slot %0d in the fault clear after the exit", d, s));
      end
    end
    env.check_status();
    env.wr(REG_PD_FAULT, 32'hFFFF_FFFF);
    env.wr(REG_PD_DENY, 32'hFFFF_FFFF);
    env.wr(REG_PD_DONE, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, IRQ_ALL);
    // The domain works again
    req(d, 3);
    settle($sformatf("PD%0d ON after the fault", d));
    req(d, 0);
    settle($sformatf("PD%0d OFF", d));
    env.check_status();
  endtask

  task body();
    logic [31:0] slots;
    setup_default();
    d     = NUM_PD - 1;
    clk0  = env.mon.dom_clks[d][0];
    // Q-Channel and P-Channel slots alternating
    slots = '0;
    for (int s = 0; s < NUM_SLOT; s++) slots[2*s+:2] = (s % 2 == 0) ? 2'd2 : 2'd1;
    env.wr(env.regs.pd_addr(d, PD_SLOT), slots);
    env.wr(REG_ACK_TIMEOUT, 32'(TIMEOUT));
    env.wr(REG_IRQ_EN, 32'h0000_0006);
    watching = 1'b0;
    n_bad    = 0;
    fork
      watch();
    join_none
    one_case(0);
    one_case(1);
    one_case(2);
    disable fork;
    $display("%s: %0d switch-offs or clock stops with a device not quiesced", name, n_bad);
  endtask
endclass
