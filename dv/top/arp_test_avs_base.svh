// Base of the AVS and governor tests: the PLL, DVFS and thermal test base with the AVS and
// governor reference models attached (the DVFS reference model then takes the points'
// effective codes and knows the AVS step; the governor's requests reach it as requests of the
// domain), register helpers that keep the models informed, waits on the models' counts, and the
// register checks of the AVS and governor ranges and of IRQ_RAW bits 16 (AVS) and 17 (GOV)
// against the models. new_feats: the test checks the features the specification added last
// (monitor enables, failed monitors, STOPPED and its event none, the up step); the other tests
// leave those bits out of their compares and those fields at their reset values.
class arp_test_avs_base extends arp_pdt_base;
  localparam int GAIN = 16;  // monitor counts per voltage code
  localparam int BAND = 24;  // AVS band of every point (1.5 codes)

  arp_avs_ctl     ctl;
  arp_avs_env     ae;
  arp_avs_ref     avs;
  arp_gov_ref     gov;
  arp_avs_opp_src src;
  bit             new_feats;
  int unsigned    irq_avs0;  // AVS events at the last IRQ_RAW clear
  int unsigned    irq_gov0;

  function new(arp_env env, string name);
    super.new(env, name);
    ctl       = new(env, chk);
    ae        = ctl.ae;
    avs       = ctl.avs;
    gov       = ctl.gov;
    src       = ctl.src;
    new_feats = 1'b0;
    irq_avs0  = 0;
    irq_gov0  = 0;
  endfunction

  // The reference models from now on; the governor's requests are passed to the DVFS model
  task avs_start();
    ctl.start();
  endtask

  // The models' verdict and logs at the end of the test body
  task avs_finish();
    for (int k = 0; k < NUM_DVFS; k++) begin
      if (avs.n_rounds[k] > 0) $display("AVS LOG %s domain %0d: %s", name, k, avs.log_str(k));
      if (gov.n_windows[k] > 0) $display("GOV LOG %s domain %0d: %s", name, k, gov.log_str(k));
      $display("AVS SUMMARY %s domain %0d: %0d rounds, %0d steps, %0d governor windows, %0d %s",
               name, k, avs.n_rounds[k], avs.n_steps[k], gov.n_windows[k], gov.n_req[k],
               "governor requests");
    end
    ae.cov.report(name);
    n_local_errors += ae.total_errors();
  endtask

  // ---- AVS registers ------------------------------------------------------------------------
  task avs_wr(int unsigned k, logic [7:0] off, logic [31:0] data);
    ctl.avs_wr(k, off, data);
  endtask

  // AVS_CTRL: enable, up step field (0: 1, 1: 2, 2 and 3: 4 codes), monitor enables
  task avs_ctrl(int unsigned k, bit en, int unsigned up = 0, logic [7:0] mons = 8'hFF);
    logic [31:0] v;
    v       = '0;
    v[0]    = en;
    v[5:4]  = 2'(up);
    v[15:8] = mons & 8'((1 << NUM_ROSC) - 1);
    avs_wr(k, arp_avs_ref::AVS_CTRL, v);
  endtask

  task avs_timing(int unsigned k, int unsigned period, int unsigned timeout);
    avs_wr(k, arp_avs_ref::AVS_TIMING, {16'(timeout), 16'(period)});
  endtask

  task avs_point(int unsigned k, int unsigned i, int unsigned tgt, int unsigned band,
                 int unsigned vmin, int unsigned vmax);
    avs_wr(k, 8'(arp_avs_ref::AVS_TGT0 + 4 * i), {16'(band), 16'(tgt)});
    avs_wr(k, 8'(arp_avs_ref::AVS_VLIM0 + 4 * i), {16'd0, 8'(vmax), 8'(vmin)});
  endtask

  task avs_ofs(int unsigned k, int unsigned i, int v);
    avs_wr(k, 8'(arp_avs_ref::AVS_OFS0 + 4 * i), 32'(9'(v)));
  endtask

  task avs_evt_clear(int unsigned k, logic [3:0] bits);
    avs_wr(k, arp_avs_ref::AVS_EVT, 32'(bits));
  endtask

  // Every point of domain k: target GAIN x its OPP code (the count a nominal monitor gives at
  // that code), band BAND, vmin and vmax lo and hi codes either side of the OPP code
  task avs_points(int unsigned k, int unsigned lo = 16, int unsigned hi = 16);
    for (int i = 0; i < NUM_OPP; i++) begin
      int b;
      b = int'(src.base(k, i));
      avs_point(k, i, GAIN * b, BAND, b - int'(lo), b + int'(hi));
    end
  endtask

  // Monitor models of domain k: skew per monitor (counts), latency in model cycles
  function void rosc_skew(int unsigned k, int s0, int s1 = 0);
    for (int m = 0; m < NUM_ROSC; m++) begin
      ae.rosc[k][m].gain = GAIN;
      ae.rosc[k][m].skew = (m == 0) ? s0 : s1;
    end
  endfunction

  // Final effective code of a point with OPP code b, from a monitor of skew s at GAIN counts
  // per code, target GAIN x b and band BAND, the loop stepping by up codes (independent of the
  // reference model), from code v0 (the OPP code when negative): rounds with a step, and the code
  function void converge(int b, int s, int unsigned up, int vmin, int vmax, output int code,
                         output int unsigned steps, input int v0 = -1);
    int v;
    v     = v0 < 0 ? b : v0;
    steps = 0;
    forever begin
      int c;
      c = GAIN * v + s;
      if (c < GAIN * b) begin
        if (v >= vmax) break;
        v = v + int'(up) > vmax ? vmax : v + int'(up);
      end else if (c > GAIN * b + BAND) begin
        if (v <= vmin) break;
        v--;
      end else break;
      steps++;
    end
    code = v;
  endfunction

  // ---- Governor registers -----------------------------------------------------------------
  task gov_wr(int unsigned k, logic [7:0] off, logic [31:0] data);
    ctl.gov_wr(k, off, data);
  endtask

  task gov_ctrl(int unsigned k, bit en, bit sel, bit jump, int unsigned wexp);
    gov_wr(k, arp_gov_ref::GOV_CTRL, {24'd0, 4'(wexp), 1'b0, jump, sel, en});
  endtask

  task gov_thr(int unsigned k, int unsigned up, int unsigned down);
    gov_wr(k, arp_gov_ref::GOV_THR, {7'd0, 9'(down), 7'd0, 9'(up)});
  endtask

  task gov_hyst(int unsigned k, int unsigned up_n, int unsigned down_n);
    gov_wr(k, arp_gov_ref::GOV_HYST, {16'd0, 8'(down_n), 8'(up_n)});
  endtask

  task gov_pts(int unsigned k, int unsigned min_p, int unsigned max_p, int unsigned up_p);
    gov_wr(k, arp_gov_ref::GOV_PTS, {12'd0, 4'(up_p), 4'd0, 4'(max_p), 4'd0, 4'(min_p)});
  endtask

  // A DVFS_REQ write: with the governor selected it is accepted and ignored
  task sw_req(int unsigned k, int unsigned i);
    if (gov.ctrl_wr[k][1]) begin
      chk.uwr(chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_REQ), 32'(i));
      gov.sw_req_dropped(k);
    end else dvfs_req(k, i);
  endtask

  // ---- Waits ----------------------------------------------------------------------------------
  // Each wait is bounded by the cycles its caller sizes from the stimulus; one that runs out ends
  // the test (wait_expired), naming what it waited for and what the models showed.
  // Until the AVS model counts n more decisions d of domain k (arp_avs_ref::dec_e)
  task wait_avs_dec(int unsigned k, int d, int unsigned n, int unsigned timeout, string what);
    int unsigned n0;
    int unsigned i;
    n0 = avs.n_dec[k][d];
    i  = 0;
    env.drv.wait_begin(what);
    while (avs.n_dec[k][d] < n0 + n && i < timeout) begin
      env.wait_cycles(1);
      i++;
    end
    env.drv.wait_end(what);
    if (avs.n_dec[k][d] < n0 + n) begin
      wait_expired($sformatf(
                   "%s (%0d decisions %s of AVS domain %0d)", what, n, arp_avs_ref::dec_e'(d), k),
                   timeout, $sformatf(
                   "the model counted %0d, state %s (%s)",
                   avs.n_dec[k][d] - n0,
                   avs.st[k].name(),
                   avs.log_str(
                       k
                   )
                   ));
    end
  endtask

  // Until the AVS model is in state s on domain k
  task wait_avs_state(int unsigned k, arp_avs_ref::st_e s, int unsigned timeout, string what);
    int unsigned i;
    i = 0;
    env.drv.wait_begin(what);
    while (avs.st[k] != s && i < timeout) begin
      env.wait_cycles(1);
      i++;
    end
    env.drv.wait_end(what);
    if (avs.st[k] != s) begin
      wait_expired($sformatf("%s (AVS state %s of domain %0d)", what, s.name(), k), timeout,
                   $sformatf("the model is in %s (%s)", avs.st[k].name(), avs.log_str(k)));
    end
  endtask

  // Cycles in which an AVS register read of domain k can wait for a stretch with no predicted
  // change: a round (its timeout, or 300 cycles of handshakes with no timeout), the period, and
  // the decision and table write, four times over
  function int unsigned avs_quiet_lim(int unsigned k);
    int unsigned tmo;
    tmo = avs.mon_timeout(k);
    if (tmo == 0 || tmo < 300) tmo = 300;
    return 4 * (avs.period_cycles(k) + tmo + 400);
  endfunction

  // Until the governor model counts n more windows of domain k (and their requests are seen)
  task wait_windows(int unsigned k, int unsigned n, string what);
    int unsigned n0;
    longint      i;
    longint      lim;
    n0  = gov.n_windows[k];
    lim = (n + 2) * gov.win_len(k) + 200;
    i   = 0;
    env.drv.wait_begin(what);
    while (gov.n_windows[k] < n0 + n && i < lim) begin
      env.wait_cycles(1);
      i++;
    end
    env.drv.wait_end(what);
    if (gov.n_windows[k] < n0 + n) begin
      wait_expired($sformatf("%s (%0d governor windows of domain %0d)", what, n, k), lim, $sformatf(
                   "the model counted %0d", gov.n_windows[k] - n0));
    end
    // The window's request reaches the path two cycles after its last cycle
    env.wait_cycles(4);
  endtask

  // Until the requested index of domain k is i (DVFS model), at most n windows
  task wait_req(int unsigned k, int unsigned i, int unsigned n, string what);
    longint j;
    longint lim;
    lim = (n + 2) * gov.win_len(k) + 200;
    j   = 0;
    env.drv.wait_begin(what);
    while (chk.dvfs.req[k] != i && j < lim) begin
      env.wait_cycles(1);
      j++;
    end
    env.drv.wait_end(what);
    if (chk.dvfs.req[k] != i) begin
      wait_expired($sformatf("%s (requested index %0d of domain %0d)", what, i, k), lim, $sformatf(
                   "the requested index is %0d (%s)", chk.dvfs.req[k], gov.log_str(k)));
    end
  endtask

  // ---- Register checks ------------------------------------------------------------------------
  // A read of register off of domain k's AVS block at a time no predicted value changes from
  // before the transfer to its end (repeated otherwise); ok: the read may be compared with the
  // model's value now
  task avs_rd(int unsigned k, logic [7:0] off, output logic [31:0] r, output bit ok);
    int unsigned n;
    longint      t0;
    int unsigned lim;
    ok  = 1'b0;
    lim = avs_quiet_lim(k);
    for (int tries = 0; tries < 8 && !ok; tries++) begin
      n = 0;
      env.drv.wait_begin("a stretch with no AVS register change");
      while (!avs.quiet(
          k
      ) && n < lim) begin
        env.wait_cycles(1);
        n++;
      end
      env.drv.wait_end("a stretch with no AVS register change");
      if (!avs.quiet(k)) begin
        wait_expired(
            $sformatf(
            "a stretch with no predicted change to read AVS register 0x%02h of domain %0d", off, k),
            lim, $sformatf("the model is in %s (%s)", avs.st[k].name(), avs.log_str(k)));
      end
      t0 = avs.now;
      chk.urd(avs.addr(k, off), r);
      ok = avs.quiet(k) && avs.t_reg_chg[k] < t0 - 4;
    end
    check(
        ok, $sformatf(
        "AVS register 0x%02h of domain %0d: no read without a change (%s)", off, k, avs.st[k].name()
        ));
  endtask

  // AVS_STATUS, AVS_EVT, AVS_CNT_m, AVS_OFS_i and AVS_CTRL of domain k against the model, each
  // read while no predicted value changes
  task check_avs(int unsigned k, string what);
    logic [31:0] r;
    logic [31:0] e;
    logic [31:0] m;
    bit          ok;
    avs_rd(k, arp_avs_ref::AVS_STATUS, r, ok);
    if (ok) begin
      avs.status(k, e, m);
      if (!new_feats && (avs.st[k] == arp_avs_ref::S_STOPPED)) m[2:0] = '0;
      check(((r ^ e) & m) == 0, $sformatf(
            "%s: AVS_STATUS[%0d] 0x%08h, expected 0x%08h (compared 0x%08h; %s)",
            what,
            k,
            r,
            e,
            m,
            avs.log_str(
                k
            )
            ));
    end
    avs_rd(k, arp_avs_ref::AVS_EVT, r, ok);
    m = new_feats ? 32'hFFFF_FFFF : 32'hFFFF_FFF7;
    if (ok) begin
      check(((r ^ 32'(avs.evt[k])) & m) == 0, $sformatf(
            "%s: AVS_EVT[%0d] 0x%08h, expected 0x%08h (compared 0x%08h)", what, k, r, avs.evt[k], m
            ));
    end
    for (int mo = 0; mo < NUM_ROSC; mo++) begin
      avs_rd(k, 8'(arp_avs_ref::AVS_CNT0 + 4 * mo), r, ok);
      m = new_feats ? 32'hFFFF_FFFF : 32'hFFFB_FFFF;
      if (ok) begin
        check(((r ^ avs.cnt_reg(k, mo)) & m) == 0, $sformatf(
              "%s: AVS_CNT_%0d[%0d] 0x%08h, expected 0x%08h (compared 0x%08h)",
              what,
              mo,
              k,
              r,
              avs.cnt_reg(
                  k, mo
              ),
              m
              ));
      end
    end
    for (int i = 0; i < NUM_OPP; i++) begin
      avs_rd(k, 8'(arp_avs_ref::AVS_OFS0 + 4 * i), r, ok);
      if (ok) begin
        check(r == 32'(avs.ofs[k][i]), $sformatf(
              "%s: AVS_OFS_%0d[%0d] 0x%08h, expected 0x%08h", what, i, k, r, avs.ofs[k][i]));
      end
    end
    chk.urd(avs.addr(k, arp_avs_ref::AVS_CTRL), r);
    m = new_feats ? 32'hFFFF_FFFF : 32'hFFFF_00CF;
    check(((r ^ avs.ctrl[k]) & m) == 0, $sformatf(
          "%s: AVS_CTRL[%0d] 0x%08h, expected 0x%08h (compared 0x%08h)", what, k, r, avs.ctrl[k], m
          ));
  endtask

  // A read of register off of domain k's governor block away from window ends and writes
  task gov_rd(int unsigned k, logic [7:0] off, output logic [31:0] r, output bit ok);
    longint n;
    longint t0;
    ok = 1'b0;
    for (int tries = 0; tries < 6 && !ok; tries++) begin
      n = 0;
      while (!gov.quiet(
          k
      ) && n < 4 * gov.win_len(
          k
      ) + 100) begin
        env.wait_cycles(1);
        n++;
      end
      t0 = gov.now;
      chk.urd(gov.addr(k, off), r);
      ok = gov.quiet(k) && gov.t_reg_chg[k] < t0 - 2 && gov.t_win0[k] < t0;
    end
    check(ok, $sformatf(
          "governor register 0x%02h of domain %0d: no read away from a window end", off, k));
  endtask

  // GOV_STATUS, GOV_DECS, GOV_EVT, GOV_BUSY and the RW registers of domain k against the model
  task check_gov(int unsigned k, string what);
    logic [31:0] r;
    logic [31:0] e;
    logic [31:0] m;
    bit          ok;
    gov_rd(k, arp_gov_ref::GOV_STATUS, r, ok);
    gov.status(k, e, m);
    if (ok) begin
      check(((r ^ e) & m) == 0, $sformatf(
            "%s: GOV_STATUS[%0d] 0x%08h, expected 0x%08h (compared 0x%08h; %s)",
            what,
            k,
            r,
            e,
            m,
            gov.log_str(
                k
            )
            ));
    end
    gov_rd(k, arp_gov_ref::GOV_DECS, r, ok);
    if (ok) begin
      check(r == gov.decs(k), $sformatf(
            "%s: GOV_DECS[%0d] 0x%08h, expected 0x%08h", what, k, r, gov.decs(k)));
    end
    gov_rd(k, arp_gov_ref::GOV_EVT, r, ok);
    if (ok) begin
      check(r == 32'(gov.evt[k]), $sformatf(
            "%s: GOV_EVT[%0d] 0x%08h, expected 0x%08h", what, k, r, gov.evt[k]));
    end
    gov_rd(k, arp_gov_ref::GOV_BUSY, r, ok);
    if (ok) begin
      check(longint'(r) <= longint'(NUM_BUSY) * gov.win_len(k), $sformatf(
            "%s: GOV_BUSY[%0d] %0d above %0d inputs x %0d cycles",
            what,
            k,
            r,
            NUM_BUSY,
            gov.win_len(
                k
            )
            ));
    end
    chk.urd(gov.addr(k, arp_gov_ref::GOV_CTRL), r);
    check(r == gov.ctrl_wr[k], $sformatf(
          "%s: GOV_CTRL[%0d] 0x%08h, expected 0x%08h", what, k, r, gov.ctrl_wr[k]));
    chk.urd(gov.addr(k, arp_gov_ref::GOV_THR), r);
    check(r == gov.thr[k], $sformatf(
          "%s: GOV_THR[%0d] 0x%08h, expected 0x%08h", what, k, r, gov.thr[k]));
    chk.urd(gov.addr(k, arp_gov_ref::GOV_HYST), r);
    check(r == gov.hyst[k], $sformatf(
          "%s: GOV_HYST[%0d] 0x%08h, expected 0x%08h", what, k, r, gov.hyst[k]));
    chk.urd(gov.addr(k, arp_gov_ref::GOV_PTS), r);
    check(r == gov.pts[k], $sformatf(
          "%s: GOV_PTS[%0d] 0x%08h, expected 0x%08h", what, k, r, gov.pts[k]));
  endtask

  // IRQ_RAW bits 16 (AVS) and 17 (GOV): set when an event of the unit set its event register
  // since the last clear; then both are cleared
  task check_irq(string what);
    logic        [31:0] r;
    int unsigned        na;
    int unsigned        ng;
    na = 0;
    ng = 0;
    env.wait_cycles(20);
    for (int k = 0; k < NUM_DVFS; k++) begin
      na += avs.n_irq[k];
      ng += gov.n_irq[k];
    end
    chk.urd(16'h0010, r);
    check(r[16] == (na != irq_avs0), $sformatf(
          "%s: IRQ_RAW[16] (AVS) %0b, expected %0b (%0d AVS events since the clear)",
          what,
          r[16],
          na != irq_avs0,
          na - irq_avs0
          ));
    check(r[17] == (ng != irq_gov0), $sformatf(
          "%s: IRQ_RAW[17] (GOV) %0b, expected %0b (%0d governor events since the clear)",
          what,
          r[17],
          ng != irq_gov0,
          ng - irq_gov0
          ));
    chk.uwr(16'h0010, 32'h0003_0000);
    irq_avs0 = na;
    irq_gov0 = ng;
  endtask

  // ---- Set-up -----------------------------------------------------------------------------
  // DVFS domain k ready at point i (PLL, table, power domains ON), every point of the AVS range
  // programmed around its OPP code (avs_points), the monitors at skew 0, AVS period 4 x 16
  // cycles and monitor timeout 300, the loop off
  task avs_setup(int unsigned k, int unsigned i);
    dvfs_setup(k, 8'h10);
    dvfs_go(k, i, $sformatf("DVFS %0d at point %0d", k, i));
    rosc_skew(k, 0, 0);
    avs_points(k);
    avs_timing(k, 4, 300);
  endtask
endclass
