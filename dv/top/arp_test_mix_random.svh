// Clusters, energy counting and budget throttling under power traffic in one run (specification:
// the cluster idle unit, "State machine" and "Abort and point of no return"; the energy counters
// and budget throttling, both cycle behaviours; the thermal manager's caps; the register
// section's cluster and energy ranges). Every cluster of the layout is enabled with random
// members in dynamic mode (woken by their own wake input) or software mode, a random idle mode
// and residency hysteresis; every DVFS domain has a budget and its throttle runs from the start.
// In each round, for each cluster not in an episode: an episode (every member down, and once the
// cluster domain's transition down opens at the pins a member's wake after a random offset, so
// that the transition is cancelled in a random stage, completes past the point of no return or
// completes before the wake), or member traffic (wake pulses, software requests), or an idle mode
// or hysteresis rewrite; power requests and idle gating on the other domains; weight, power
// factor, group and clear writes of the energy unit; each throttle in its phase: budget 0 (every
// window over: the cap falls to its floor), then budget and release level at the top (every
// window under: the cap rises back to the top), then budgets drawn around the group's energy;
// DVFS requests; a thermal warm cap in some rounds; reads at random times of the cluster
// registers, PD_STATUS, the energy words (low word then high word: the snapshot), EB_STATUS and
// EB_LAST, DVFS_STATUS and IRQ_RAW. The cluster model, the energy model (cycle-exact counts,
// reads, events and caps) with its throttle model and the DVFS, PLL and thermal models check at
// once throughout; the test checks each episode's outcome at the pins (the point of no return)
// and PD_STATUS after each abort, IRQ_RAW bit 19 and irq_s_o, and at the end every cluster held
// at its idle mode with CL_COUNT equal to the entries and aborts at the pins and every throttle
// having fallen to its floor and risen again. +seed=<n>; +MIX_ROUNDS=<n> the least rounds.
class arp_test_mix_random extends arp_test_mix_base;
  localparam int OutAborted = 0;
  localparam int OutPast = 1;
  localparam int OutBefore = 2;  // the entry completed before the wake
  // Bounds of an episode, aon_clk cycles: every member down (device entry and sequence of each,
  // its idle hysteresis) and the residency count before the cluster domain's transition opens;
  // the transition itself (devices and clocks up to 40 cycles each way, step delays up to 60
  // ticks); the member back ON (the cluster domain up first)
  localparam int unsigned EpOpenMax = 8000;
  localparam int unsigned EpCloseMax = 6000;
  localparam int unsigned EpUpMax = 8000;
  localparam int unsigned MaxExtraRounds = 40;
  // Throttle phases
  localparam int PhDown = 0;
  localparam int PhUp = 1;
  localparam int PhRand = 2;

  int unsigned seed;
  int unsigned rounds;
  int unsigned ncl;
  int idles[NUM_CLUSTER];
  bit armed[NUM_CLUSTER];
  int unsigned span[NUM_CLUSTER];  // wake offsets of the cluster's episodes
  string lat_txt[NUM_CLUSTER];  // the episode's latencies and delays
  int low_m[NUM_PD];  // member's low mode (software) or floor (dynamic)
  longint t_req[NUM_PD];  // last software request
  bit idle_on[NUM_PD];  // idle gating of the domain's clocks
  int unsigned n_ep;
  int unsigned n_out[3];
  arp_dom_record ab_q[$];  // aborted records awaiting their PD_STATUS read
  int unsigned ab_k[$];
  int unsigned n_ab_read;
  int unsigned n_pd_reads;  // PD_STATUS reads at random times
  // Throttles
  int ph[NUM_DVFS];
  int ph_left[NUM_DVFS];
  int floor_of[NUM_DVFS];
  longint ph_t0[NUM_DVFS];
  int unsigned dec_i[NUM_DVFS];
  bit at_floor[NUM_DVFS];
  int unsigned n_raise[NUM_DVFS];
  int unsigned n_down_up[NUM_DVFS];  // floor reached, then raised back to the top
  int unsigned n_floor[NUM_DVFS];
  // Thermal
  int wcap[NUM_DVFS];
  bit hot;
  int unsigned n_therm_rounds;
  int unsigned n_both_caps;  // rounds ending with the thermal and throttle caps below top

  function new(arp_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("MIX_ROUNDS=%d", rounds)) rounds = (NUM_PD >= 24) ? 12 : 60;
  endfunction

  function int unsigned rnd(int unsigned n);
    return $urandom_range(n - 1, 0);
  endfunction

  // ---- Energy writes with the ranges this test keeps -----------------------------------------
  // Every weight field at or above 0x100 and every factor at or above 0x40 (whatever the byte
  // enables: the low byte of a factor half and the high byte of a weight field never written
  // zero), the OFF weight 1 to 255: so every present weight is at least 1 and a group's window
  // energy is above a budget of 0; at most 24 x 0xFFFF x 0x3FF / 256 per cycle, below a release
  // level of 0xFFFFFFFF.
  function logic [15:0] w_field(int unsigned hi_max);
    return {8'(1 + rnd(hi_max)), 8'(rnd(256))};
  endfunction

  function logic [15:0] pf_field();
    return {8'(rnd(4)), 8'(8'h40 + rnd(8'hC0))};
  endfunction

  task w_on(int unsigned d, logic [3:0] strb);
    env.wr(en_addr(d, EN_W_ON), {w_field(255), w_field(255)}, strb);
  endtask

  task w_ret(int unsigned d, logic [3:0] strb);
    env.wr(en_addr(d, EN_W_RET), {w_field(15), w_field(15)}, strb);
  endtask

  task w_off(int unsigned d);
    env.wr(en_addr(d, EN_W_OFF), 32'(1 + rnd(255)));
  endtask

  task w_pf(int unsigned k, int unsigned j, logic [3:0] strb);
    env.wr(pf_addr(k, j), {pf_field(), pf_field()}, strb);
  endtask

  // A byte enable set that is not empty
  function logic [3:0] strb_rnd();
    return (rnd(3) == 0) ? 4'(1 + rnd(15)) : 4'hF;
  endfunction

  // A budget group that is not empty, often with cluster domains and members in it
  function logic [31:0] group_rnd();
    logic [31:0] g;
    g              = $urandom() & arp_en_model::pd_mask();
    g[rnd(NUM_PD)] = 1'b1;
    return g;
  endfunction

  function longint group_rate(int unsigned k);
    longint g;
    g = 0;
    for (int d = 0; d < NUM_PD; d++) if (en.thr[k].group[d]) g += en.pw[d];
    return g;
  endfunction

  // ---- Throttle phases ------------------------------------------------------------------------
  task thr_phase(int unsigned k, int p);
    ph[k]       = p;
    at_floor[k] = 1'b0;
    n_raise[k]  = 0;
    case (p)
      PhDown: begin
        floor_of[k] = rnd(NUM_OPP - 1);
        env.wr(eb_addr(k, EB_BUDGET), 32'd0);
        env.wr(eb_addr(k, EB_RELEASE), 32'd0);
        eb_ctrl(k, 1'b1, 4 + rnd(2), floor_of[k], rnd(3));
      end
      PhUp: begin
        env.wr(eb_addr(k, EB_BUDGET), 32'hFFFF_FFFF);
        env.wr(eb_addr(k, EB_RELEASE), 32'hFFFF_FFFF);
        eb_ctrl(k, 1'b1, 4 + rnd(2), floor_of[k], 1 + rnd(3));
      end
      default: begin
        ph_left[k] = 1 + rnd(3);
        thr_rand(k);
      end
    endcase
    // Decisions from here on are made with the phase's registers (the writes have arrived)
    env.wait_cycles(30);
    ph_t0[k] = env.cycle();
    dec_i[k] = en.thr[k].dec_log_t.size();
  endtask

  // Budget, release level and control drawn around the group's present energy per cycle
  task thr_rand(int unsigned k);
    longint g;
    g = group_rate(k);
    env.wr(eb_addr(k, EB_BUDGET), 32'((g * (50 + rnd(100))) / 100));
    env.wr(eb_addr(k, EB_RELEASE), 32'((g * (20 + rnd(110))) / 100));
    eb_ctrl(k, rnd(6) != 0, 4 + rnd(4), rnd(NUM_OPP + 1), rnd(4));
  endtask

  // Follows each throttle's decisions since its phase began (the energy model's log, which the
  // model checks against the unit's cap in every cycle) and moves it to its next phase
  task thr_follow();
    for (int k = 0; k < NUM_DVFS; k++) begin
      while (dec_i[k] < en.thr[k].dec_log_t.size()) begin
        int i;
        i = int'(dec_i[k]);
        dec_i[k]++;
        if (en.thr[k].dec_log_t[i] < ph_t0[k]) continue;
        if (ph[k] == PhDown && en.thr[k].dec_log_cap[i] == floor_of[k]) at_floor[k] = 1'b1;
        if (ph[k] == PhUp && en.thr[k].dec_log_kind[i] == arp_en_thr::DEC_RAISED) n_raise[k]++;
      end
      case (ph[k])
        PhDown: begin
          if (at_floor[k]) begin
            n_floor[k]++;
            thr_phase(k, PhUp);
          end
        end
        PhUp: begin
          if (n_raise[k] > 0 && en.thr[k].T == NUM_OPP - 1) begin
            n_down_up[k]++;
            thr_phase(k, PhRand);
          end
        end
        default: begin
          if (ph_left[k] > 0) ph_left[k]--;
          if (ph_left[k] == 0) thr_phase(k, PhDown);
          else if (rnd(2) == 0) thr_rand(k);
        end
      endcase
    end
  endtask

  // ---- Cluster episodes -----------------------------------------------------------------------
  // The stage the pins of a cancelled record show: the last ordering stage whose output reached
  // them
  function int pin_stage(arp_dom_record r);
    if (r.t_rst_assert >= 0) return AbRst;
    if (r.n_save > 0) return AbSave;
    if (r.t_iso_on >= 0) return AbIso;
    if (r.t_clk_stop_req >= 0) return AbClkStop;
    return AbDevch;
  endfunction

  // Every member of cluster k down; once the cluster domain's transition from ON opens, the wake
  // of dynamic member mw rises off cycles later (at once if the transition has closed by then).
  // The outcome at the pins: ABORTED (the wake before the first switch step), past the point of
  // no return (the first switch step no more than CancelMax cycles after the wake, the domain
  // straight back up), or the entry complete before the wake.
  task episode(int unsigned k, int unsigned off, int unsigned mw, int unsigned ep);
    arp_dom_record r;
    arp_dom_record r2;
    longint        t_w;
    longint        t_c;
    int unsigned   n;
    int unsigned   cd;
    bit            closed_first;
    string         w;
    string         res;
    cd = cdom[k];
    w  = $sformatf("cluster %0d episode %0d", k, ep);
    wait_open_from(cd, ModeOn, EpOpenMax, {w, ": the cluster domain's transition down from ON"}, r,
                   1'b1);
    n = 0;
    while (env.mon.rec[cd] == r && n < off) begin
      env.wait_cycles(1);
      n++;
    end
    closed_first = env.mon.rec[cd] != r;
    t_w          = env.cycle();
    wake(mw, 1'b1);
    if (!closed_first)
      wait_rec_close(r, EpCloseMax, {w, ": the cluster domain's transition down"}, t_c, 1'b1);
    else t_c = r.t_close;
    if (closed_first) begin
      n_out[OutBefore]++;
      check(r.to_mode == idles[k], $sformatf(
            "%s: the cluster domain reached %s, idle mode %s",
            w,
            arp_dom_record::mode_name(
                r.to_mode
            ),
            arp_dom_record::mode_name(
                idles[k]
            )
            ));
    end else if (r.to_mode == ModeOn && !r.denied && r.tuples.size() == 0) begin
      n_out[OutAborted]++;
      check(r.t_open <= t_w, $sformatf("%s: cancelled before the wake", w));
      ab_q.push_back(r);
      ab_k.push_back(k);
    end else if (r.to_mode == idles[k]) begin
      n_out[OutPast]++;
      check(r.t_first_step >= 0 && r.t_first_step - t_w <= CancelMax, $sformatf(
            "%s: the first switch step came %0d cycles after the wake (more than %0d): %s",
            w,
            r.t_first_step - t_w,
            CancelMax,
            "the transition should have been cancelled"
            ));
      // Straight back up: the next transition, to ON, opens at once
      wait_open_from(cd, idles[k], 200, {w, ": back up after the point of no return"}, r2, 1'b1);
      check(r2 != null && r2.t_open - t_c <= 40, $sformatf(
            "%s: the transition to ON opened %0d cycles after the domain reached %s",
            w,
            (r2 != null) ? r2.t_open - t_c : -1,
            arp_dom_record::mode_name(
                idles[k]
            )
            ));
      env.cov.clu_cov.past++;
    end else begin
      check(1'b0, $sformatf("%s: unexpected outcome %s", w, r.sprint()));
    end
    if (closed_first) res = "entry complete before it";
    else if (r.to_mode == ModeOn) res = "ABORTED";
    else res = "past the point of no return";
    $display("MIX %s %s (%s): wake of PD%0d %0d cycles after the transition opened: %s", CFG_NAME,
             w, lat_txt[k], mw, t_w - r.t_open, res);
    wait_mode(mw, ModeOn, EpUpMax, {w, ": the woken member ON"}, 1'b1);
    armed[k] = 1'b0;
  endtask

  // Starts an episode of cluster k: the cluster domain's device and clock latencies and its
  // isolation, save and first switch step delays drawn, every member down, the watcher forked
  task arm(int unsigned k);
    int unsigned dv;
    int unsigned cl;
    int unsigned iso;
    int unsigned sav;
    int unsigned stp;
    int unsigned dm  [$];
    int unsigned cd;
    cd  = cdom[k];
    dv  = rnd(41);
    cl  = rnd(31);
    iso = rnd(31);
    sav = rnd(31);
    stp = (rnd(3) == 0) ? 20 + rnd(60) : 0;
    dom_latency(cd, dv, cl);
    set_step_delay(cd, STEP_ISO, iso);
    set_step_delay(cd, STEP_SAVE, sav);
    set_step_delay(cd, int'(arp_pkg::STEP_RAM_OFF), stp);
    set_step_delay(cd, int'(arp_pkg::STEP_RAM_ON_ONRET), stp);
    span[k] = 2 * dv + cl + iso + sav + 40;
    lat_txt[k] = $sformatf("devices %0d, clocks %0d, iso %0d, save %0d, first step %0d", dv, cl,
                           iso, sav, stp);
    for (int d = 0; d < NUM_PD; d++) begin
      if (!members[k][d]) continue;
      if (dyn_m[d]) begin
        wake(d, 1'b0);
        dm.push_back(d);
      end else begin
        req(d, low_m[d]);
        t_req[d] = env.cycle();
      end
    end
    armed[k] = 1'b1;
    n_ep++;
    begin
      automatic int unsigned kk = k;
      automatic int unsigned oo = (rnd(5) == 0) ? span[k] + rnd(120) : rnd(span[k]);
      automatic int unsigned mm = dm[rnd(dm.size())];
      automatic int unsigned ee = n_ep;
      fork
        episode(kk, oo, mm, ee);
      join_none
    end
  endtask

  // PD_STATUS of the cluster domain after each abort, once its member is ON and while no later
  // transition of the domain has opened: settled ON, last result ABORTED, the abort stage the
  // pins show or the next one (its first output may not have reached them), or RST for an
  // isolation stage with no save step
  task abort_reads();
    arp_dom_record keep_r[$];
    int unsigned   keep_k[$];
    while (ab_q.size() > 0) begin
      arp_dom_record r;
      int unsigned   k;
      int            cur;
      int            res;
      int            stg;
      int            ps;
      bit            last;
      r = ab_q.pop_front();
      k = ab_k.pop_front();
      if (armed[k]) begin
        keep_r.push_back(r);
        keep_k.push_back(k);
        continue;
      end
      last = 1'b1;
      foreach (env.mon.closed_q[i]) begin
        if (env.mon.closed_q[i].d == r.d && env.mon.closed_q[i].t_open > r.t_open) last = 1'b0;
      end
      if (!last || !pd_quiet(r.d)) continue;
      env.wait_cycles(20);
      pd_status(r.d, cur, res, stg);
      if (env.mon.rec[r.d] != null) continue;
      n_ab_read++;
      ps = pin_stage(r);
      check(cur == ModeOn && res == ResAborted, $sformatf(
            "PD%0d cancelled at the pins (opened at %0d): PD_STATUS mode %0d result %0d, %s",
            r.d,
            r.t_open,
            cur,
            res,
            "expected ON and ABORTED"
            ));
      check(stg == ps || stg == ps + 1 || (ps == AbIso && idles[k] != ModeFullRet && stg == AbRst),
            $sformatf(
            "PD%0d cancelled at the pins (opened at %0d): abort stage %0d, the pins show %0d",
            r.d,
            r.t_open,
            stg,
            ps
            ));
    end
    ab_q = keep_r;
    ab_k = keep_k;
  endtask

  // Member traffic of cluster k outside an episode: wake pulses of dynamic members, software
  // requests of the others (at most one outstanding request per member)
  task member_traffic(int unsigned k);
    for (int d = 0; d < NUM_PD; d++) begin
      if (!members[k][d] || rnd(2) == 0) continue;
      if (dyn_m[d]) begin
        wake(d, rnd(2));
      end else if (env.mon.rec[d] == null && env.cycle() - t_req[d] > 300) begin
        if (rnd(4) == 0) low_m[d] = rnd(3);
        req(d, (rnd(2) == 0) ? ModeOn : low_m[d]);
        t_req[d] = env.cycle();
      end
    end
  endtask

  // ---- Reads at random times ------------------------------------------------------------------
  // A domain that cannot start a transition while a read of its PD_STATUS is in flight (the
  // reference model predicts PD_STATUS from the settled state, not during a transition): settled
  // at the pins and, for a cluster domain, held up by a member that stays ON (in dynamic mode with
  // its wake high); a dynamic-mode member ON with its wake high; a software-mode member under
  // such a cluster domain, or any other software-mode domain, with no request in the last 300
  // cycles; never a domain with idle-gated clocks (PD_STATUS [12] is not predicted)
  function bit pd_quiet(int unsigned d);
    if (env.mon.rec[d] != null || env.mon.settled[d] < 0 || idle_on[d]) return 1'b0;
    for (int k = 0; k < int'(ncl); k++) begin
      if (cdom[k] == d) return !armed[k] && cl_up_held(k);
      if (members[k][d]) begin
        if (dyn_m[d]) return env.pmu_vif.wake[wake_of(d)] === 1'b1 && env.mon.settled[d] == ModeOn;
        return !armed[k] && cl_up_held(k) && env.cycle() - t_req[d] > 300;
      end
    end
    return env.cycle() - t_req[d] > 300;
  endfunction

  // Cluster k's domain settled ON with a dynamic-mode member settled ON and its wake high
  function bit cl_up_held(int unsigned k);
    if (env.mon.rec[cdom[k]] != null || env.mon.settled[cdom[k]] != ModeOn) return 1'b0;
    for (int d = 0; d < NUM_PD; d++) begin
      if (members[k][d] && dyn_m[d] && env.pmu_vif.wake[wake_of(
              d
          )] === 1'b1 && env.mon.rec[d] == null && env.mon.settled[d] == ModeOn) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task pd_read(int unsigned d);
    logic [31:0] v;
    if (!pd_quiet(d)) return;
    env.read(env.regs.pd_addr(d, PD_STATUS), v);
    n_pd_reads++;
  endtask

  task rd_random();
    int unsigned        d;
    int unsigned        k;
    int unsigned        c;
    logic        [31:0] v;
    d = rnd(NUM_PD);
    k = rnd(NUM_DVFS);
    c = rnd(ncl);
    case (rnd(
        12
    ))
      0:       cl_rd(c, CL_STATUS, v);
      1:       cl_rd(c, CL_MDOWN, v);
      2:       cl_rd(c, CL_COUNT, v);
      3:       cl_rd(c, CL_EVT, v);
      4:       pd_read(cdom[c]);
      5:       pd_read(d);
      6:       rd_cnt(d);
      7:       en_rd_chk(en_addr(d, EN_CNT_HI));
      8:       en_rd_chk(en_addr(d, EN_PW));
      9:       rd_eb(k);
      10:      dvfs_status_check(k, "random read");
      default: irq_en_check("random read");
    endcase
  endtask

  task energy_ops();
    int unsigned n;
    n = 2 + rnd(5);
    for (int i = 0; i < int'(n); i++) begin
      int unsigned d;
      int unsigned k;
      d = rnd(NUM_PD);
      k = rnd(NUM_DVFS);
      case (rnd(
          8
      ))
        0:       w_on(d, strb_rnd());
        1:       w_ret(d, strb_rnd());
        2:       w_off(d);
        3:       w_pf(k, rnd((NUM_OPP + 1) / 2), strb_rnd());
        4:       clear_cnt(d);
        5:       env.wr(eb_addr(k, EB_GROUP), group_rnd());
        6:       env.wr(eb_addr(k, EB_EVT), 32'(rnd(8)));
        default: irq_en_clear();
      endcase
      if (rnd(2) == 0) env.wait_cycles(rnd(30));
    end
  endtask

  // Power requests and idle gating on the domains outside the clusters (Phone: those of the DVFS
  // domains; Bring-up has none)
  task power_traffic();
    for (int d = 0; d < NUM_PD; d++) begin
      bit in_cl;
      in_cl = 1'b0;
      for (int k = 0; k < int'(ncl); k++) if (cdom[k] == d || members[k][d]) in_cl = 1'b1;
      if (in_cl || rnd(4) != 0) continue;
      if (env.mon.rec[d] == null && env.cycle() - t_req[d] > 300) begin
        req(d, rnd(4));
        t_req[d] = env.cycle();
      end
    end
    if (NUM_PD >= 24 && rnd(2) == 0) begin
      int unsigned d;
      d = rnd(8);
      // Idle gating on a domain that is ON (class ON_IDLE), off on any
      if (!idle_on[d] && env.mon.rec[d] == null && env.mon.settled[d] == ModeOn) begin
        idle_on[d] = 1'b1;
        dom_idle(d, 1'b1);
      end else if (idle_on[d]) begin
        idle_on[d] = 1'b0;
        dom_idle(d, 1'b0);
      end
    end
  endtask

  // ---- The test -------------------------------------------------------------------------------
  task en_body();
    int unsigned r;
    int unsigned nrd;
    bit          done;
    process::self().srandom(seed);
    ncl        = (NUM_PD >= 24) ? NUM_CLUSTER : 1;
    n_ep       = 0;
    n_ab_read  = 0;
    n_pd_reads = 0;
    foreach (n_out[i]) n_out[i] = 0;
    foreach (t_req[d]) t_req[d] = -1000;
    foreach (idle_on[d]) idle_on[d] = 1'b0;
    n_therm_rounds      = 0;
    n_both_caps         = 0;
    hot                 = 1'b0;
    // Bounded by the stimulus: set-up, the rounds (each at most its episodes' bounds and its own
    // waits), the end
    env.watchdog_cycles = 60000 + longint'(rounds + MaxExtraRounds) * 3000 + 60000;
    env.drv.set_dev_behaviour(0, 0, 6);
    env.drv.set_clk_behaviour(0, 0, 4, 1'b0);
    all_inactive();
    env.wr(REG_DLY_PRESCALE, 32'h0);
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10);
    // Weights and factors in this test's ranges
    for (int d = 0; d < NUM_PD; d++) begin
      w_on(d, 4'hF);
      w_ret(d, 4'hF);
      w_off(d);
    end
    for (int k = 0; k < NUM_DVFS; k++) begin
      for (int j = 0; j < (NUM_OPP + 1) / 2; j++) w_pf(k, j, 4'hF);
    end
    // Thermal: sensor 0 sampled, warm caps per DVFS domain, temperature below warm
    therm_setup(8'h00, 0, 50, 400, 300, 500, 600, 1000);
    th_map(32'h0000_000F);
    for (int k = 0; k < NUM_DVFS; k++) begin
      wcap[k] = 1 + rnd(NUM_OPP - 1);
      th_cap(k, wcap[k], 0);
    end
    th_ctrl(8'h01, 0);
    // Only ENERGY enabled: irq_s_o is its pending bit
    env.wr(REG_IRQ_EN, 32'h1 << IRQ_ENERGY);
    irq_en_clear();
    en.irq_line_chk = 1'b1;
    fork
      pulse_watch();
    join_none
    // Clusters
    for (int k = 0; k < int'(ncl); k++) begin
      int unsigned        cd;
      logic        [31:0] mb;
      logic        [31:0] dy;
      int unsigned        first;
      int                 lo;
      layout(k, cd, mb);
      dy    = '0;
      first = NUM_PD;
      for (int d = 0; d < NUM_PD; d++) begin
        if (!mb[d]) continue;
        if (first == NUM_PD) first = d;
        dy[d]    = rnd(3) != 0;
        low_m[d] = rnd(3);
      end
      dy[first] = 1'b1;
      idles[k]  = rnd(3);
      armed[k]  = 1'b0;
      lo        = rnd(3);
      cl_setup(k, cd, mb, dy, idles[k], 1 + rnd(40), lo, 2 + rnd(10));
      for (int d = 0; d < NUM_PD; d++) if (mb[d] && dy[d]) low_m[d] = lo;
    end
    for (int k = 0; k < NUM_DVFS; k++) thr_phase(k, PhDown);
    // Rounds: at least the given number, then until every throttle has fallen to its floor and
    // risen again
    r    = 0;
    done = 1'b0;
    while (!done) begin
      abort_reads();
      for (int k = 0; k < int'(ncl); k++) begin
        int unsigned x;
        if (armed[k]) continue;
        x = rnd(100);
        // An episode starts from the cluster domain settled ON
        if (x < 50 && !(env.mon.rec[cdom[k]] == null && env.mon.settled[cdom[k]] == ModeOn)) x = 60;
        if (x < 50) begin
          arm(k);
        end else if (x < 80) begin
          member_traffic(k);
        end else if (x < 90) begin
          idles[k] = rnd(3);
          cl_wr(k, CL_CTRL, ctrl_word(1'b1, idles[k], cdom[k]));
        end else begin
          cl_wr(k, CL_HYST, 32'(rnd(50)));
        end
      end
      power_traffic();
      energy_ops();
      for (int k = 0; k < NUM_DVFS; k++) if (rnd(3) == 0) dvfs_req(k, rnd(NUM_OPP));
      if (rnd(3) == 0) begin
        hot = !hot;
        env.drv.ts[0].set_temp(hot ? 520 : 300);
      end
      if (hot) n_therm_rounds++;
      nrd = 3 + rnd(4);
      for (int i = 0; i < int'(nrd); i++) begin
        env.wait_cycles(rnd(120));
        rd_random();
      end
      thr_follow();
      for (int k = 0; k < NUM_DVFS; k++) begin
        if (hot && en.thr[k].T < NUM_OPP - 1 && chk.dvfs.cap[k] < NUM_OPP - 1) n_both_caps++;
      end
      r++;
      done = r >= rounds;
      for (int k = 0; k < NUM_DVFS; k++) if (n_down_up[k] == 0) done = 1'b0;
      if (r >= rounds + MaxExtraRounds) done = 1'b1;
    end
    end_checks(r);
  endtask

  task end_checks(int unsigned r);
    int    ent_pins[NUM_CLUSTER];
    int    abt_pins[NUM_CLUSTER];
    string w;
    // Every episode ends (each is bounded by its own waits)
    w = "every cluster episode finished";
    begin
      int unsigned n;
      bit          any;
      n = 0;
      env.drv.wait_begin(w);
      forever begin
        any = 1'b0;
        for (int k = 0; k < int'(ncl); k++) any |= armed[k];
        if (!any || n >= EpOpenMax + EpCloseMax + EpUpMax + 400) break;
        env.wait_cycles(1);
        n++;
      end
      env.drv.wait_end(w);
      if (any) wait_expired(w, EpOpenMax + EpCloseMax + EpUpMax + 400);
    end
    abort_reads();
    // Every member down, caps released, throttles disabled
    for (int k = 0; k < int'(ncl); k++) begin
      for (int d = 0; d < NUM_PD; d++) begin
        if (!members[k][d]) continue;
        if (dyn_m[d]) wake(d, 1'b0);
        else req(d, low_m[d]);
      end
    end
    env.drv.ts[0].set_temp(300);
    for (int k = 0; k < NUM_DVFS; k++) eb_ctrl(k, 1'b0, 8, 0, 1);
    settle("every member down, every cluster held", 40000);
    for (int k = 0; k < NUM_DVFS; k++) wait_dvfs(k, 20000, "end of test");
    env.wait_cycles(200);
    // Entries and aborts at the pins, per cluster domain
    for (int k = 0; k < int'(ncl); k++) begin
      ent_pins[k] = 0;
      abt_pins[k] = 0;
    end
    foreach (env.mon.closed_q[i]) begin
      arp_dom_record q;
      q = env.mon.closed_q[i];
      for (int k = 0; k < int'(ncl); k++) begin
        if (q.d != cdom[k] || q.from_mode != ModeOn) continue;
        if (q.to_mode != ModeOn && q.to_mode >= 0) ent_pins[k]++;
        if (q.to_mode == ModeOn && !q.denied && q.tuples.size() == 0) abt_pins[k]++;
      end
    end
    for (int k = 0; k < int'(ncl); k++) begin
      logic [31:0] v;
      cl_rd(k, CL_STATUS, v);
      check(v[1:0] == 2'(StHold) && v[StsMdown] && v[StsCdown] && !v[StsErr], $sformatf(
            "cluster %0d at the end: CL_STATUS 0x%08h, expected HOLD, members down, cluster down",
            k,
            v
            ));
      check(env.mon.settled[cdom[k]] == idles[k], $sformatf(
            "cluster %0d: domain settled at %s, idle mode %s",
            k,
            arp_dom_record::mode_name(
                env.mon.settled[cdom[k]]
            ),
            arp_dom_record::mode_name(
                idles[k]
            )
            ));
      cl_rd(k, CL_COUNT, v);
      $display("MIX %s: cluster %0d: CL_COUNT %0d entries, %0d aborts", CFG_NAME, k, v[15:0],
               v[31:16]);
      check(int'(v[15:0]) == ent_pins[k] && int'(v[31:16]) == abt_pins[k], $sformatf(
            "cluster %0d: CL_COUNT entries %0d aborts %0d, the pins show %0d and %0d",
            k,
            v[15:0],
            v[31:16],
            ent_pins[k],
            abt_pins[k]
            ));
    end
    // Every throttle fell to its floor and rose back to the top at least once
    for (int k = 0; k < NUM_DVFS; k++) begin
      check(n_down_up[k] > 0, $sformatf(
            "DVFS %0d: the throttle cap did not fall to its floor and rise back in %0d %s",
            k,
            r,
            $sformatf(
                "rounds (%0d floors reached)", n_floor[k]
            )
            ));
      dvfs_status_check(k, "end of test");
    end
    rd_all("end of test");
    irq_en_check("end of test");
    check(n_ab_read > 0 || n_out[OutAborted] == 0, "no PD_STATUS read after an abort");
    $display("MIX %s: %0d rounds, %0d cluster episodes: %0d ABORTED, %0d past the point of no %s",
             CFG_NAME, r, n_ep, n_out[OutAborted], n_out[OutPast], "return");
    $display("MIX %s: %0d entries complete before the wake; %0d PD_STATUS reads after an %s",
             CFG_NAME, n_out[OutBefore], n_ab_read, $sformatf("abort, %0d at random times",
                                                              n_pd_reads));
    for (int k = 0; k < NUM_DVFS; k++) begin
      $display("MIX %s: DVFS %0d: %0d floors reached, %0d rises back to the top, %0d decisions %s",
               CFG_NAME, k, n_floor[k], n_down_up[k], en.thr[k].dec_log_t.size(),
               "of the throttle");
    end
    $display("MIX %s: %0d rounds under the thermal warm cap, %0d with both caps below the top; %s",
             CFG_NAME, n_therm_rounds, n_both_caps,
             $sformatf("%0d IRQ_RAW ENERGY checks, %0d DVFS_STATUS checks", n_irq_checked,
                       n_dvfs_checked));
    // Events and interrupts cleared
    for (int k = 0; k < int'(ncl); k++) cl_wr(k, CL_EVT, 32'h7);
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_CLUSTER);
    env.wr(REG_PD_WAKE, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_WAKE);
    settle("end");
    env.check_status();
  endtask
endclass
