// AVS monitor timeout (specification: adaptive voltage scaling, MEASURE; AVS_CNT_m): a first
// round with every monitor answering (inside the band); then the last monitor answers about
// twice the timeout late: at the round's timeout cycle the event timeout, AVS_CNT_m timed out
// set and valid clear with its count unchanged; the request stays high until the late
// acknowledge (never withdrawn; the reference model fails on a request that falls without its
// acknowledge), whose count is dropped; the round makes no decision. Phone: the monitor answers
// in time again, the next round starts one period after the round with the timeout ended and
// decides; Bring-up (one monitor): the loop is switched off before its next round. The failed
// bit, the STOPPED state and the none event that follow a timeout in the specification are tested
// by avs_fail.
class arp_test_avs_timeout extends arp_test_avs_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned        k;
    int unsigned        t;
    int unsigned        ml;
    int unsigned        n;
    logic        [15:0] c0;
    localparam int unsigned TMO = 60;
    k  = 0;
    t  = NUM_OPP / 2;
    ml = NUM_ROSC - 1;
    avs_start();
    avs_setup(k, t);
    // A long period: the late handshake ends well before the next round
    avs_timing(k, 24, TMO);
    avs_ctrl(k, 1'b1);
    wait_avs_dec(k, arp_avs_ref::D_BAND, 1, 3 * (avs.period_cycles(k) + 400), "first round");
    c0 = avs.cnt_val[k][ml];
    check(avs.cnt_valid[k][ml], "test error: the monitor's first count not captured");
    check_avs(k, "first round");
    // The monitor answers 2 x TMO cycles after its request
    ae.rosc[k][ml].late_ns = 2 * TMO * AON_PERIOD_PS / 1000;
    ae.rosc[k][ml].skew    = 200;
    wait_avs_dec(k, arp_avs_ref::D_TIMEOUT, 1, 2 * (avs.period_cycles(k) + 400), "the timeout");
    check(avs.n_evt[k][arp_avs_ref::E_TIMEOUT] == 1, "no timeout event");
    check(avs.cnt_tout[k][ml] && !avs.cnt_valid[k][ml] && avs.cnt_val[k][ml] == c0,
          "AVS_CNT not timed out with its count kept");
    check(env.avs.vif.rosc_req[k][ml] === 1'b1, "the timed-out request did not stay high");
    // The late acknowledge ends the handshake
    n = 0;
    while (avs.hs_open[k][ml] && n < 4 * TMO) begin
      env.wait_cycles(1);
      n++;
    end
    check(!avs.hs_open[k][ml], "the late handshake did not end");
    check(avs.cnt_val[k][ml] == c0, "the late count was taken");
    if (NUM_ROSC > 1) begin
      // The monitor answers in time again and is enabled again (which clears its failed bit in
      // the specification): the next round starts one period after the round with the timeout
      // ended (the reference model times it) and decides with both monitors
      ae.rosc[k][ml].late_ns = 0;
      ae.rosc[k][ml].skew    = 0;
      avs_ctrl(k, 1'b1);
      wait_avs_dec(k, arp_avs_ref::D_BAND, 1, 2 * (avs.period_cycles(k) + 400),
                   "the round after the timeout");
    end
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    check(avs.n_steps[k] == 0, "a step in a round with a timeout");
    check_avs(k, "after the timeout");
    check_irq("after the timeout");
    ae.rosc[k][ml].late_ns = 0;
    avs_finish();
  endtask
endclass
