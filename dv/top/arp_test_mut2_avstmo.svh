// AVS monitor timeout 0 (specification: AVS_TIMING [31:16] monitor timeout, cycles, 0 none;
// MEASURE: a monitor times out only when the timeout is non-zero): with the timeout written 0 a
// first round decides inside the band; then the last monitor answers 600 cycles after its
// request (past the timeout field's reset value of 256 cycles) and the round waits for it:
// AVS_CNT_m valid with its count and not timed out, no timeout event, no failed monitor, and the
// round decides inside the band. The reference models check the registers, the loop states and
// the handshakes.
class arp_test_mut2_avstmo extends arp_test_avs_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned t;
    int unsigned ml;
    localparam int unsigned LATE = 600;
    k  = 0;
    t  = NUM_OPP / 2;
    ml = NUM_ROSC - 1;
    avs_start();
    avs_setup(k, t);
    // A long period (24 x 16 cycles), the timeout 0: none
    avs_timing(k, 24, 0);
    avs_ctrl(k, 1'b1);
    wait_avs_dec(k, arp_avs_ref::D_BAND, 1, 3 * (avs.period_cycles(k) + 400), "first round");
    check(avs.cnt_valid[k][ml], "the monitor's first count not captured");
    check_avs(k, "first round");
    // The last monitor answers LATE cycles after its request
    ae.rosc[k][ml].late_ns = LATE * AON_PERIOD_PS / 1000;
    wait_avs_dec(k, arp_avs_ref::D_BAND, 1, 2 * (avs.period_cycles(k) + LATE + 400),
                 "the round with the late answer");
    check(avs.n_evt[k][arp_avs_ref::E_TIMEOUT] == 0, "a timeout event with the timeout 0");
    check(avs.cnt_valid[k][ml] && !avs.cnt_tout[k][ml],
          "the late monitor's AVS_CNT not valid, or timed out, with the timeout 0");
    check_avs(k, "after the late answer");
    ae.rosc[k][ml].late_ns = 0;
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    check(avs.n_steps[k] == 0, "a step in rounds inside the band");
    check_avs(k, "loop off");
    check_irq("loop off");
    avs_finish();
  endtask
endclass
