// A monitor that stops answering in a round that is then abandoned (specification: adaptive
// voltage scaling, WAIT, MEASURE and DECIDE): the loop runs at point t with a monitor timeout of
// TMO cycles, longer than a DVFS step and a period together; the last monitor stops answering,
// and a DVFS request to point t + 1 in that round's MEASURE abandons it (no decision). The
// monitor's timeout runs on from the round's start: it fails at the round's cycle TMO (event
// timeout, AVS_CNT_m timed out and failed set, valid clear; the reference model times it) with
// its request still high. The cycle of the failure is checked on both configurations against
// the test's own count from the round's first cycle: a read of AVS_CNT_m that ends before it
// shows the monitor neither timed out nor failed, and AVS_CNT_m, AVS_EVT, AVS_STATUS and IRQ_RAW
// read at once after it show the failure, with no round started in between (so a timeout taken
// only in a later round's MEASURE is caught). Phone (period of 1,024 cycles): the other
// monitor's round after the step starts without the pending monitor (it never holds a round),
// the timeout lands in the WAIT after it with most of the period left, and the loop goes on with
// the other monitor after the failure. Bring-up (one monitor, period of 64 cycles): no monitor
// is ready after the step, so the loop waits in WAIT with the period counted until the monitor
// fails, then enters STOPPED with the event none. On both the monitor then answers, an AVS_CTRL
// write clears failed and the loop runs rounds with every monitor.
class arp_test_avs_abandon extends arp_test_avs_base;
  localparam int unsigned TMO = 1500;  // monitor timeout, cycles
  // AVS_TIMING period fields (units of 16 cycles): on Phone the step to t + 1 and one period of
  // monitor 0 fit in TMO, and the next period ends TMO + 500 cycles or more after the
  // abandoned round's start
  localparam int unsigned PER_PHONE = 64;
  localparam int unsigned PER_BRINGUP = 4;

  function new(arp_env env, string name);
    super.new(env, name);
    new_feats = 1'b1;
  endfunction

  // Requests seen by the monitor models of domain k (one per round a monitor takes part in)
  function int unsigned n_mon_req(int unsigned k);
    int unsigned n;
    n = 0;
    for (int m = 0; m < NUM_ROSC; m++) n += ae.rosc[k][m].n_req;
    return n;
  endfunction

  // Until the model's cycle count reaches t (a bound of n cycles)
  task wait_until_cycle(longint t, int unsigned n, string what);
    int unsigned i;
    i = 0;
    env.drv.wait_begin(what);
    while (avs.now < t && i < n) begin
      env.wait_cycles(1);
      i++;
    end
    env.drv.wait_end(what);
    if (avs.now < t) wait_expired(what, n, $sformatf("model cycle %0d of %0d", avs.now, t));
  endtask

  // AVS_CNT_m of monitor ml just before its timeout (failed from cycle t_fail): a read that ends
  // before t_fail shows the value of a cycle before it. Only the monitor's own capture or
  // timeout changes the register, and it does not answer, so the read needs no quiet stretch.
  task check_before_timeout(int unsigned k, int unsigned ml, longint t_fail);
    logic   [31:0] r;
    longint        t_a;
    longint        lat;
    longint        t_b;
    // The read's latency here, to start the compared read as late as it can end in time
    t_a = avs.now;
    chk.urd(avs.addr(k, arp_avs_ref::AVS_CTRL), r);
    lat = avs.now - t_a;
    check(t_fail - avs.now > 2 * lat + 8, $sformatf(
          "test error: %0d cycles left before the timeout, a read takes %0d", t_fail - avs.now, lat
          ));
    wait_until_cycle(t_fail - 2 * lat - 4, TMO, "the cycle to read AVS_CNT before the timeout");
    t_a = avs.now;
    chk.urd(avs.addr(k, 8'(arp_avs_ref::AVS_CNT0 + 4 * ml)), r);
    t_b = avs.now;
    check(t_b < t_fail && !avs.failed[k][ml], $sformatf(
          "test error: the read before the timeout ended in cycle %0d, failed from %0d", t_b, t_fail
          ));
    check(r == avs.cnt_reg(k, ml), $sformatf(
          "AVS_CNT_%0d[%0d] 0x%08h read in cycles %0d to %0d, %s %0d), expected 0x%08h",
          ml,
          k,
          r,
          t_a,
          t_b,
          "before the timeout (failed from",
          t_fail,
          avs.cnt_reg(
              k, ml
          )
          ));
    $display("AVS ABANDON %s: AVS_CNT_%0d read in cycles %0d to %0d (read latency %0d), %0d %s",
             name, ml, t_a, t_b, lat, t_fail - t_b, "cycles before the failure");
  endtask

  // At the failure (cycle t_fail): AVS_CNT_m, AVS_EVT, AVS_STATUS and IRQ_RAW against the model,
  // read at once, and no monitor request rose from the failure to the reads' end (so every
  // value read is of the WAIT or STOPPED stretch in which the timeout fell, not of a later
  // round)
  task check_at_timeout(int unsigned k, int unsigned ml, longint t_fail);
    logic        [31:0] r;
    logic        [31:0] e;
    logic        [31:0] m;
    bit                 ok;
    int unsigned        nr;
    int unsigned        nq;
    nr = avs.n_rounds[k];
    nq = n_mon_req(k);
    check(avs.now == t_fail, $sformatf(
          "the model failed monitor %0d in cycle %0d, the test counts %0d (%s)",
          ml,
          avs.now,
          t_fail,
          avs.log_str(
              k
          )
          ));
    check(avs.st[k] == arp_avs_ref::S_WAIT, $sformatf(
          "test error: the timeout fell in %s, not in WAIT", avs.st[k].name()));
    $display("AVS ABANDON %s: monitor %0d failed from cycle %0d, in %s with %0d of %0d %s", name,
             ml, avs.now, avs.st[k].name(), avs.pcnt[k], avs.period_cycles(k),
             "period cycles counted");
    avs_rd(k, 8'(arp_avs_ref::AVS_CNT0 + 4 * ml), r, ok);
    if (ok) begin
      check(r == avs.cnt_reg(k, ml), $sformatf(
            "AVS_CNT_%0d[%0d] 0x%08h at the timeout (cycle %0d, failed from %0d), expected 0x%08h",
            ml,
            k,
            r,
            avs.now,
            t_fail,
            avs.cnt_reg(
                k, ml
            )
            ));
    end
    avs_rd(k, arp_avs_ref::AVS_EVT, r, ok);
    if (ok) begin
      check(r == 32'(avs.evt[k]), $sformatf(
            "AVS_EVT[%0d] 0x%08h at the timeout (cycle %0d), expected 0x%08h",
            k,
            r,
            avs.now,
            avs.evt[k]
            ));
    end
    avs_rd(k, arp_avs_ref::AVS_STATUS, r, ok);
    if (ok) begin
      avs.status(k, e, m);
      check(((r ^ e) & m) == 0, $sformatf(
            "AVS_STATUS[%0d] 0x%08h at the timeout (cycle %0d), expected 0x%08h (compared 0x%08h)",
            k,
            r,
            avs.now,
            e,
            m
            ));
    end
    check_irq("at the silent monitor's timeout");
    check(avs.n_rounds[k] == nr && n_mon_req(k) == nq, $sformatf(
          "test error: a round started between the timeout (cycle %0d) and the reads' end (%0d)",
          t_fail,
          avs.now
          ));
    $display("AVS ABANDON %s: AVS_CNT_%0d, AVS_EVT, AVS_STATUS and IRQ_RAW read by cycle %0d",
             name, ml, avs.now);
  endtask

  task pdt_body();
    int unsigned k;
    int unsigned t;
    int unsigned ml;
    int unsigned n0;
    int unsigned nab;
    int unsigned nreq;
    int unsigned nq0;
    int unsigned lim;
    longint      t0;
    longint      t_fail;
    k  = 0;
    t  = NUM_OPP / 2 - 1;
    ml = NUM_ROSC - 1;
    avs_start();
    avs_setup(k, t);
    avs_timing(k, (NUM_ROSC > 1) ? PER_PHONE : PER_BRINGUP, TMO);
    rosc_skew(k, 0, 0);
    lim = avs.period_cycles(k) + 400;
    avs_ctrl(k, 1'b1);
    wait_avs_dec(k, arp_avs_ref::D_BAND, 2, 3 * lim, "rounds with every monitor");
    check_avs(k, "before the abandoned round");
    // The last monitor stops answering; the next round is abandoned by a DVFS request
    ae.rosc[k][ml].never_ack = 1'b1;
    wait_avs_state(k, arp_avs_ref::S_MEASURE, 2 * lim, "the round to abandon");
    // The round's first cycle (the requests high at the pins)
    t0 = avs.t_round_start[k];
    env.wait_cycles(8);
    check(avs.st[k] == arp_avs_ref::S_MEASURE && avs.part[k][ml] && !avs.done[k][ml],
          "test error: the silent monitor is not in the round in progress");
    nab = avs.n_dec[k][arp_avs_ref::D_ABANDON];
    dvfs_req(k, t + 1);
    wait_avs_state(k, arp_avs_ref::S_SUSP, 200, "suspended by the DVFS step");
    check(avs.n_dec[k][arp_avs_ref::D_ABANDON] == nab + 1, $sformatf(
          "%0d rounds abandoned, expected 1 (%s)",
          avs.n_dec[k][arp_avs_ref::D_ABANDON] - nab,
          avs.log_str(
              k
          )
          ));
    check(!avs.failed[k][ml], "the silent monitor failed before its timeout");
    nq0 = n_mon_req(k);
    wait_dvfs(k, 6000, "point t + 1");
    // The timeout: TMO cycles from the abandoned round's start. Its first cycle t0 is the
    // round's cycle 1, so the monitor times out at the end of cycle t0 + TMO - 1 and is failed
    // from cycle t0 + TMO (the test's own count)
    t_fail = t0 + TMO;
    check_before_timeout(k, ml, t_fail);
    n0 = avs.n_tout_out[k];
    env.drv.wait_begin("the silent monitor's timeout");
    for (int i = 0; i < TMO + 100 && !avs.failed[k][ml]; i++) env.wait_cycles(1);
    env.drv.wait_end("the silent monitor's timeout");
    if (!avs.failed[k][ml]) begin
      wait_expired("the silent monitor's timeout after its abandoned round", TMO + 100, avs.log_str(
                   k));
    end
    if (NUM_ROSC > 1) begin
      check(n_mon_req(k) > nq0, $sformatf(
            "test error: no round of the other monitor between the step and the timeout (%s)",
            avs.log_str(
                k
            )
            ));
    end
    check_at_timeout(k, ml, t_fail);
    check(avs.n_tout_out[k] == n0 + 1, $sformatf(
          "%0d timeouts outside a round in progress, expected 1 (%s)",
          avs.n_tout_out[k] - n0,
          avs.log_str(
              k
          )
          ));
    check(avs.cnt_tout[k][ml] && !avs.cnt_valid[k][ml], "AVS_CNT not timed out, valid not clear");
    check(avs.evt[k][arp_avs_ref::E_TIMEOUT], "no timeout event");
    check(env.avs.vif.rosc_req[k][ml] === 1'b1, "the silent monitor's request was withdrawn");
    if (NUM_ROSC > 1) begin
      // The other monitor's rounds went on without the pending monitor, before and after it
      // failed
      check(avs.n_left_out[k] >= 1, $sformatf(
            "no round left the pending monitor out (%s)", avs.log_str(k)));
      wait_avs_dec(k, arp_avs_ref::D_BAND, 2, 3 * lim, "rounds without the failed monitor");
      check(avs.st[k] != arp_avs_ref::S_STOPPED, "STOPPED with a monitor left");
    end else begin
      // No monitor left: STOPPED with the event none
      wait_avs_state(k, arp_avs_ref::S_STOPPED, 50, "STOPPED once the monitor failed");
      check(avs.evt[k][arp_avs_ref::E_NONE], "no event none on entering STOPPED");
      check(avs.n_hold_cyc[k] > 0, "the loop never waited in WAIT with no monitor ready");
    end
    check_avs(k, "the silent monitor failed");
    check_irq("the silent monitor failed");
    // The monitor answers again (its late count discarded); the enable write clears failed
    ae.rosc[k][ml].never_ack = 1'b0;
    n0                       = 0;
    env.drv.wait_begin("the late handshake's end");
    while (avs.hs_open[k][ml] && n0 < 400) begin
      env.wait_cycles(1);
      n0++;
    end
    env.drv.wait_end("the late handshake's end");
    check(!avs.hs_open[k][ml], "the late handshake did not end");
    check(avs.cnt_tout[k][ml] && !avs.cnt_valid[k][ml], "the late count was taken");
    avs_evt_clear(k, 4'hF);
    avs_ctrl(k, 1'b1);
    nreq = ae.rosc[k][ml].n_req;
    wait_avs_dec(k, arp_avs_ref::D_BAND, 2, 3 * lim, "rounds after the re-enable");
    check(!avs.failed[k][ml], "failed not cleared");
    check(ae.rosc[k][ml].n_req > nreq, "the monitor not requested after the re-enable");
    check_avs(k, "re-enabled");
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    avs_finish();
  endtask
endclass
