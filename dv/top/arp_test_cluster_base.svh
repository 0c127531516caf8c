// Base of the last-man-down cluster idle tests: the cluster range's registers typed in from the
// cluster unit section of the specification, a cluster set-up (members as dependency children of
// the cluster domain, in dynamic mode woken by their own wake input, the cluster domain in
// software mode asking for ON), wake control, waits on the records at the pins and reads of the
// cluster registers checked against the test's own expectation (and by the environment against
// the reference model).
class arp_test_cluster_base extends arp_test_dyn_base;
  // Cluster range (cluster k at 0x3800 + 0x20 k) and its registers
  localparam logic [15:0] ClBase = 16'h3800;
  localparam int unsigned ClCtrl = 'h00;
  localparam int unsigned ClMembers = 'h04;
  localparam int unsigned ClHyst = 'h08;
  localparam int unsigned ClStatus = 'h0C;
  localparam int unsigned ClMdown = 'h10;
  localparam int unsigned ClCount = 'h14;
  localparam int unsigned ClEvt = 'h18;
  localparam int unsigned ClCmd = 'h1C;
  // CL_STATUS states and bits
  localparam int StIdle = 0;
  localparam int StRun = 1;
  localparam int StCount = 2;
  localparam int StHold = 3;
  localparam int unsigned StsMdown = 2;
  localparam int unsigned StsCdown = 3;
  localparam int unsigned StsErr = 4;
  // CL_EVT bits
  localparam int unsigned EvtDown = 0;
  localparam int unsigned EvtAbort = 1;
  localparam int unsigned EvtCfgErr = 2;
  localparam int unsigned IrqCluster = 18;
  localparam int unsigned PdDep = 'h1C;
  localparam int unsigned CtrlAbortEn = 3;
  // Most members of a cluster (the specification's parameter table)
  localparam int unsigned NumMember = (NUM_PD >= 24) ? 8 : 2;
  // PD_STATUS last result ABORTED and the abort stages
  localparam int ResDone = 1;
  localparam int ResDenied = 2;
  localparam int ResAborted = 4;
  localparam int AbNone = 0;
  localparam int AbDevch = 1;
  localparam int AbClkStop = 2;
  localparam int AbIso = 3;
  localparam int AbSave = 4;
  localparam int AbRst = 5;

  int          cdom   [NUM_CLUSTER];  // cluster domain of each cluster set up (-1 none)
  logic [31:0] members[NUM_CLUSTER];

  function new(arp_env env, string name);
    super.new(env, name);
    for (int k = 0; k < NUM_CLUSTER; k++) begin
      cdom[k]    = -1;
      members[k] = '0;
    end
  endfunction

  // ---- Registers ------------------------------------------------------------------------------
  function logic [15:0] cl_addr(int unsigned k, int unsigned off);
    return 16'(ClBase + 32 * k + off);
  endfunction

  function logic [31:0] ctrl_word(bit en, int idle, int unsigned dom);
    logic [31:0] v;
    v       = '0;
    v[0]    = en;
    v[5:4]  = 2'(idle);
    v[12:8] = 5'(dom);
    return v;
  endfunction

  task cl_wr(int unsigned k, int unsigned off, logic [31:0] v);
    env.wr(cl_addr(k, off), v);
  endtask

  task cl_rd(int unsigned k, int unsigned off, output logic [31:0] v);
    env.read(cl_addr(k, off), v);
  endtask

  // Reads CL_STATUS of k and compares state and the given bits with the test's expectation.
  task expect_status(int unsigned k, int st, string what, int mdown = -1, int cdown = -1,
                     int err = -1);
    logic [31:0] v;
    cl_rd(k, ClStatus, v);
    check(v[1:0] == 2'(st), $sformatf(
          "%s: cluster %0d CL_STATUS 0x%08h: state %0d, expected %0d", what, k, v, v[1:0], st));
    if (mdown >= 0) begin
      check(v[StsMdown] == mdown[0], $sformatf(
            "%s: cluster %0d CL_STATUS 0x%08h: members down %0b", what, k, v, v[StsMdown]));
    end
    if (cdown >= 0) begin
      check(v[StsCdown] == cdown[0], $sformatf(
            "%s: cluster %0d CL_STATUS 0x%08h: cluster down %0b", what, k, v, v[StsCdown]));
    end
    if (err >= 0) begin
      check(v[12:8] == 5'(err) && v[StsErr] == (err != 0), $sformatf(
            "%s: cluster %0d CL_STATUS 0x%08h: error causes 0x%02h, expected 0x%02h",
            what,
            k,
            v,
            v[12:8],
            err
            ));
    end
  endtask

  // Reads CL_COUNT of k: entries and aborts.
  task read_count(int unsigned k, output int entries, output int aborts);
    logic [31:0] v;
    cl_rd(k, ClCount, v);
    entries = v[15:0];
    aborts  = v[31:16];
  endtask

  // Reads PD_STATUS of d: settled mode, effective target, last result (3 bits), abort stage.
  task pd_status(int unsigned d, output int cur, output int tgt, output int res, output int stage);
    logic [31:0] v;
    env.read(env.regs.pd_addr(d, PdStatus), v);
    cur   = v[1:0];
    tgt   = v[3:2];
    res   = {v[15], v[7:6]};
    stage = v[26:24];
  endtask

  // ---- Set-up ---------------------------------------------------------------------------------
  // Wake input of member m: its own.
  function int unsigned wake_of(int unsigned m);
    return m % NUM_WAKE;
  endfunction

  // Cluster k: domain cd with member set mb, idle mode and residency hysteresis. The members
  // become dependency children of cd, go to dynamic mode (floor low, idle hysteresis mhyst,
  // woken by their own wake input), cd asks for ON in software mode; once settled the cluster
  // registers are written, the enable last.
  task cl_setup(int unsigned k, int unsigned cd, logic [31:0] mb, int idle, int unsigned hyst,
                int low = ModeOff, int unsigned mhyst = 8, bit enable = 1'b1);
    bit e;
    for (int d = 0; d < NUM_PD; d++) begin
      if (!mb[d]) continue;
      dep(d, 32'h1 << cd, e);
      check(!e, $sformatf("dependency row of member %0d refused", d));
      set_wake_mask(d, 32'h1 << wake_of(d));
      set_ctrl(d, 1'b1, low, mhyst);
    end
    req(cd, ModeOn);
    settle($sformatf("cluster %0d: domain ON, members down", k));
    cdom[k]    = cd;
    members[k] = mb;
    cl_wr(k, ClMembers, mb);
    cl_wr(k, ClHyst, 32'(hyst));
    cl_wr(k, ClCtrl, ctrl_word(enable, idle, cd));
  endtask

  // Wake input of member m to lvl, at a falling edge of aon_clk.
  task wake(int unsigned m, bit lvl);
    env.pmu_vif.wake[wake_of(m)] = lvl;
  endtask

  // ---- Waits ----------------------------------------------------------------------------------
  // Waits until a record of d is open; returns it (null after timeout cycles).
  task wait_open(int unsigned d, int unsigned timeout, string what, output arp_dom_record r);
    int unsigned n;
    n = 0;
    while (env.mon.rec[d] == null && n < timeout) begin
      env.wait_cycles(1);
      n++;
    end
    r = env.mon.rec[d];
    check(r != null, $sformatf("%s: no transition of PD%0d within %0d cycles", what, d, timeout));
  endtask

  // Waits until record r closes; returns the cycle (-1 after timeout cycles).
  task wait_close(arp_dom_record r, int unsigned timeout, string what, output longint t);
    int unsigned n;
    n = 0;
    t = -1;
    if (r == null) return;
    while (env.mon.rec[r.d] == r && n < timeout) begin
      env.wait_cycles(1);
      n++;
    end
    if (env.mon.rec[r.d] != r) t = r.t_close;
    check(t >= 0, $sformatf(
          "%s: the transition of PD%0d opened at %0d still open after %0d cycles",
          what,
          r.d,
          r.t_open,
          timeout
          ));
  endtask

  // A member goes down: its wake falls and it settles at low; returns the cycle its record closed.
  task member_down(int unsigned m, int low, string what, output longint t);
    arp_dom_record r;
    wake(m, 1'b0);
    wait_open(m, 2000, what, r);
    wait_close(r, 4000, what, t);
    check(r != null && r.to_mode == low, $sformatf(
          "%s: member %0d did not settle at %s", what, m, arp_dom_record::mode_name(low)));
  endtask

  // A member wakes and settles ON (its cluster domain is raised first).
  task member_up(int unsigned m, string what);
    wake(m, 1'b1);
    wait_mode(m, ModeOn, what, 6000);
  endtask

  // Device and clock responses of domain d: latency of every device slot and clock Q-Channel.
  function void dom_latency(int unsigned d, int unsigned dev_lat, int unsigned clk_lat);
    for (int s = 0; s < NUM_SLOT; s++) begin
      env.drv.qdev[d][s].lat_min = dev_lat;
      env.drv.qdev[d][s].lat_max = dev_lat;
      env.drv.pdev[d][s].lat_min = dev_lat;
      env.drv.pdev[d][s].lat_max = dev_lat;
    end
    foreach (env.mon.dom_clks[d][i]) begin
      env.drv.cdev[env.mon.dom_clks[d][i]].lat_min = clk_lat;
      env.drv.cdev[env.mon.dom_clks[d][i]].lat_max = clk_lat;
    end
  endfunction

  // The cluster set-ups of the configuration: Bring-up one cluster (domain 0, members 1 and 2);
  // Phone four, with up to the most members.
  function void layout(int unsigned k, output int unsigned cd, output logic [31:0] mb);
    mb = '0;
    if (NUM_PD < 24) begin
      cd = 0;
      mb = 32'b110;
      return;
    end
    case (k)
      0: begin
        cd = 8;
        for (int d = 9; d < 9 + int'(NumMember); d++) mb[d] = 1'b1;
      end
      1: begin
        cd = 17;
        mb = 32'h1 << 18 | 32'h1 << 19;
      end
      2: begin
        cd = 20;
        mb = 32'h1 << 21;
      end
      default: begin
        cd = 22;
        mb = 32'h1 << 23;
      end
    endcase
  endfunction
endclass
