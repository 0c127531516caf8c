// The entry of an AVS round is the domain's target at the round's start (specification: adaptive
// voltage scaling, WAIT: the round's entry is T; AVS_STATUS [7:4] entry of the last decision), also
// when the DVFS target changes as the round ends. Each monitor answers 40 cycles after its request,
// the timeout is 0 (none) and the period 128 cycles (so that the AVS registers can be read between
// rounds), the counts inside the band. In each attempt the test waits for a round to start at point
// a, writes DVFS_REQ to the other point b of two (t and t + 1) w cycles later and waits until the
// domain is settled at b; it sees in which cycle the target changed, against the cycle after the
// round's last capture (the first with every monitor request of the round low). First a sweep,
// w = 0 to 63: the write reaches the controller during the round (abandoned), in the cycles of its
// decision, or after it. The capture comes 1 or 2 cycles after the acknowledge at the pin, which
// the monitor models give on their own clocks, at a phase that differs from round to round (which
// phase an attempt meets depends on how long the attempt before took, its reads with the register
// block's read timing), so a sweep with one attempt per delay can step over that cycle. Then AIMS
// aimed attempts: from the time the monitor models took the request (known in the round's second
// cycle) the test counts the aon_clk edges to the last acknowledge, q, and writes at
// w = q + kc + o, kc calibrated by the attempt before (its w - q less the distance it measured), o
// 0, -1 or +1: the target changes in the cycle after the last capture (the decision's first cycle,
// where the round is no longer abandoned), or one cycle before or after it. At least one attempt
// must change the target in that cycle. After each attempt AVS_STATUS, AVS_EVT and AVS_CNT_m are
// compared with the AVS reference model, which takes the entry at the round's start; the DVFS
// reference model follows every step.
class arp_test_mut2_avsent extends arp_test_avs_base;
  localparam int unsigned LATE = 40;
  localparam int unsigned TRIES = 64;
  localparam int unsigned AIMS = 12;
  localparam int NO_CHG = 100000;  // the target or the last capture not seen

  int unsigned n_att;  // attempts so far (the point b alternates with them)
  int unsigned n_hit;  // attempts that changed the target in the cycle after the last capture

  function new(arp_env env, string name);
    super.new(env, name);
    n_att = 0;
    n_hit = 0;
  endfunction

  // aon_clk rising edges after time t0 (a falling edge) up to the last acknowledge of the
  // round's monitors, predicted from the time each monitor model took the request
  function int last_ack_edges(int unsigned k, realtime t0);
    realtime p;
    realtime ta;
    realtime tl;
    p  = AON_PERIOD_PS * 1ps;
    tl = t0;
    for (int m = 0; m < NUM_ROSC; m++) begin
      ta = ae.rosc[k][m].t_req_rise + ae.rosc[k][m].late_ns * 1ns + ae.rosc[k][m].period_ps * 1ps;
      if (ta > tl) tl = ta;
    end
    return int'($floor((tl - t0 + p / 2) / p));
  endfunction

  // One attempt: the round's start, DVFS_REQ to b w cycles later (aimed: w is the offset o and
  // the delay q + kc + o, q from last_ack_edges), the domain settled at b, the AVS registers
  // against the model. d: the cycle in which the target became b less the cycle after the
  // round's last capture (0: the decision's first cycle; negative: during the round); wq: the
  // delay less q
  task attempt(int unsigned k, int unsigned t, int w, bit aimed, int kc, output int d,
               output int wq);
    int unsigned b;
    int unsigned n;
    int          t_cap;
    int          t_tgt;
    int          q;
    realtime     t0;
    b = (n_att % 2 == 0) ? t + 1 : t;
    // A round starts: the request of monitor 0 rises
    n = 0;
    while (env.avs.vif.rosc_req[k][0] !== 1'b0 && n < 4000) begin
      env.wait_cycles(1);
      n++;
    end
    while (env.avs.vif.rosc_req[k][0] !== 1'b1 && n < 4000) begin
      env.wait_cycles(1);
      n++;
    end
    check(n < 4000, $sformatf("attempt %0d: no round started", n_att));
    t0    = $realtime;
    t_cap = NO_CHG;
    t_tgt = NO_CHG;
    q     = 0;
    fork
      begin
        if (aimed) begin
          // The monitors take the request within one of their clock periods
          env.wait_cycles(1);
          q = last_ack_edges(k, t0);
          w = q + kc + w;
          check(w >= 1, $sformatf("attempt %0d: the aim %0d cycles into the round", n_att, w));
          if (w > 1) env.wait_cycles(w - 1);
        end else begin
          env.wait_cycles(w);
        end
        dvfs_req(k, b);
      end
      begin
        // Cycles from the round's start: the first with every monitor request low (the edge
        // before it captured the round's last count) and the first with the target at b
        for (int c = 1; c < 4000 && (t_cap == NO_CHG || t_tgt == NO_CHG); c++) begin
          env.wait_cycles(1);
          if (t_cap == NO_CHG && env.avs.vif.rosc_req[k] == '0) t_cap = c;
          if (t_tgt == NO_CHG && env.avs.vif.tgt_opp[k] == 4'(b)) t_tgt = c;
        end
        if (!aimed) q = last_ack_edges(k, t0);
      end
    join
    check(t_cap != NO_CHG && t_tgt != NO_CHG, $sformatf(
          "attempt %0d: the round's last capture (cycle %0d) or the target %0d (cycle %0d) %s",
          n_att,
          t_cap,
          b,
          t_tgt,
          "not seen"
          ));
    d  = (t_cap == NO_CHG || t_tgt == NO_CHG) ? NO_CHG : t_tgt - t_cap;
    wq = w - q;
    if (d == 0) n_hit++;
    wait_dvfs(k, 6000, $sformatf("attempt %0d: settled at point %0d", n_att, b));
    check_avs(k, $sformatf(
              "attempt %0d (DVFS_REQ %0d cycles into the round, the target %s %0d)",
              n_att,
              w,
              "change less the cycle after the last capture",
              d
              ));
    n_att++;
  endtask

  task pdt_body();
    int unsigned k;
    int unsigned t;
    int unsigned n_dec0;
    int          d;
    int          wq;
    int          kc;  // w - q that changes the target in the cycle after the last capture
    int          kc_min;
    int          kc_max;
    int          o;
    k = 0;
    t = NUM_OPP / 2 - 1;
    avs_start();
    avs_setup(k, t);
    avs_timing(k, 8, 0);
    for (int m = 0; m < NUM_ROSC; m++) ae.rosc[k][m].late_ns = LATE * AON_PERIOD_PS / 1000;
    avs_ctrl(k, 1'b1);
    wait_avs_dec(k, arp_avs_ref::D_BAND, 1, 3 * (avs.period_cycles(k) + 400), "first round");
    check_avs(k, "first round");
    n_dec0 = avs.n_dec[k][arp_avs_ref::D_BAND];
    kc     = 0;
    kc_min = NO_CHG;
    kc_max = -NO_CHG;
    for (int w = 0; w < TRIES; w++) begin
      attempt(k, t, w, 1'b0, 0, d, wq);
      if (d != NO_CHG) begin
        kc = wq - d;
        if (kc < kc_min) kc_min = kc;
        if (kc > kc_max) kc_max = kc;
      end
    end
    $display("MUT2 AVSENT: sweep of %0d delays, %0d with the target changed in the cycle %s%0d %s",
             TRIES, n_hit, "after the round's last capture; w - q less the distance ", kc_min,
             $sformatf("to %0d", kc_max));
    // Aimed attempts: offsets 0, -1, +1, four times, each calibrated by the attempt before
    for (int j = 0; j < AIMS; j++) begin
      o = (j % 3 == 0) ? 0 : ((j % 3 == 1) ? -1 : 1);
      attempt(k, t, o, 1'b1, kc, d, wq);
      $display("MUT2 AVSENT: aimed attempt %0d, offset %0d, w - q %0d: %s %0d", j, o, wq,
               "the target change less the cycle after the last capture", d);
      if (d != NO_CHG) kc = wq - d;
    end
    check(n_hit > 0, $sformatf(
          "no attempt of %0d changed the target in the cycle after the round's last capture", n_att
          ));
    $display("MUT2 AVSENT: %0d attempts, %0d with the target changed in the cycle after the %s%0d",
             n_att, n_hit, "round's last capture; decisions inside the band after the first: ",
             avs.n_dec[k][arp_avs_ref::D_BAND] - n_dec0);
    for (int m = 0; m < NUM_ROSC; m++) ae.rosc[k][m].late_ns = 0;
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    check_avs(k, "loop off");
    check_irq("loop off");
    avs_finish();
  endtask
endclass
