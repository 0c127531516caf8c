// Failed monitors, monitor enables and STOPPED (specification: adaptive voltage scaling,
// MEASURE and the loop states; AVS_CTRL [15:8], AVS_CNT_m [18], AVS_EVT [3]), features the
// specification added last. Phone: monitor 1 disabled by its enable takes no part (its request
// never rises) while monitor 0 runs the loop; enabled again, then it stops answering: it times
// out, is marked failed and left out, and the loop goes on with monitor 0 (rounds start although
// the failed monitor's request is still high); then monitor 0 stops answering too: it fails, no
// monitor is left, STOPPED with the event none. Bring-up (one monitor): its enable written 0
// gives STOPPED and none at once; enabled again the loop runs; then it stops answering: failed,
// STOPPED, none. On both: the monitors answer again, an AVS_CTRL write with the enables 1
// clears failed, and the loop leaves STOPPED and runs rounds again with every monitor.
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
    localparam int unsigned TMO = 60;
    k  = 0;
    t  = NUM_OPP / 2;
    m1 = NUM_ROSC - 1;
    avs_start();
    avs_setup(k, t);
    avs_timing(k, 4, TMO);
    rosc_skew(k, 0, 0);
    if (NUM_ROSC > 1) begin
      // Monitor 1 disabled: monitor 0 alone
      avs_ctrl(k, 1'b1, 0, 8'h01);
      wait_avs_dec(k, arp_avs_ref::D_BAND, 2, 3 * (avs.period_cycles(k) + 400),
                   "rounds with monitor 1 disabled");
      check(ae.rosc[k][m1].n_req == 0, "monitor 1 requested while disabled");
      check_avs(k, "monitor 1 disabled");
      avs_ctrl(k, 1'b1, 0, 8'hFF);
      wait_avs_dec(k, arp_avs_ref::D_BAND, 1, 3 * (avs.period_cycles(k) + 400),
                   "rounds with both monitors");
      check(ae.rosc[k][m1].n_req > 0, "monitor 1 not requested once enabled");
      // Monitor 1 stops answering: failed; the loop goes on with monitor 0
      ae.rosc[k][m1].never_ack = 1'b1;
      wait_avs_dec(k, arp_avs_ref::D_TIMEOUT, 1, 3 * (avs.period_cycles(k) + 400),
                   "monitor 1 timeout");
      check(avs.failed[k][m1], "monitor 1 not failed after its timeout");
      wait_avs_dec(k, arp_avs_ref::D_BAND, 2, 4 * (avs.period_cycles(k) + 400),
                   "rounds without the failed monitor");
      check_avs(k, "monitor 1 failed");
      ae.rosc[k][0].never_ack = 1'b1;
    end else begin
      // The only monitor disabled: STOPPED at once
      avs_ctrl(k, 1'b1, 0, 8'h00);
      wait_avs_state(k, arp_avs_ref::S_STOPPED, 200, "STOPPED with no monitor enabled");
      check_avs(k, "no monitor enabled");
      avs_ctrl(k, 1'b1, 0, 8'hFF);
      wait_avs_dec(k, arp_avs_ref::D_BAND, 2, 3 * (avs.period_cycles(k) + 400),
                   "rounds with the monitor enabled again");
      ae.rosc[k][0].never_ack = 1'b1;
    end
    // The last monitor fails: STOPPED, event none
    wait_avs_state(k, arp_avs_ref::S_STOPPED, 3 * (avs.period_cycles(k) + 400),
                   "STOPPED with every monitor failed");
    check(avs.evt[k][arp_avs_ref::E_NONE], "no event none on entering STOPPED");
    check(avs.evt[k][arp_avs_ref::E_TIMEOUT], "no timeout event");
    env.wait_cycles(avs.period_cycles(k) * 3);
    check(avs.st[k] == arp_avs_ref::S_STOPPED, "left STOPPED with no monitor");
    check_avs(k, "STOPPED");
    check_irq("STOPPED");
    // Re-enable: the monitors answer again (their pending handshakes end), failed cleared
    for (int m = 0; m < NUM_ROSC; m++) ae.rosc[k][m].never_ack = 1'b0;
    env.wait_cycles(100);
    avs_evt_clear(k, 4'hF);
    n0 = avs.n_rounds[k];
    avs_ctrl(k, 1'b1, 0, 8'hFF);
    wait_avs_dec(k, arp_avs_ref::D_BAND, 2, 4 * (avs.period_cycles(k) + 400),
                 "rounds after the re-enable");
    for (int m = 0; m < NUM_ROSC; m++) check(!avs.failed[k][m], "failed not cleared");
    check(avs.n_rounds[k] > n0, "no round after the re-enable");
    check_avs(k, "re-enabled");
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    avs_finish();
  endtask
endclass
