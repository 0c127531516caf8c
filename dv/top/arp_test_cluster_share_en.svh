// A cluster enabled on the cluster domain another enabled cluster holds (the cluster unit section
// of the specification: "Hold", a domain held by at most one cluster; "Configuration error", cause
// [12] and the error judged only on causes of the configuration in force, from the third cycle
// after a rise of the enable). Phone only (Bring-up has one cluster). Each round: members OFF in
// software mode, dependency children of cluster domain c, which is at FULL_RET; cluster k1 set
// up disabled on c with idle mode MEM_RET, then cluster k0 enabled on c with idle mode OFF, both
// CL_HYST 0: k0 holds c at OFF. Then the CL_CTRL write of k1 that changes only the enable, either
// at once (first), or after an enable and a disable (again: k0 holds c at OFF again before the
// second enable), or as an enable, a disable and an enable written in a row, the disable kept 0,
// 4 or 8 cycles (toggle). After each enable k1 holds nothing: k0 holds c until the error reaches
// it, then c goes from OFF to its own target FULL_RET. Checked: PD_STATUS of c read back to back
// through each enable's window, its settled mode and effective target OFF or FULL_RET, never
// MEM_RET; at the pins c never settles at MEM_RET; c in a transition up within MaxUp cycles of
// the write; c ends settled at FULL_RET; CL_STATUS of both clusters state IDLE, [4] and cause
// [12] alone, CL_EVT CFG_ERR set. Cluster domains 0 (the CL_CTRL field's reset value), 13 and 22;
// cluster pairs with k1 below and above k0.
class arp_test_cluster_share_en extends arp_test_cluster_base;
  localparam int MaxUp = 40;  // write to the cluster domain's transition up at the pins
  localparam int unsigned Window = 4000;  // cycles of PD_STATUS reads after an enable, at most
  localparam int CaseFirst = 0;
  localparam int CaseAgain = 1;
  localparam int CaseToggle = 2;

  // Pin watch of the cluster domain under test (armed while a round runs)
  bit          armed;
  int unsigned wd;
  longint      n_watched;  // cycles watched in this round
  int unsigned n_bad;  // cycles or transitions of wd at MEM_RET in this round
  string       first_bad;
  longint      t_w;  // cycle of the last enable write (-1 none)
  longint      t_up;  // first cycle after it with a transition of wd open (-1 none)

  function new(arp_env env);
    super.new(env, "cluster_share_en");
    armed = 1'b0;
    t_w   = -1;
    t_up  = -1;
  endfunction

  // Every cycle while armed: wd never settled at MEM_RET at the pins and no transition of it
  // closing at MEM_RET; the first cycle after the enable write t_w with a transition of wd open.
  task watch_pins();
    arp_dom_record r_last;
    r_last = null;
    forever begin
      @(negedge env.pmu_vif.aon_clk);
      if (!armed) begin
        r_last = null;
        continue;
      end
      n_watched++;
      if (env.mon.rec[wd] != r_last) begin
        if (r_last != null && r_last.to_mode == ModeMemRet) begin
          if (n_bad == 0) begin
            first_bad = $sformatf(
                "a transition of PD%0d from %s closed at MEM_RET at cycle %0d",
                wd,
                arp_dom_record::mode_name(
                    r_last.from_mode
                ),
                env.cycle()
            );
          end
          n_bad++;
        end
        r_last = env.mon.rec[wd];
      end
      if (env.mon.rec[wd] == null && env.mon.settled[wd] == ModeMemRet) begin
        if (n_bad == 0) begin
          first_bad = $sformatf("PD%0d settled at MEM_RET at cycle %0d", wd, env.cycle());
        end
        n_bad++;
      end
      if (t_w >= 0 && t_up < 0 && env.mon.rec[wd] != null) t_up = env.cycle();
    end
  endtask

  // PD_STATUS of d read at once, with no wait for the cluster model (whose prediction of a
  // cluster domain's PD_STATUS waits for its state machine to pass the read's window): the
  // fields are checked by the caller. The read is a command of the model like any other.
  task pd_status_now(int unsigned d, output logic [31:0] v);
    arp_apb_txn        t;
    logic       [15:0] a;
    a = env.regs.pd_addr(d, PdStatus);
    if (env.regs.has_sec) begin
      env.sec.note_access(a, 1'b0, 1'b0, env.regs.predict(a, 1'b0, '0, '0, 1'b0));
    end
    t = new(1'b0, a);
    void'(env.model.new_cmd(-1));
    env.apb.xfer(t, 1'b0);
    env.model.cmd_completed(t.waits, 1'b0, 1'b1);
    v = t.rdata;
  endtask

  // CL_CTRL of k1 written with the enable (the rest unchanged), then PD_STATUS of c read back to
  // back until c is settled at FULL_RET: settled mode and effective target OFF or FULL_RET in
  // every read; c in a transition (up: k0's hold fell) within MaxUp cycles of the write.
  task enable_checked(int unsigned k1, int unsigned c, string w);
    logic        [31:0] v;
    int unsigned        n_rd;
    bit                 done;
    bit                 ok;
    longint             t0;
    t_up = -1;
    cl_wr(k1, ClCtrl, ctrl_word(1'b1, ModeMemRet, c));
    t_w  = env.cycle();
    t0   = t_w;
    n_rd = 0;
    done = 1'b0;
    while (!done && env.cycle() - t0 < Window) begin
      pd_status_now(c, v);
      n_rd++;
      ok = v[1:0] inside {2'(ModeOff), 2'(ModeFullRet)} &&
          v[3:2] inside {2'(ModeOff), 2'(ModeFullRet)};
      check(ok, $sformatf(
            "%s: PD_STATUS of PD%0d 0x%08h in read %0d: settled %s, effective target %s (%s)",
            w,
            c,
            v,
            n_rd,
            arp_dom_record::mode_name(
                v[1:0]
            ),
            arp_dom_record::mode_name(
                v[3:2]
            ),
            "OFF or FULL_RET expected, never MEM_RET"
            ));
      done = v[1:0] == 2'(ModeFullRet) && v[3:2] == 2'(ModeFullRet) && !v[4] &&
          env.mon.rec[c] == null && env.mon.settled[c] == ModeFullRet;
    end
    check(done, $sformatf(
          "%s: PD%0d not settled at FULL_RET within %0d cycles (%0d reads)", w, c, Window, n_rd));
    check(t_up >= 0 && t_up - t_w <= MaxUp, $sformatf(
          "%s: PD%0d first in a transition %0d cycles after the write (at most %0d; -1: never)",
          w,
          c,
          (t_up >= 0) ? t_up - t_w : -1,
          MaxUp
          ));
    t_w = -1;
    $display("%s: %0d PD_STATUS reads of PD%0d in %0d cycles, in a transition %0d cycles after", w,
             n_rd, c, env.cycle() - t0, (t_up >= 0) ? t_up - t0 : -1);
  endtask

  // Both clusters in error with the shared domain alone, state IDLE, CL_EVT CFG_ERR set.
  task both_in_error(int unsigned k0, int unsigned k1, string w);
    logic [31:0] v;
    env.wait_cycles(20);
    expect_status(k0, StIdle, {w, ": cluster k0"}, 0, 0, 5'b10000);
    expect_status(k1, StIdle, {w, ": cluster k1"}, 0, 0, 5'b10000);
    cl_rd(k0, ClEvt, v);
    check(v[EvtCfgErr], $sformatf("%s: cluster %0d CL_EVT 0x%08h without CFG_ERR", w, k0, v));
    cl_rd(k1, ClEvt, v);
    check(v[EvtCfgErr], $sformatf("%s: cluster %0d CL_EVT 0x%08h without CFG_ERR", w, k1, v));
  endtask

  // k0 holds c at OFF alone: c settled OFF, k0 HOLD without error, k1 IDLE without error.
  task k0_holds(int unsigned k0, int unsigned k1, int unsigned c, string w);
    wait_mode(c, ModeOff, {w, ": held at OFF by cluster k0"}, 20000);
    env.wait_cycles(20);
    expect_status(k0, StHold, {w, ": cluster k0 holds"}, 1, 1, 0);
    expect_status(k1, StIdle, {w, ": cluster k1 disabled"}, 0, 0, 0);
  endtask

  task round(int unsigned c, logic [31:0] mb, int unsigned k0, int unsigned k1, int cs,
             int unsigned gap = 0);
    string w;
    string how;
    bit    e;
    case (cs)
      CaseFirst: how = "first enable";
      CaseAgain: how = "enabled again";
      default:   how = $sformatf("enable toggled, %0d cycles disabled", gap);
    endcase
    w = $sformatf("PD%0d, k0 %0d, k1 %0d, %s", c, k0, k1, how);
    $display("%t round %s", $realtime, w);
    // 1. Members OFF (software mode), dependency children of c
    for (int d = 0; d < NUM_PD; d++) begin
      if (!mb[d]) continue;
      dep(d, 32'h1 << c, e);
      check(!e, $sformatf("%s: dependency row of member %0d refused", w, d));
      req(d, ModeOff);
    end
    // 2. Cluster k1 disabled on c, idle mode MEM_RET
    cl_wr(k1, ClMembers, mb);
    cl_wr(k1, ClHyst, 0);
    cl_wr(k1, ClCtrl, ctrl_word(1'b0, ModeMemRet, c));
    // 3. c at FULL_RET
    req(c, ModeFullRet);
    settle({w, ": members OFF, cluster domain FULL_RET"});
    wait_mode(c, ModeFullRet, {w, ": cluster domain at FULL_RET"}, 20000);
    for (int d = 0; d < NUM_PD; d++) begin
      if (!mb[d]) continue;
      check(env.mon.rec[d] == null && env.mon.settled[d] == ModeOff, $sformatf(
            "%s: member %0d not settled OFF", w, d));
    end
    // 4. Cluster k0 enabled on c, idle mode OFF: it holds c at OFF
    cl_wr(k0, ClMembers, mb);
    cl_wr(k0, ClHyst, 0);
    cl_wr(k0, ClCtrl, ctrl_word(1'b1, ModeOff, c));
    wd        = c;
    n_watched = 0;
    n_bad     = 0;
    first_bad = "";
    armed     = 1'b1;
    k0_holds(k0, k1, c, w);
    // 5. The enable of k1
    cl_wr(k0, ClEvt, 32'h7);
    cl_wr(k1, ClEvt, 32'h7);
    if (cs == CaseAgain) begin
      enable_checked(k1, c, {w, ", first"});
      both_in_error(k0, k1, {w, ", first"});
      cl_wr(k1, ClCtrl, ctrl_word(1'b0, ModeMemRet, c));
      k0_holds(k0, k1, c, {w, ", k1 disabled"});
      cl_wr(k0, ClEvt, 32'h7);
      cl_wr(k1, ClEvt, 32'h7);
    end else if (cs == CaseToggle) begin
      cl_wr(k1, ClCtrl, ctrl_word(1'b1, ModeMemRet, c));
      cl_wr(k1, ClCtrl, ctrl_word(1'b0, ModeMemRet, c));
      if (gap > 0) env.wait_cycles(gap);
    end
    enable_checked(k1, c, w);
    both_in_error(k0, k1, w);
    // c stays at FULL_RET with both clusters in error
    env.wait_cycles(200);
    check(env.mon.rec[c] == null && env.mon.settled[c] == ModeFullRet, $sformatf(
          "%s: PD%0d left FULL_RET with both clusters in error", w, c));
    armed = 1'b0;
    check(n_watched > 0, $sformatf("%s: the pins of PD%0d were not watched", w, c));
    check(n_bad == 0, $sformatf(
          "%s: %0d cycles or transitions of PD%0d at MEM_RET, the first: %s", w, n_bad, c, first_bad
          ));
    env.rd(env.regs.pd_addr(c, PdStatus));
    // End of the round: both disabled, c back to OFF, the events cleared
    cl_wr(k1, ClCtrl, ctrl_word(1'b0, ModeMemRet, c));
    cl_wr(k0, ClCtrl, ctrl_word(1'b0, ModeOff, c));
    req(c, ModeOff);
    settle({w, ": end of the round"});
    cl_wr(k0, ClEvt, 32'h7);
    cl_wr(k1, ClEvt, 32'h7);
    env.wr(RegIrqRaw, 32'h1 << IrqCluster);
  endtask

  task body();
    logic [31:0] m0;
    logic [31:0] m13;
    logic [31:0] m22;
    setup_default();
    env.drv.set_dev_behaviour(0, 0, 2);
    all_inactive();
    check(NUM_CLUSTER >= 4 && NUM_PD >= 24, $sformatf(
          "the test needs four clusters and 24 domains (Phone): %0d clusters, %0d domains",
          NUM_CLUSTER,
          NUM_PD
          ));
    if (NUM_CLUSTER < 4 || NUM_PD < 24) begin
      finish();
      return;
    end
    fork
      watch_pins();
    join_none
    m0  = 32'h1 << 1 | 32'h1 << 2;
    m13 = 32'h1 << 14 | 32'h1 << 15 | 32'h1 << 16;
    m22 = 32'h1 << 23;
    // Cluster domain 0 first, on clusters at their reset CL_CTRL
    round(0, m0, 1, 0, CaseFirst);
    round(0, m0, 2, 3, CaseAgain);
    round(0, m0, 0, 2, CaseToggle, 0);
    round(13, m13, 3, 1, CaseAgain);
    round(13, m13, 0, 2, CaseFirst);
    round(13, m13, 2, 1, CaseToggle, 4);
    round(22, m22, 2, 0, CaseAgain);
    round(22, m22, 1, 3, CaseFirst);
    round(22, m22, 3, 1, CaseToggle, 8);
    for (int k = 0; k < NUM_CLUSTER; k++) cl_wr(k, ClEvt, 32'h7);
    env.wr(RegIrqRaw, IRQ_ALL);
    env.wr(RegPdDone, 32'hFFFF_FFFF);
    settle("end");
    env.check_status();
  endtask
endclass
