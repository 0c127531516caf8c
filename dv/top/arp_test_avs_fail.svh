// Failed monitors, monitor enables, ready monitors and STOPPED (specification: adaptive voltage
// scaling, WAIT, MEASURE and the loop states; AVS_CTRL [15:8], AVS_CNT_m [18], AVS_EVT [3]).
// Phone: monitor 1 disabled by its enable takes no part (its request never rises) while monitor
// 0 runs the loop; enabled again, then it stops answering: it times out, is marked failed and
// left out, and the loop goes on with monitor 0 (rounds start although the failed monitor's
// request is still high); then monitor 0 stops answering too: it fails, no monitor is left,
// STOPPED with the event none. Bring-up (one monitor): its enable written 0 gives STOPPED and
// none at once; enabled again the loop runs; then it stops answering: failed, STOPPED, none. On
// both: an AVS_CTRL write with the enables 1 while every monitor's late handshake is still
// pending clears failed; no monitor is ready, so the loop waits in WAIT with the period counted
// and starts no round; the last monitor answers (its late count discarded) and the round starts
// at the edge after its first ready cycle with it alone (the reference model checks the cycle);
// on Phone monitor 0, still pending, is left out of the rounds, then answers and joins them.
class arp_test_avs_fail extends arp_test_avs_base;
  function new(arp_env env, string name);
    super.new(env, name);
    new_feats = 1'b1;
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned t;
    int unsigned n0;
    int unsigned m1;
    int unsigned nr  [NUM_ROSC];
    int unsigned lim;
    localparam int unsigned TMO = 60;
    k  = 0;
    t  = NUM_OPP / 2;
    m1 = NUM_ROSC - 1;
    avs_start();
    avs_setup(k, t);
    avs_timing(k, 4, TMO);
    rosc_skew(k, 0, 0);
    // A round of the stimulus: the period, the timeout and the handshakes
    lim = avs.period_cycles(k) + TMO + 400;
    if (NUM_ROSC > 1) begin
      // Monitor 1 disabled: monitor 0 alone
      avs_ctrl(k, 1'b1, 0, 8'h01);
      wait_avs_dec(k, arp_avs_ref::D_BAND, 2, 3 * lim, "rounds with monitor 1 disabled");
      check(ae.rosc[k][m1].n_req == 0, "monitor 1 requested while disabled");
      check_avs(k, "monitor 1 disabled");
      avs_ctrl(k, 1'b1, 0, 8'hFF);
      wait_avs_dec(k, arp_avs_ref::D_BAND, 1, 3 * lim, "rounds with both monitors");
      check(ae.rosc[k][m1].n_req > 0, "monitor 1 not requested once enabled");
      // Monitor 1 stops answering: failed; the loop goes on with monitor 0
      ae.rosc[k][m1].never_ack = 1'b1;
      wait_avs_dec(k, arp_avs_ref::D_TIMEOUT, 1, 3 * lim, "monitor 1 timeout");
      check(avs.failed[k][m1], "monitor 1 not failed after its timeout");
      wait_avs_dec(k, arp_avs_ref::D_BAND, 2, 4 * lim, "rounds without the failed monitor");
      check_avs(k, "monitor 1 failed");
      ae.rosc[k][0].never_ack = 1'b1;
    end else begin
      // The only monitor disabled: STOPPED at once
      avs_ctrl(k, 1'b1, 0, 8'h00);
      wait_avs_state(k, arp_avs_ref::S_STOPPED, 200, "STOPPED with no monitor enabled");
      check_avs(k, "no monitor enabled");
      avs_ctrl(k, 1'b1, 0, 8'hFF);
      wait_avs_dec(k, arp_avs_ref::D_BAND, 2, 3 * lim, "rounds with the monitor enabled again");
      ae.rosc[k][0].never_ack = 1'b1;
    end
    // The last monitor fails: STOPPED, event none
    wait_avs_state(k, arp_avs_ref::S_STOPPED, 3 * lim, "STOPPED with every monitor failed");
    check(avs.evt[k][arp_avs_ref::E_NONE], "no event none on entering STOPPED");
    check(avs.evt[k][arp_avs_ref::E_TIMEOUT], "no timeout event");
    env.wait_cycles(avs.period_cycles(k) * 3);
    check(avs.st[k] == arp_avs_ref::S_STOPPED, "left STOPPED with no monitor");
    check_avs(k, "STOPPED");
    check_irq("STOPPED");
    // Enabled again while every monitor's late handshake is pending: failed cleared, none ready,
    // so the loop waits in WAIT (count held) and starts no round
    for (int m = 0; m < NUM_ROSC; m++) begin
      check(avs.hs_open[k][m], $sformatf(
            "test error: monitor %0d's handshake not pending before the re-enable", m));
      nr[m] = ae.rosc[k][m].n_req;
    end
    avs_evt_clear(k, 4'hF);
    n0 = avs.n_rounds[k];
    avs_ctrl(k, 1'b1, 0, 8'hFF);
    wait_avs_state(k, arp_avs_ref::S_WAIT, 200, "WAIT after the re-enable");
    env.wait_cycles(3 * avs.period_cycles(k));
    for (int m = 0; m < NUM_ROSC; m++) check(!avs.failed[k][m], "failed not cleared");
    check(avs.st[k] == arp_avs_ref::S_WAIT && avs.hold_run[k] > 0, $sformatf(
          "not waiting in WAIT with the period counted and no monitor ready (%s, %0d cycles held)",
          avs.st[k].name(),
          avs.hold_run[k]
          ));
    check(avs.n_rounds[k] == n0, "a round started with no monitor ready");
    for (int m = 0; m < NUM_ROSC; m++) begin
      check(ae.rosc[k][m].n_req == nr[m], $sformatf(
            "monitor %0d requested again before its handshake ended", m));
    end
    // The last monitor answers: its late count is discarded, its handshake ends and the round
    // starts with it alone (the others still pending are left out)
    n0                       = avs.n_hold_start[k];
    ae.rosc[k][m1].never_ack = 1'b0;
    wait_avs_dec(k, arp_avs_ref::D_BAND, 2, 3 * lim, "rounds once the last monitor is ready");
    check(avs.n_hold_start[k] == n0 + 1, $sformatf(
          "%0d rounds started after a hold in WAIT, expected 1 (%s)",
          avs.n_hold_start[k] - n0,
          avs.log_str(
              k
          )
          ));
    check(ae.rosc[k][m1].n_req > nr[m1], "the ready monitor was not requested");
    if (NUM_ROSC > 1) begin
      check(ae.rosc[k][0].n_req == nr[0], "monitor 0 requested while its handshake was pending");
      check(avs.n_left_out[k] >= 2, $sformatf(
            "%0d rounds left the pending monitor 0 out, expected 2 or more", avs.n_left_out[k]));
      check_avs(k, "monitor 0 pending");
      // Monitor 0 answers: it joins the next round
      ae.rosc[k][0].never_ack = 1'b0;
      n0                      = avs.n_left_out[k];
      wait_avs_dec(k, arp_avs_ref::D_BAND, 3, 4 * lim, "rounds with both monitors again");
      check(ae.rosc[k][0].n_req > nr[0], "monitor 0 not requested once ready");
      check(avs.n_left_out[k] <= n0 + 1, "monitor 0 left out once ready");
    end
    check_avs(k, "re-enabled");
    check_irq("re-enabled");
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    avs_finish();
  endtask
endclass
