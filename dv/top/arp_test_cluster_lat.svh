// Cluster wake latency target (the cluster unit section of the specification, "Wake latency
// target"): a member's wake with its cluster down deasserts the member's QREQn within 80 aon_clk
// cycles plus both domains' programmed step delays. Conditions as the specification gives them:
// the member in dynamic mode with the wake input in its wake mask, settled below ON; the cluster
// domain settled in the cluster's idle mode (CL_STATUS cluster down); its parents ON (it has
// none); no inrush contention (nothing else moves); every model answering at once; both domains'
// device channels in expander mode, slots at their reset types. Measured as the single-domain
// wake latency test measures its target: the wake input rises 1 ps after a rising edge of
// aon_clk, and the latency is the number of aon_clk rising edges up to and including the one at
// which the last QREQn of the member's Q-Channel devices rises, minus the delays programmed on
// the path. Every idle mode against every member low mode, each at the four phases of the wake
// edge against the reference clock; then at one phase an LGC_ON delay of 12 on the cluster
// domain and of 8 on the member, which the path waits for in full (the member starts only once
// the cluster domain is ON): the latency must grow by exactly their sum. The worst figure is
// printed; the test fails on a miss. Phone: cluster domain 22, member 23; Bring-up: 0 and 1.
class arp_test_cluster_lat extends arp_test_cluster_base;
  localparam int unsigned Limit = 80;
  localparam longint AlignPs = 20000;
  localparam longint AlignAt = 2500;

  int unsigned k;
  int unsigned cd;
  int unsigned m;
  int          worst;

  function new(arp_env env);
    super.new(env, "cluster_lat");
  endfunction

  // Waits until the cluster is down: member settled at low, the cluster domain at idle, and
  // CL_STATUS cluster down.
  task wait_down(int idle, int low, string what);
    wait_mode(m, low, {what, ": member down"}, 20000);
    wait_mode(cd, idle, {what, ": cluster domain down"}, 20000);
    env.wait_cycles(30);
    expect_status(k, StHold, {what, ": cluster down"}, 1, 1, 0);
  endtask

  // One wake at phase ph; returns the latency in cycles (-1: none).
  task measure(string what, int unsigned ph, int unsigned dly, int idle, int low, output int l);
    int hit;
    do
      @(posedge env.pmu_vif.aon_clk);
    while ((longint'($realtime / 1ps) % AlignPs) != AlignAt + 5000 * ph);
    #1ps;
    env.pmu_vif.wake[wake_of(m)] = 1'b1;
    l                            = -1;
    for (int n = 1; n <= 4000; n++) begin
      bit all;
      @(posedge env.pmu_vif.aon_clk);
      #1ps;
      all = 1'b1;
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (slot_type(m, s) == SlotQ && env.pmu_vif.dev_qreqn[m][s] !== 1'b1) all = 1'b0;
      end
      if (all) begin
        l = n;
        break;
      end
    end
    check(l > 0, $sformatf("%s: the member's QREQn not high 4000 cycles after the wake", what));
    $display("%s", $sformatf({"CLUSTER WAKE LATENCY %s %s, phase %0d: %0d aon_clk cycles from the ",
                              "wake pin to QREQn high, step delays %0d, figure %0d (limit %0d)"},
                               CFG_NAME, what, ph, l, dly, l - int'(dly), Limit));
    if (l - int'(dly) > worst) worst = l - int'(dly);
    check(l > 0 && l - int'(dly) <= int'(Limit), $sformatf(
          "%s: cluster wake latency %0d minus step delays %0d = %0d, above the limit %0d",
          what,
          l,
          dly,
          l - int'(dly),
          Limit
          ));
    wait_mode(m, ModeOn, {what, ": member ON"}, 20000);
    env.pmu_vif.wake[wake_of(m)] = 1'b0;
    wait_down(idle, low, {what, ": down again"});
  endtask

  task body();
    logic [31:0] mb;
    bit          q_any;
    setup_default();
    env.drv.set_dev_behaviour(0, 0, 0);
    env.drv.set_brg_behaviour(0, 0, 0);
    env.drv.set_clk_behaviour(0, 0, 0, 1'b0);
    env.drv.set_seg_behaviour(0, 0, 0, 0);
    all_inactive();
    env.wr(RegDlyPrescale, 32'h0);
    if (NUM_PD >= 24) begin
      k  = 3;
      cd = 22;
      m  = 23;
    end else begin
      k  = 0;
      cd = 0;
      m  = 1;
    end
    q_any = 1'b0;
    for (int s = 0; s < NUM_SLOT; s++) if (slot_type(m, s) == SlotQ) q_any = 1'b1;
    check(q_any, $sformatf("member %0d has no Q-Channel device at its reset slot types", m));
    worst = 0;
    cl_setup(k, cd, 32'h1 << m, ModeOff, 1, ModeOff, 8);
    for (int idle = ModeOff; idle <= ModeFullRet; idle++) begin
      for (int low = ModeOff; low <= ModeFullRet; low++) begin
        string w;
        w = $sformatf("cluster %s, member %s", arp_dom_record::mode_name(idle),
                      arp_dom_record::mode_name(low));
        cl_wr(k, ClCtrl, ctrl_word(1'b1, idle, cd));
        set_ctrl(m, 1'b1, low, 8);
        wait_down(idle, low, w);
        for (int unsigned ph = 0; ph < 4; ph++) begin
          int l;
          measure(w, ph, 0, idle, low, l);
        end
      end
    end
    // Step delays on the path: the cluster domain's LGC_ON, then the member's as well
    begin
      int la;
      int lb;
      int lc;
      cl_wr(k, ClCtrl, ctrl_word(1'b1, ModeOff, cd));
      set_ctrl(m, 1'b1, ModeOff, 8);
      wait_down(ModeOff, ModeOff, "delays");
      measure("no step delays", 0, 0, ModeOff, ModeOff, la);
      set_step_delay(cd, StepLgcOn, 12);
      measure("cluster domain LGC_ON 12", 0, 12, ModeOff, ModeOff, lb);
      check(lb == la + 12, $sformatf(
            "an LGC_ON delay of 12 on the cluster domain changed the latency by %0d", lb - la));
      set_step_delay(m, StepLgcOn, 8);
      measure("and member LGC_ON 8", 0, 20, ModeOff, ModeOff, lc);
      check(lc == la + 20, $sformatf(
            "LGC_ON delays of 12 and 8 on the two domains changed the latency by %0d", lc - la));
      clear_step_delays(cd);
      clear_step_delays(m);
    end
    $display("CLUSTER WAKE LATENCY %s: %0d aon_clk cycles, worst of every run (limit %0d), test %s",
             CFG_NAME, worst, Limit, name);
    cl_wr(k, ClEvt, 32'h7);
    env.wr(RegIrqRaw, 32'h1 << IrqCluster);
    env.wr(RegPdWake, 32'hFFFF_FFFF);
    env.wr(RegIrqRaw, 32'h1 << IrqWake);
    settle("end");
    env.check_status();
  endtask
endclass
