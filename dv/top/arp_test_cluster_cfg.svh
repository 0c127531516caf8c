// Configuration error of a cluster (the cluster unit section of the specification,
// "Configuration error"): each cause with its CL_STATUS bit, [4] set, the state IDLE, nothing
// held, the CFG_ERR event and IRQ_RAW bit 18; the error clears by itself when its cause goes
// away and the cluster starts again from RUN (and holds its domain when the members are down):
// - [10] an empty member set, and more than the most members (Phone 8, Bring-up 2);
// - [9] idle mode 3;
// - [8] the cluster domain in its own member set, and a domain index at or above NUM_PD;
// - [11] the cluster enabled before the members' dependency rows, which are written after it;
//   and a later dependency row that removes a member's parent bit while the domain is held: the
//   hold falls and the domain returns to its own target ON;
// - [12] two enabled clusters naming the same domain, both (Phone only: Bring-up has one);
// - disabled: CL_STATUS [4] and the causes read 0.
class arp_test_cluster_cfg extends arp_test_cluster_base;

  function new(arp_env env);
    super.new(env, "cluster_cfg");
  endfunction

  bit child[NUM_PD];  // the member's dependency row names the cluster domain

  // Causes [12:8] the specification gives for this member set and CL_CTRL (one enabled cluster).
  function int causes(logic [31:0] mb, logic [31:0] ctrl);
    int          c;
    int unsigned dom;
    c   = 0;
    dom = ctrl[12:8];
    if (!ctrl[0]) return 0;
    if (dom >= NUM_PD || mb[dom]) c |= 1;
    if (ctrl[5:4] == 2'd3) c |= 2;
    if (mb == 0 || $countones(mb) > NumMember) c |= 4;
    for (int d = 0; d < NUM_PD; d++) if (mb[d] && !child[d] && dom < NUM_PD) c |= 8;
    return c;
  endfunction

  // Writes CL_MEMBERS and CL_CTRL of k (from disabled), waits, checks the state and the causes,
  // the CFG_ERR event and the interrupt. err -2: the causes the specification gives.
  task cfg_case(int unsigned k, logic [31:0] mb, logic [31:0] ctrl, int st, int err, string what);
    logic [31:0] v;
    if (err == -2) err = causes(mb, ctrl);
    cl_wr(k, ClCtrl, '0);
    env.wait_cycles(10);
    cl_wr(k, ClEvt, 32'h7);
    env.wr(RegIrqRaw, 32'h1 << IrqCluster);
    cl_wr(k, ClMembers, mb);
    cl_wr(k, ClCtrl, ctrl);
    env.wait_cycles(30);
    expect_status(k, st, what, -1, -1, err);
    cl_rd(k, ClEvt, v);
    check(v[EvtCfgErr] == (err != 0 && ctrl[0]), $sformatf("%s: CL_EVT 0x%08h", what, v));
    env.read(RegIrqRaw, v);
    check(v[IrqCluster] == (err != 0 && ctrl[0]), $sformatf("%s: IRQ_RAW 0x%08h", what, v));
  endtask

  task body();
    int unsigned        k;
    int unsigned        cd;
    logic        [31:0] mb;
    logic        [31:0] many;
    logic        [31:0] v;
    int unsigned        m0;
    bit                 e;
    setup_default();
    env.drv.set_dev_behaviour(0, 0, 2);
    all_inactive();
    k = 0;
    layout(k, cd, mb);
    m0 = 0;
    while (!mb[m0]) m0++;
    // Members in dynamic mode, down; the cluster domain ON in software mode; no dependency rows
    for (int d = 0; d < NUM_PD; d++) begin
      if (!mb[d]) continue;
      set_wake_mask(d, 32'h1 << wake_of(d));
      set_ctrl(d, 1'b1, ModeOff, 8);
    end
    req(cd, ModeOn);
    settle("cluster domain ON");
    // Disabled: no cause reads
    foreach (child[d]) child[d] = 1'b0;
    cfg_case(k, '0, ctrl_word(1'b0, 3, NUM_PD), StIdle, 0, "disabled with causes");
    cfg_case(k, '0, ctrl_word(1'b1, ModeOff, cd), StIdle, -2, "empty member set");
    many = '0;
    for (int d = 0, n = 0; d < NUM_PD && n <= int'(NumMember); d++) begin
      if (d == cd) continue;
      many[d] = 1'b1;
      n++;
    end
    cfg_case(k, many, ctrl_word(1'b1, ModeOff, cd), StIdle, -2, "more than the most members");
    // The rows are not written yet: [11] with every other cause
    cfg_case(k, mb, ctrl_word(1'b1, 3, cd), StIdle, -2, "idle mode 3");
    cfg_case(k, mb | (32'h1 << cd), ctrl_word(1'b1, ModeOff, cd), StIdle, -2,
             "cluster domain in its member set");
    cfg_case(k, mb, ctrl_word(1'b1, ModeOff, 31), StIdle, -1, "cluster domain index 31");
    begin
      cl_rd(k, ClStatus, v);
      check(v[8] && v[StsErr] && v[1:0] == StIdle, $sformatf(
            "cluster domain index 31: CL_STATUS 0x%08h without the cluster domain cause", v));
    end
    // Enabled before the members' rows: [11], then the rows written, the error clears, the
    // cluster starts from RUN and holds its domain (the members are down)
    cfg_case(k, mb, ctrl_word(1'b1, ModeMemRet, cd), StIdle, -2, "members not children");
    check(env.mon.settled[cd] == ModeOn && env.mon.rec[cd] == null,
          "the cluster domain left ON under a configuration error");
    for (int d = 0; d < NUM_PD; d++) begin
      if (!mb[d]) continue;
      dep(d, 32'h1 << cd, e);
      check(!e, "dependency row refused");
      child[d] = 1'b1;
    end
    wait_mode(cd, ModeMemRet, "error cleared by the dependency rows: held", 20000);
    env.wait_cycles(20);
    expect_status(k, StHold, "error cleared", 1, 1, 0);
    // A later row removes a member's parent bit: the error rises, the hold falls
    cl_wr(k, ClEvt, 32'h7);
    dep(m0, '0, e);
    wait_mode(cd, ModeOn, "a member's parent bit removed: the hold falls", 20000);
    env.wait_cycles(20);
    expect_status(k, StIdle, "parent bit removed", 0, 0, 5'b01000);
    cl_rd(k, ClEvt, v);
    check(v[EvtCfgErr], $sformatf("parent bit removed: CL_EVT 0x%08h without CFG_ERR", v));
    dep(m0, 32'h1 << cd, e);
    wait_mode(cd, ModeMemRet, "the row written back: held again", 20000);
    // Two clusters naming the same domain: both report it; the second disabled, it clears
    if (NUM_CLUSTER > 1) begin
      cl_wr(1, ClMembers, mb);
      cl_wr(1, ClCtrl, ctrl_word(1'b1, ModeOff, cd));
      wait_mode(cd, ModeOn, "shared cluster domain: nothing held", 20000);
      env.wait_cycles(20);
      expect_status(0, StIdle, "shared domain, cluster 0", -1, -1, 5'b10000);
      expect_status(1, StIdle, "shared domain, cluster 1", -1, -1, 5'b10000);
      cl_wr(1, ClCtrl, ctrl_word(1'b0, ModeOff, cd));
      wait_mode(cd, ModeMemRet, "the other cluster disabled: held again", 20000);
      env.wait_cycles(20);
      expect_status(0, StHold, "shared domain cleared", 1, 1, 0);
      expect_status(1, StIdle, "cluster 1 disabled", 0, 0, 0);
    end
    cl_wr(k, ClCtrl, ctrl_word(1'b0, ModeMemRet, cd));
    wait_mode(cd, ModeOn, "disabled: own target ON", 20000);
    for (int c = 0; c < NUM_CLUSTER; c++) cl_wr(c, ClEvt, 32'h7);
    env.wr(RegIrqRaw, 32'h1 << IrqCluster);
    settle("end");
    env.check_status();
  endtask
endclass
