// Reference model, last-man-down cluster idle (cluster unit section of the specification): per
// cluster the configuration (CL_CTRL, CL_MEMBERS, CL_HYST) with the arrival windows of its
// writes, the configuration error and its causes from the registers and the dependency table, the
// state machine (IDLE, RUN, COUNT, HOLD) with its residency counter, the hold of the cluster
// domain's own target, CL_STATUS, CL_MDOWN, CL_COUNT, CL_EVT and the interrupt source 18.
//
// Timing allowance: the unit decides from the policy units' outputs, which the pins show only
// within windows. A member's down condition starts after its record closes at the pins, within
// the domain's completion lag, and ends before its next record opens (its target rose; it may wait
// for the cluster domain to come up first, which the cluster domain's own record then shows).
// The state machine is therefore stepped LEAD cycles behind the monitor, so that the pins after
// each cycle are known; each member's down and wants-up views are 0, 1 or either from the pin
// history around that cycle and the want-up evidence of the dynamic-mode and software targets,
// and every (state, counter) pair those views and the configuration windows leave possible is
// kept. Counts and events are placed in windows after the cluster domain's records close.
class arp_ref_cluster;

  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int LEAD = 20;  // the state machine runs this many cycles behind the monitor
  // Cycles of pin and state history kept: longer than a cluster domain's record may last before
  // its close asks for the hold at its start (a sequencer-mode entry and exit of four slots
  // answering after 40 cycles take about 525)
  localparam int HIST = 1024;
  localparam int PIPE = 2;  // policy outputs to the state decision (pipeline stages 1 and 2)
  localparam int LOOK = LEAD - 2;  // pins looked at after a member view's cycle
  localparam int MAX_ST = 64;
  localparam int EV_LAG = 4;  // the unit's event and the register after the settled change
  // Most members of a cluster (the specification's parameter table: Phone 8, Bring-up 2)
  localparam int unsigned NUM_MEMBER = (NUM_PD >= 24) ? 8 : 2;
  // States (arp_cl_state_e) and the pin codes of a domain per cycle
  localparam int S_IDLE = 0;
  localparam int S_RUN = 1;
  localparam int S_COUNT = 2;
  localparam int S_HOLD = 3;
  localparam byte P_LOW = 0;  // idle at the pins, settled below ON
  localparam byte P_ON = 1;  // idle at the pins, ON
  localparam byte P_LOWLOW = 2;  // a record between two low modes, not through ON
  localparam byte P_USES = 3;  // a record that uses ON (from ON, to ON, or through ON)
  localparam byte P_FLT = 4;  // FAULT possible
  // Cover points of the state table (cov_tr index)
  localparam int CV_IDLE_RUN = 0;
  localparam int CV_RUN_COUNT = 1;
  localparam int CV_RUN_HOLD = 2;
  localparam int CV_COUNT_RUN = 3;
  localparam int CV_COUNT_HOLD = 4;
  localparam int CV_HOLD_RUN_MEMBER = 5;
  localparam int CV_HOLD_RUN_DENY = 6;
  localparam int CV_RUN_BY_CHANGE = 7;
  localparam int CV_IDLE_BY_ENABLE = 8;
  localparam int CV_IDLE_BY_ERROR = 9;
  localparam int NCV = 10;

  arp_ref_model m;
  bit used;  // a cluster was enabled since reset
  longint t_step;  // last design cycle stepped

  // Configuration: the value in force (old) and the latest write (new) of each register, with
  // the pending write's command number (-1 none); index 0 CL_CTRL, 1 CL_MEMBERS, 2 CL_HYST
  logic [31:0] c_old[NUM_CLUSTER][3];
  logic [31:0] c_new[NUM_CLUSTER][3];
  int c_cmd[NUM_CLUSTER][3];
  // Writes not yet certainly in force, oldest first (value, command number)
  logic [31:0] p_val[NUM_CLUSTER][3][$];
  int p_cmd[NUM_CLUSTER][3][$];
  int dep_cmd;  // last accepted dependency row write, -1 none
  // Pin history of every domain and the want-up evidence of each cycle
  byte ph[NUM_PD][HIST];
  bit wu[NUM_PD][HIST];
  // State sets: state, counter (-1: some value of at least 1), a deny or fault of the cluster
  // domain pending in its window
  int st[NUM_CLUSTER][$];
  int cn[NUM_CLUSTER][$];
  bit pd[NUM_CLUSTER][$];
  // Denied records of cluster domains: the design's result falls in [lo, hi]
  longint dn_lo[NUM_PD][$];
  longint dn_hi[NUM_PD][$];
  // Per design cycle (ring): the hold may be / is high, the idle modes possible, the states
  // possible, CL_STATUS and CL_MDOWN with their known bits, the error may be / is raised
  bit h_may[NUM_CLUSTER][HIST];
  bit h_sure[NUM_CLUSTER][HIST];
  logic [3:0] h_modes[NUM_CLUSTER][HIST];
  logic [3:0] h_st[NUM_CLUSTER][HIST];
  logic [31:0] s_v[NUM_CLUSTER][HIST];
  logic [31:0] s_m[NUM_CLUSTER][HIST];
  logic [31:0] md_v[NUM_CLUSTER][HIST];
  logic [31:0] md_m[NUM_CLUSTER][HIST];
  bit e_may_prev[NUM_CLUSTER];
  bit e_sure_prev[NUM_CLUSTER];
  bit e_low[NUM_CLUSTER];  // the error was certainly low since it was last certainly raised
  longint e_rise0[NUM_CLUSTER];  // first cycle since then it may have risen (-1 none)
  // Counted events (0 entries, 1 aborts): windows, certain or possible
  longint ev_lo[NUM_CLUSTER][2][$];
  longint ev_hi[NUM_CLUSTER][2][$];
  bit ev_sure[NUM_CLUSTER][2][$];
  int cnt_clr_cmd[NUM_CLUSTER];
  // CL_EVT bits (3 per cluster: k * 3 + bit) and the interrupt pending bit of each cluster
  arp_ref_evt_bits evt;
  arp_ref_evt_bits irq;
  // CL_COUNT range of the last read (read_post to read_done)
  int rd_lo[2];
  int rd_hi[2];
  bit rd_valid;
  // Cover points
  int unsigned cov_tr[NCV];
  bit acc_hit[NUM_CLUSTER][NCV];  // causes seen since the state was last certain
  int last_st[NUM_CLUSTER];
  int unsigned n_st_drop;
  // A change of the cluster domain or member set in its arrival window: 1 while every state was
  // COUNT or HOLD at its start and none can have left them by another cause, 2 otherwise
  int chg_w[NUM_CLUSTER];

  function new(arp_ref_model m);
    this.m = m;
    evt    = new(m, 3 * NUM_CLUSTER);
    irq    = new(m, NUM_CLUSTER);
    foreach (cov_tr[i]) cov_tr[i] = 0;
  endfunction

  function void reset();
    used     = 1'b0;
    t_step   = m.now - LEAD;
    dep_cmd  = -1;
    rd_valid = 1'b0;
    for (int k = 0; k < NUM_CLUSTER; k++) begin
      for (int r = 0; r < 3; r++) begin
        c_old[k][r] = '0;
        c_new[k][r] = '0;
        c_cmd[k][r] = -1;
        p_val[k][r].delete();
        p_cmd[k][r].delete();
      end
      st[k].delete();
      cn[k].delete();
      pd[k].delete();
      st[k].push_back(S_IDLE);
      cn[k].push_back(0);
      pd[k].push_back(1'b0);
      for (int i = 0; i < HIST; i++) begin
        h_may[k][i]   = 1'b0;
        h_sure[k][i]  = 1'b0;
        h_modes[k][i] = '0;
        h_st[k][i]    = 4'b0001;
        s_v[k][i]     = '0;
        s_m[k][i]     = '1;
        md_v[k][i]    = '0;
        md_m[k][i]    = '1;
      end
      e_may_prev[k]  = 1'b0;
      e_sure_prev[k] = 1'b0;
      e_low[k]       = 1'b1;
      e_rise0[k]     = -1;
      for (int x = 0; x < 2; x++) begin
        ev_lo[k][x].delete();
        ev_hi[k][x].delete();
        ev_sure[k][x].delete();
      end
      cnt_clr_cmd[k] = -1;
      last_st[k]     = S_IDLE;
      chg_w[k]       = 0;
      foreach (acc_hit[k][i]) acc_hit[k][i] = 1'b0;
    end
    for (int d = 0; d < NUM_PD; d++) begin
      for (int i = 0; i < HIST; i++) begin
        ph[d][i] = P_LOW;
        wu[d][i] = 1'b0;
      end
      dn_lo[d].delete();
      dn_hi[d].delete();
    end
    evt.reset();
    irq.reset();
  endfunction

  static function int slot(longint t);
    return int'(((t % HIST) + HIST) % HIST);
  endfunction

  // ---- Register writes ----------------------------------------------------------------------
  // A write of CL_CTRL (r 0), CL_MEMBERS (1) or CL_HYST (2) of cluster k, command n.
  function void cfg_written(int unsigned k, int r, logic [31:0] new_v, int n);
    c_new[k][r] = new_v;
    c_cmd[k][r] = n;
    p_val[k][r].push_back(new_v);
    p_cmd[k][r].push_back(n);
    if (r == 0 && new_v[0]) used = 1'b1;
  endfunction

  function void dep_written(int n);
    dep_cmd = n;
  endfunction

  // CL_EVT of cluster k written with ones in bits (command n).
  function void evt_cleared(int unsigned k, logic [31:0] bits, int n);
    for (int b = 0; b < 3; b++) if (bits[b]) evt.cleared(3 * k + b, n);
  endfunction

  // CL_CMD bit 0 of cluster k (command n): both counts clear.
  function void count_cleared(int unsigned k, int n);
    cnt_clr_cmd[k] = n;
  endfunction

  // A write of one to IRQ_RAW bit 18 (command n).
  function void irq_cleared(int n);
    for (int k = 0; k < NUM_CLUSTER; k++) irq.cleared(k, n);
  endfunction

  // ---- Configuration ------------------------------------------------------------------------
  // Values of register r of cluster k possible at design cycle t; commits a write once it is
  // certainly in force.
  function void cfg_opts(int unsigned k, int r, longint t, ref logic [31:0] o[$]);
    // A configuration write takes effect in the cycle after it arrives; writes arrive in order
    while (p_cmd[k][r].size() > 0 && m.cmds.cmd_hi[p_cmd[k][r][0]] != INF &&
           t > m.cmds.cmd_hi[p_cmd[k][r][0]] + 1) begin
      c_old[k][r] = p_val[k][r].pop_front();
      void'(p_cmd[k][r].pop_front());
    end
    if (p_cmd[k][r].size() == 0) c_cmd[k][r] = -1;
    o.delete();
    o.push_back(c_old[k][r]);
    foreach (p_cmd[k][r][i]) begin
      if (t < m.cmds.cmd_lo(p_cmd[k][r][i])) break;
      o.push_back(p_val[k][r][i]);
    end
  endfunction

  // The configuration of cluster k is certainly in force (no write in its window).
  function bit cfg_settled(int unsigned k);
    return c_cmd[k][0] < 0 && c_cmd[k][1] < 0 && c_cmd[k][2] < 0;
  endfunction

  function bit dep_flux(longint t);
    if (dep_cmd < 0) return 1'b0;
    return m.cmds.cmd_hi[dep_cmd] == INF || t <= m.cmds.cmd_hi[dep_cmd] + 2;
  endfunction

  static function logic [31:0] pd_mask();
    return 32'((64'd1 << NUM_PD) - 1);
  endfunction

  // Configuration error causes ([12:8] of CL_STATUS, bit 4 their OR) of cluster k with these
  // values; known: the causes that are certain (a dependency row or another cluster in flux).
  function void causes(int unsigned k, logic [31:0] ctrl, logic [31:0] mem, longint t,
                       output logic [4:0] c, output logic [4:0] known);
    int unsigned        dom;
    logic        [31:0] mb;
    dom   = ctrl[12:8];
    mb    = mem & pd_mask();
    c     = '0;
    known = '1;
    if (!ctrl[0]) return;
    c[0] = (dom >= NUM_PD) || mb[dom];
    c[1] = (ctrl[5:4] == 2'd3);
    c[2] = (mb == 0) || ($countones(mb) > NUM_MEMBER);
    if (dom >= NUM_PD) begin
      // No dependency column of a domain that does not exist: not predicted
      known[3] = 1'b0;
    end else begin
      for (int d = 0; d < NUM_PD; d++) if (mb[d] && !m.deps.parents[d][dom]) c[3] = 1'b1;
      if (dep_flux(t)) known[3] = 1'b0;
    end
    for (int j = 0; j < NUM_CLUSTER; j++) begin
      logic [31:0] oc;
      if (j == k) continue;
      oc = c_new[j][0];
      if (oc[0] && oc[12:8] == dom) c[4] = 1'b1;
      if (c_cmd[j][0] >= 0 && (c_old[j][0][0] && c_old[j][0][12:8] == dom) != c[4]) begin
        known[4] = 1'b0;
      end
    end
  endfunction

  // ---- Pins ---------------------------------------------------------------------------------
  function byte pin_code(int unsigned d);
    foreach (m.doms.hyp[d][j]) if (m.doms.hyp[d][j].fault) return P_FLT;
    if (m.mon.rec[d] != null) begin
      if (m.mon.rec[d].uses_on || m.mon.rec[d].from_mode == 3) return P_USES;
      return P_LOWLOW;
    end
    return (m.mon.settled[d] == 3) ? P_ON : P_LOW;
  endfunction

  // The own target of d may ask for ON now (dynamic mode, or a software request or target).
  function bit want_up_now(int unsigned d);
    if (m.dyn.maybe_on(d) && m.dyn.cur_out[d][3]) return 1'b1;
    // A debug hold is an effective target of ON (debug power requests section)
    if (m.dbg.hold_maybe(d, m.now)) return 1'b1;
    foreach (m.doms.hyp[d][j]) begin
      arp_dom_hyp h;
      h = m.doms.hyp[d][j];
      if (h.mode < 0) continue;
      if (arp_ref_dom_states::uses_on(h.mode, h.sw_tgt)) return 1'b1;
      foreach (h.q[i]) if (arp_ref_dom_states::uses_on(h.mode, h.q[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---- Member views -------------------------------------------------------------------------
  // Views of member d at design cycle u for a cluster whose domain is cd: down possible / certain,
  // wants up possible / certain.
  function void views(int unsigned d, int cd, longint u, bit use_wu, output bit dn_p,
                      output bit dn_s, output bit up_p, output bit up_s);
    longint lg;
    bit     low_all;
    bit     on_all;
    lg     = m.timing.lag(d);
    dn_p   = 1'b0;
    on_all = 1'b1;
    for (longint v = u - 1; v <= u + 1; v++) begin
      if (ph[d][slot(v)] == P_LOW) dn_p = 1'b1;
      if (!(ph[d][slot(v)] inside {P_ON, P_USES})) on_all = 1'b0;
    end
    low_all = 1'b1;
    for (longint v = u - lg; v <= u + LOOK; v++) if (ph[d][slot(v)] != P_LOW) low_all = 1'b0;
    if (use_wu) for (longint v = u - 2; v <= u + LOOK; v++) if (wu[d][slot(v)]) low_all = 1'b0;
    // The cluster domain in a transition: a member may want up and wait for it. With the want-up
    // evidence of the member's targets (use_wu) such a wait shows there, and a member without it
    // stays down through its cluster domain's transitions (a deny or FAULT under the hold)
    if (!use_wu && cd >= 0 && cd < NUM_PD) begin
      for (longint v = u; v <= u + LOOK; v++) begin
        if (ph[cd][slot(v)] inside {P_USES, P_LOWLOW, P_FLT}) low_all = 1'b0;
      end
    end
    dn_s = low_all;
    up_s = on_all;
    up_p = !dn_s;
    if (up_s) dn_p = 1'b0;
  endfunction

  // ---- State sets ---------------------------------------------------------------------------
  function void add(ref int ns[$], ref int nc[$], ref bit np[$], input int s, input int c,
                    input bit p);
    foreach (ns[i]) if (ns[i] == s && nc[i] == c && np[i] == p) return;
    if (ns.size() >= MAX_ST) begin
      // Counter values merge into "some value of at least 1"
      if (s == S_COUNT) begin
        foreach (ns[i]) if (ns[i] == S_COUNT) nc[i] = -1;
        return;
      end
      n_st_drop++;
      m.err($sformatf("cluster model: more than %0d states", MAX_ST));
      return;
    end
    ns.push_back(s);
    nc.push_back(c);
    np.push_back(p);
  endfunction

  // ---- Per-cycle step -----------------------------------------------------------------------
  function void tick();
    int sl;
    sl = slot(m.now);
    for (int d = 0; d < NUM_PD; d++) begin
      ph[d][sl] = pin_code(d);
      wu[d][sl] = used ? want_up_now(d) : 1'b0;
    end
    if (!used) begin
      t_step = m.now - LEAD;
      return;
    end
    while (t_step < m.now - LEAD) begin
      t_step++;
      for (int k = 0; k < NUM_CLUSTER; k++) step(k, t_step);
    end
  endfunction

  // One design cycle t of cluster k.
  function void step(int unsigned k, longint t);
    logic [31:0] oc        [  $];
    logic [31:0] om        [  $];
    logic [31:0] oh        [  $];
    int          ns        [  $];
    int          nc        [  $];
    bit          np        [  $];
    int          sl;
    bit          e_may;
    bit          e_sure;
    bit          hm;
    bit          hs;
    logic [ 3:0] modes;
    logic [ 3:0] stm;
    logic [31:0] sv;
    logic [31:0] smk;
    logic [31:0] mv;
    logic [31:0] mmk;
    bit          first;
    bit          dn_win;
    bit          dn_end;
    int          cd_now;
    bit          restart_p;
    int          cv_hit    [NCV];
    sl = slot(t);
    cfg_opts(k, 0, t, oc);
    cfg_opts(k, 1, t, om);
    cfg_opts(k, 2, t, oh);
    restart_p = (oc.size() > 1 && oc[0][12:8] != oc[1][12:8]) ||
        (om.size() > 1 && (om[0] & pd_mask()) != (om[1] & pd_mask()));
    cd_now = oc[oc.size()-1][12:8];
    if (restart_p && chg_w[k] == 0) begin
      chg_w[k] = 1;
      foreach (st[k][i]) if (!(st[k][i] inside {S_COUNT, S_HOLD})) chg_w[k] = 2;
    end
    // A deny or FAULT of the cluster domain in its window
    dn_win = 1'b0;
    dn_end = 1'b0;
    if (cd_now < NUM_PD) begin
      foreach (dn_lo[cd_now][i]) begin
        if (t == dn_lo[cd_now][i]) foreach (pd[k][j]) pd[k][j] = 1'b1;
        if (t >= dn_lo[cd_now][i] && t <= dn_hi[cd_now][i]) dn_win = 1'b1;
        if (t == dn_hi[cd_now][i]) dn_end = 1'b1;
      end
    end
    e_may  = 1'b0;
    e_sure = 1'b1;
    hm     = 1'b0;
    modes  = '0;
    stm    = '0;
    first  = 1'b1;
    sv     = '0;
    smk    = '0;
    mv     = '0;
    mmk    = '0;
    foreach (cv_hit[i]) cv_hit[i] = 0;
    foreach (oc[a]) begin
      foreach (om[b]) begin
        foreach (oh[c]) begin
          logic [ 4:0] cz;
          logic [ 4:0] ck;
          logic [31:0] mb;
          int          cdom;
          int          hy;
          bit          ok_p;
          bit          ok_s;
          bit          ad_p;
          bit          ad_s;
          bit          au_p;
          bit          au_s;
          bit          cdown_p;
          bit          cdown_s;
          logic [31:0] v1;
          logic [31:0] k1;
          logic [31:0] v2;
          logic [31:0] k2;
          bit          old_cfg;
          int          lv0;
          causes(k, oc[a], om[b], t, cz, ck);
          old_cfg = (oc[a][12:8] == oc[0][12:8]) && ((om[b] & pd_mask()) == (om[0] & pd_mask()));
          lv0 = cv_hit[CV_COUNT_RUN] + cv_hit[CV_HOLD_RUN_MEMBER] + cv_hit[CV_HOLD_RUN_DENY] +
              cv_hit[CV_IDLE_BY_ENABLE] + cv_hit[CV_IDLE_BY_ERROR];
          mb = om[b] & pd_mask();
          cdom = oc[a][12:8];
          hy = (oh[c][23:0] == 0) ? 1 : int'(oh[c][23:0]);
          // Enabled without error: possible / certain
          ok_p = oc[a][0] && ((cz & ck) == 0);
          ok_s = oc[a][0] && (ck == '1) && (cz == 0);
          if (oc[a][0] && (cz & ck) != 0) e_may = 1'b1;
          if (oc[a][0] && ck != '1) e_may = 1'b1;
          if (!(oc[a][0] && (cz & ck) != 0)) e_sure = 1'b0;
          // Member views two cycles before the decision
          ad_p = 1'b1;
          ad_s = 1'b1;
          au_p = 1'b0;
          au_s = 1'b0;
          v2   = '0;
          k2   = '1;
          for (int d = 0; d < NUM_PD; d++) begin
            bit dp;
            bit ds;
            bit up;
            bit us;
            if (!mb[d]) continue;
            views(d, cdom, t - PIPE, 1'b1, dp, ds, up, us);
            if (!dp) ad_p = 1'b0;
            if (!ds) ad_s = 1'b0;
            if (up) au_p = 1'b1;
            if (us) au_s = 1'b1;
            // CL_MDOWN: the stage-1 member-down register
            views(d, cdom, t - 1, 1'b1, dp, ds, up, us);
            v2[d] = ds;
            if (dp && !ds) k2[d] = 1'b0;
          end
          // Cluster domain settled below ON, idle, no fault
          cdown_p = 1'b0;
          cdown_s = 1'b0;
          if (cdom < NUM_PD) begin
            bit dp;
            bit ds;
            bit up;
            bit us;
            views(cdom, -1, t - 1, 1'b0, dp, ds, up, us);
            cdown_p = dp;
            cdown_s = ds;
          end
          // Step every state under these values
          foreach (st[k][i]) begin
            int s;
            int cnt;
            bit p;
            bit ad_o[$];
            bit au_o[$];
            s   = st[k][i];
            cnt = cn[k][i];
            p   = pd[k][i];
            if (!ok_s) begin
              add(ns, nc, np, S_IDLE, 0, 1'b0);
              if (s != S_IDLE) begin
                if (!oc[a][0]) cv_hit[CV_IDLE_BY_ENABLE]++;
                else cv_hit[CV_IDLE_BY_ERROR]++;
              end
              if (!ok_p) continue;
            end
            if (s == S_IDLE) begin
              add(ns, nc, np, S_RUN, 0, 1'b0);
              cv_hit[CV_IDLE_RUN]++;
              continue;
            end
            if (ad_s) ad_o.push_back(1'b1);
            else if (!ad_p) ad_o.push_back(1'b0);
            else begin
              ad_o.push_back(1'b0);
              ad_o.push_back(1'b1);
            end
            if (au_s) au_o.push_back(1'b1);
            else if (!au_p) au_o.push_back(1'b0);
            else begin
              au_o.push_back(1'b0);
              au_o.push_back(1'b1);
            end
            // A change of the cluster domain or member set restarts a counting or held cluster
            if (restart_p && s inside {S_COUNT, S_HOLD}) begin
              add(ns, nc, np, S_RUN, 0, p);
              cv_hit[CV_RUN_BY_CHANGE]++;
            end
            foreach (ad_o[x]) begin
              foreach (au_o[y]) begin
                if (ad_o[x] && au_o[y]) continue;
                case (s)
                  S_RUN: begin
                    if (!ad_o[x]) add(ns, nc, np, S_RUN, 0, p);
                    else if (hy == 1) begin
                      add(ns, nc, np, S_HOLD, 0, p);
                      cv_hit[CV_RUN_HOLD]++;
                    end else begin
                      add(ns, nc, np, S_COUNT, 1, p);
                      cv_hit[CV_RUN_COUNT]++;
                    end
                  end
                  S_COUNT: begin
                    if (!ad_o[x]) begin
                      add(ns, nc, np, S_RUN, 0, p);
                      cv_hit[CV_COUNT_RUN]++;
                    end else if (cnt < 0) begin
                      add(ns, nc, np, S_COUNT, -1, p);
                      add(ns, nc, np, S_HOLD, 0, p);
                      cv_hit[CV_COUNT_HOLD]++;
                    end else if (cnt + 1 >= hy) begin
                      add(ns, nc, np, S_HOLD, 0, p);
                      cv_hit[CV_COUNT_HOLD]++;
                    end else begin
                      add(ns, nc, np, S_COUNT, cnt + 1, p);
                    end
                  end
                  default: begin
                    // HOLD
                    if (au_o[y]) begin
                      add(ns, nc, np, S_RUN, 0, 1'b0);
                      cv_hit[CV_HOLD_RUN_MEMBER]++;
                    end else if (p && dn_end) begin
                      add(ns, nc, np, S_RUN, 0, 1'b0);
                      cv_hit[CV_HOLD_RUN_DENY]++;
                    end else begin
                      add(ns, nc, np, S_HOLD, 0, p);
                      if (p && dn_win) begin
                        add(ns, nc, np, S_RUN, 0, 1'b0);
                        cv_hit[CV_HOLD_RUN_DENY]++;
                      end
                    end
                  end
                endcase
              end
            end
          end
          // The change window: a state that leaves COUNT or HOLD by another cause under the values
          // before the change, or a new value that may not run without error
          if (restart_p && chg_w[k] == 1) begin
            if (old_cfg && cv_hit[CV_COUNT_RUN] + cv_hit[CV_HOLD_RUN_MEMBER] +
                cv_hit[CV_HOLD_RUN_DENY] + cv_hit[CV_IDLE_BY_ENABLE] + cv_hit[CV_IDLE_BY_ERROR] !=
                lv0)
              chg_w[k] = 2;
            if (!old_cfg && !ok_s) chg_w[k] = 2;
          end
          // CL_STATUS of these values: the state bits are filled in below
          v1       = '0;
          k1       = '1;
          v1[2]    = ad_s;
          k1[2]    = ad_s || !ad_p;
          v1[3]    = cdown_s;
          k1[3]    = cdown_s || !cdown_p;
          v1[4]    = oc[a][0] && (cz != 0);
          k1[4]    = !(oc[a][0] && (cz == 0) && ck != '1);
          v1[12:8] = cz;
          k1[12:8] = ck;
          if (first) begin
            sv  = v1;
            smk = k1;
            mv  = v2;
            mmk = k2;
          end else begin
            smk = smk & k1 & ~(sv ^ v1);
            mmk = mmk & k2 & ~(mv ^ v2);
          end
          if (ok_p && cdom < NUM_PD && oc[a][5:4] != 2'd3) modes[oc[a][5:4]] = 1'b1;
          first = 1'b0;
        end
      end
    end
    // The change window ended: every state restarted from RUN by the change
    if (!restart_p && chg_w[k] != 0) begin
      if (chg_w[k] == 1) cov_tr[CV_RUN_BY_CHANGE]++;
      chg_w[k] = 0;
    end
    // Deny windows that ended
    if (dn_end) foreach (np[i]) np[i] = 1'b0;
    if (cd_now < NUM_PD) begin
      for (int i = dn_lo[cd_now].size() - 1; i >= 0; i--) begin
        if (dn_hi[cd_now][i] <= t) begin
          dn_lo[cd_now].delete(i);
          dn_hi[cd_now].delete(i);
        end
      end
    end
    // Cover points: from the last certain state to the next certain one, the one cause of the
    // state table that explains the change
    foreach (cv_hit[i]) if (cv_hit[i] != 0) acc_hit[k][i] = 1'b1;
    begin
      logic [3:0] sm;
      sm = '0;
      foreach (ns[i]) sm[ns[i]] = 1'b1;
      if ($countones(sm) == 1) begin
        int s1;
        s1 = 0;
        for (int s = 0; s < 4; s++) if (sm[s]) s1 = s;
        if (s1 != last_st[k]) cover_change(k, last_st[k], s1);
        last_st[k] = s1;
        foreach (acc_hit[k][i]) acc_hit[k][i] = 1'b0;
      end
    end
    st[k] = ns;
    cn[k] = nc;
    pd[k] = np;
    // Hold and states of this cycle
    hm    = 1'b0;
    hs    = 1'b1;
    foreach (ns[i]) begin
      stm[ns[i]] = 1'b1;
      if (ns[i] == S_HOLD) hm = 1'b1;
      else hs = 1'b0;
    end
    h_may[k][sl]   = hm;
    h_sure[k][sl]  = hs && (ns.size() > 0);
    h_modes[k][sl] = hm ? modes : 4'b0000;
    h_st[k][sl]    = stm;
    // CL_STATUS: the state, and [2] and [3] only while not IDLE
    if ($countones(stm) == 1) begin
      for (int s = 0; s < 4; s++) if (stm[s]) sv[1:0] = 2'(s);
      smk[1:0] = 2'b11;
    end else smk[1:0] = 2'b00;
    if (stm == 4'b0001) begin
      sv[3:2]  = 2'b00;
      smk[3:2] = 2'b11;
    end else if (stm[S_IDLE]) smk[3:2] = 2'b00;
    sv[31:13]   = '0;
    smk[31:13]  = '1;
    sv[7:5]     = '0;
    smk[7:5]    = '1;
    s_v[k][sl]  = sv;
    s_m[k][sl]  = smk;
    md_v[k][sl] = mv;
    md_m[k][sl] = mmk;
    // CFG_ERR event: CL_STATUS [4] rises. Certain once the error is certainly raised after it
    // was certainly low (placed from the first cycle it may have risen); possible in every cycle
    // it may rise before that
    if (!e_may) begin
      e_low[k]   = 1'b1;
      e_rise0[k] = -1;
    end
    if (e_may && e_low[k] && e_rise0[k] < 0) e_rise0[k] = t;
    if (e_sure && e_low[k]) begin
      void'(evt.add(3 * k + 2, e_rise0[k] + 1, t + 3, 1'b1));
      void'(irq.add(k, e_rise0[k] + 1, t + 3, 1'b1));
      e_low[k]   = 1'b0;
      e_rise0[k] = -1;
    end else if (e_may && !e_sure_prev[k]) begin
      void'(evt.add(3 * k + 2, t + 1, t + 3, 1'b0));
      void'(irq.add(k, t + 1, t + 3, 1'b0));
    end
    e_may_prev[k]  = e_may;
    e_sure_prev[k] = e_sure;
  endfunction

  // The state went from f to t (both certain): counts the one cause of the state table, among
  // those seen since f was certain, that makes that change. HOLD to COUNT can only have passed
  // through RUN (the residency count started again): the cause of HOLD to RUN is counted, and RUN
  // to COUNT. A change of the cluster domain or member set is counted by its arrival window
  // (step), not here.
  function void cover_change(int unsigned k, int f, int t);
    int hit     [$];
    bit via_run;
    via_run = (f == S_HOLD && t == S_COUNT);
    for (int i = 0; i < NCV; i++) begin
      bit match;
      if (!acc_hit[k][i]) continue;
      case (i)
        CV_IDLE_RUN:        match = (f == S_IDLE && t == S_RUN);
        CV_RUN_COUNT:       match = (f == S_RUN && t == S_COUNT);
        CV_RUN_HOLD:        match = (f == S_RUN && t == S_HOLD);
        CV_COUNT_RUN:       match = (f == S_COUNT && t == S_RUN);
        CV_COUNT_HOLD:      match = (f == S_COUNT && t == S_HOLD);
        CV_HOLD_RUN_MEMBER: match = (f == S_HOLD && t inside {S_RUN, S_COUNT});
        CV_HOLD_RUN_DENY:   match = (f == S_HOLD && t inside {S_RUN, S_COUNT});
        CV_RUN_BY_CHANGE:   match = (f == S_HOLD && t == S_COUNT);
        default:            match = (f != S_IDLE && t == S_IDLE);
      endcase
      if (match) hit.push_back(i);
    end
    if (hit.size() == 1 && hit[0] != CV_RUN_BY_CHANGE) begin
      cov_tr[hit[0]]++;
      if (via_run && acc_hit[k][CV_RUN_COUNT]) cov_tr[CV_RUN_COUNT]++;
    end
  endfunction

  // ---- Cluster domain records ---------------------------------------------------------------
  // The clusters whose cluster domain may be d (enabled in the value in force or the latest).
  function bit names(int unsigned k, int unsigned d);
    return (c_old[k][0][0] && c_old[k][0][12:8] == d) || (c_new[k][0][0] && c_new[k][0][12:8] == d);
  endfunction

  // Some cluster may name d as its cluster domain (enabled now or by the write in flight).
  function bit named(int unsigned d);
    if (!used) return 1'b0;
    for (int k = 0; k < NUM_CLUSTER; k++) if (names(k, d)) return 1'b1;
    return 1'b0;
  endfunction

  // The hold of domain d over design cycles t0 .. t1: may have been high at some cycle (maybe),
  // high in every cycle (sure), with these idle modes. Cycles not yet stepped count as possible.
  function void hold_window(int unsigned d, longint t0, longint t1, output bit maybe,
                            output bit sure, output logic [3:0] modes);
    maybe = 1'b0;
    sure  = 1'b0;
    modes = '0;
    if (!used) return;
    for (int k = 0; k < NUM_CLUSTER; k++) begin
      bit all;
      if (!names(k, d)) continue;
      all = 1'b1;
      for (longint t = t0; t <= t1; t++) begin
        // Cycles no longer in the history, and cycles not yet stepped, count as possible
        if (t > t_step || t < t_step - HIST + 2) begin
          maybe = 1'b1;
          all   = 1'b0;
          modes = modes | 4'b0111;
          continue;
        end
        if (h_may[k][slot(t)]) begin
          maybe = 1'b1;
          modes = modes | h_modes[k][slot(t)];
        end
        if (!h_sure[k][slot(t)]) all = 1'b0;
      end
      if (all && t1 >= t0) sure = 1'b1;
    end
    if (maybe && modes == 4'b0000) modes = 4'b0111;
  endfunction

  // Hold of domain d at the latest stepped cycle and after it: -1 none for certain, the idle
  // mode when certainly held with one mode, -2 when not known.
  function int hold_now(int unsigned d);
    bit         mb;
    bit         sr;
    logic [3:0] md;
    if (!used) return -1;
    hold_window(d, t_step - 1, t_step, mb, sr, md);
    if (!mb) return -1;
    if (sr && $countones(md) == 1) begin
      for (int i = 0; i < 3; i++) if (md[i]) return i;
    end
    return -2;
  endfunction

  // The states of cluster k at the latest stepped cycle: some not IDLE / all not IDLE.
  function void active(int unsigned k, output bit may, output bit sure);
    may  = 1'b0;
    sure = 1'b1;
    foreach (st[k][i]) begin
      if (st[k][i] != S_IDLE) may = 1'b1;
      else sure = 1'b0;
    end
    if (!cfg_settled(k)) sure = 1'b0;
  endfunction

  // A record of domain d closed (cycle now): a cluster-down entry (from ON to a lower mode), a
  // deny (back at ON or in FAULT), or an abort (aborted: ABORTED in every state that explains
  // it, or only in some).
  function void record_closed(arp_dom_record r, int aborted);
    if (!used) return;
    for (int k = 0; k < NUM_CLUSTER; k++) begin
      bit     may;
      bit     sure;
      longint lo;
      longint hi;
      if (!names(k, r.d)) continue;
      active(k, may, sure);
      lo = m.now;
      hi = m.now + m.timing.lag(r.d) + EV_LAG;
      if (r.from_mode == 3 && r.to_mode != 3 && may) event_add(k, 0, lo, hi, sure);
      if (aborted > 0 && may) event_add(k, 1, lo, hi, sure && aborted == 2);
      if (r.denied && r.to_mode == r.from_mode) begin
        dn_lo[r.d].push_back(m.now);
        dn_hi[r.d].push_back(m.now + m.timing.lag(r.d) + PIPE);
      end
    end
  endfunction

  // Domain d entered FAULT at some design cycle in lo .. hi (the test's window from the pins and
  // the acknowledge timeout; called before the model has stepped to lo): a cluster holding it
  // goes to RUN (the residency count starts again) in the window of the unit's pipeline.
  function void fault_seen(int unsigned d, longint lo, longint hi);
    if (lo <= t_step)
      m.err($sformatf("cluster model: FAULT window of PD%0d at %0d, stepped to %0d", d, lo, t_step
            ));
    dn_lo[d].push_back(lo);
    dn_hi[d].push_back(hi + PIPE + 1);
  endfunction

  function void event_add(int unsigned k, int x, longint lo, longint hi, bit sure);
    ev_lo[k][x].push_back(lo);
    ev_hi[k][x].push_back(hi);
    ev_sure[k][x].push_back(sure);
    void'(evt.add(3 * k + x, lo, hi, sure));
    void'(irq.add(k, lo, hi, sure));
  endfunction

  // ---- Reads --------------------------------------------------------------------------------
  // The env waits this long after a read of the cluster range (or IRQ_RAW while a cluster is in
  // use) before the prediction, so that the state machine has stepped past the read's window.
  function int unsigned read_wait();
    return used ? LEAD + 2 : 0;
  endfunction

  // Expected value and known bits of CL_STATUS (which 0) or CL_MDOWN (1) over x_lo .. x_hi.
  function void over(int which, int unsigned k, longint x_lo, longint x_hi, output logic [31:0] v,
                     output logic [31:0] mask);
    bit f;
    f    = 1'b1;
    v    = '0;
    mask = '0;
    if (x_hi > t_step || x_lo < t_step - HIST + 2) return;
    for (longint t = x_lo; t <= x_hi; t++) begin
      logic [31:0] rv;
      logic [31:0] rm;
      rv = (which == 0) ? s_v[k][slot(t)] : md_v[k][slot(t)];
      rm = (which == 0) ? s_m[k][slot(t)] : md_m[k][slot(t)];
      if (f) begin
        v    = rv;
        mask = rm;
        f    = 1'b0;
      end else mask = mask & rm & ~(v ^ rv);
    end
  endfunction

  // Count x of cluster k in a read sampled in x_lo .. x_hi: lowest and highest possible.
  function void count_range(int unsigned k, int x, longint x_lo, longint x_hi, output int lo,
                            output int hi);
    longint c_lo;
    longint c_hi;
    c_lo = -64'sd1000000;
    c_hi = -64'sd1000000;
    if (cnt_clr_cmd[k] >= 0) begin
      c_lo = m.cmds.cmd_lo(cnt_clr_cmd[k]);
      c_hi = m.cmds.cmd_hi[cnt_clr_cmd[k]];
    end
    lo = 0;
    hi = 0;
    foreach (ev_lo[k][x][i]) begin
      // Certainly counted: certain, after the clear, before the read
      if (ev_sure[k][x][i] && ev_lo[k][x][i] > c_hi && ev_hi[k][x][i] < x_lo) lo++;
      // Possibly counted: may be after the clear and before the read
      if (ev_hi[k][x][i] >= c_lo && ev_lo[k][x][i] <= x_hi) hi++;
    end
    if (lo > 16'hFFFF) lo = 16'hFFFF;
    if (hi > 16'hFFFF) hi = 16'hFFFF;
  endfunction

  // A read of the cluster range sampled in x_lo .. x_hi: expected value and known bits.
  function void read_post(arp_reg_model::kind_e kd, int unsigned k, longint x_lo, longint x_hi,
                          output logic [31:0] v, output logic [31:0] mask);
    v        = '0;
    mask     = '0;
    rd_valid = 1'b0;
    case (kd)
      arp_reg_model::K_CL_STATUS: over(0, k, x_lo, x_hi, v, mask);
      arp_reg_model::K_CL_MDOWN:  over(1, k, x_lo, x_hi, v, mask);
      arp_reg_model::K_CL_COUNT: begin
        count_range(k, 0, x_lo, x_hi, rd_lo[0], rd_hi[0]);
        count_range(k, 1, x_lo, x_hi, rd_lo[1], rd_hi[1]);
        rd_valid = 1'b1;
      end
      arp_reg_model::K_CL_EVT: begin
        for (int b = 0; b < 3; b++) begin
          bit x;
          bit kn;
          evt.expect_bit(3 * k + b, x_lo, x_hi, x, kn);
          v[b]    = x;
          mask[b] = kn;
        end
        mask[31:3] = '1;
      end
      default:                    ;
    endcase
  endfunction

  // A read of CL_COUNT completed with data: each count within its range.
  function bit read_done(arp_reg_model::kind_e kd, logic [31:0] data);
    if (kd != arp_reg_model::K_CL_COUNT || !rd_valid) return 1'b1;
    rd_valid = 1'b0;
    if (int'(data[15:0]) < rd_lo[0] || int'(data[15:0]) > rd_hi[0]) return 1'b0;
    if (int'(data[31:16]) < rd_lo[1] || int'(data[31:16]) > rd_hi[1]) return 1'b0;
    return 1'b1;
  endfunction

  // IRQ_RAW bit 18 of a read sampled in x_lo .. x_hi.
  function void irq_bit(longint x_lo, longint x_hi, output bit v, output bit known);
    bit any_x;
    v     = 1'b0;
    any_x = 1'b0;
    for (int k = 0; k < NUM_CLUSTER; k++) begin
      bit b;
      bit kn;
      irq.expect_bit(k, x_lo, x_hi, b, kn);
      if (b) v = 1'b1;
      if (!kn) any_x = 1'b1;
    end
    known = v || !any_x;
    // A configuration error event is placed only once its cycle has been stepped
    if (x_hi > t_step) known = v;
  endfunction

  function string cov_line();
    string s;
    s = "";
    for (int i = 0; i < NCV; i++) s = {s, $sformatf(" %0d", cov_tr[i])};
    return s;
  endfunction
endclass
