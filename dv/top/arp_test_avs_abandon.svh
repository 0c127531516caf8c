// A monitor that stops answering in a round that is then abandoned (specification: adaptive
// voltage scaling, WAIT, MEASURE and DECIDE): the loop runs at point t with a monitor timeout of
// TMO cycles, longer than a DVFS step and a period together; the last monitor stops answering,
// and a DVFS request to point t + 1 in that round's MEASURE abandons it (no decision). The
// monitor's timeout runs on from the round's start: it fails at the round's cycle TMO (event
// timeout, AVS_CNT_m timed out and failed set, valid clear; the reference model times it) with
// its request still high. Phone: the other monitor's rounds start without it while its
// handshake is pending (it never holds a round) and the loop goes on with the other monitor
// after it failed. Bring-up (one monitor): no monitor is ready after the step, so the loop waits
// in WAIT with the period counted until the monitor fails, then enters STOPPED with the event
// none. On both the monitor then answers, an AVS_CTRL write clears failed and the loop runs
// rounds with every monitor.
class arp_test_avs_abandon extends arp_test_avs_base;
  function new(arp_env env, string name);
    super.new(env, name);
    new_feats = 1'b1;
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned t;
    int unsigned ml;
    int unsigned n0;
    int unsigned nab;
    int unsigned nreq;
    int unsigned lim;
    localparam int unsigned TMO = 1500;
    k  = 0;
    t  = NUM_OPP / 2 - 1;
    ml = NUM_ROSC - 1;
    avs_start();
    avs_setup(k, t);
    avs_timing(k, 4, TMO);
    rosc_skew(k, 0, 0);
    lim = avs.period_cycles(k) + 400;
    avs_ctrl(k, 1'b1);
    wait_avs_dec(k, arp_avs_ref::D_BAND, 2, 3 * lim, "rounds with every monitor");
    check_avs(k, "before the abandoned round");
    // The last monitor stops answering; the next round is abandoned by a DVFS request
    ae.rosc[k][ml].never_ack = 1'b1;
    wait_avs_state(k, arp_avs_ref::S_MEASURE, 2 * lim, "the round to abandon");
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
    wait_dvfs(k, 6000, "point t + 1");
    // The timeout: TMO cycles from the abandoned round's start
    n0 = avs.n_tout_out[k];
    env.drv.wait_begin("the silent monitor's timeout");
    for (int i = 0; i < TMO + 100 && !avs.failed[k][ml]; i++) env.wait_cycles(1);
    env.drv.wait_end("the silent monitor's timeout");
    if (!avs.failed[k][ml]) begin
      wait_expired("the silent monitor's timeout after its abandoned round", TMO + 100, avs.log_str(
                   k));
    end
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
