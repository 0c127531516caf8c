// AVS suspended across a DVFS step (specification: adaptive voltage scaling, suspension; DVFS
// controller, AVS step): fast silicon at point t with slow monitors (each answers 40 to 50 model
// cycles after its request), the loop stepping down. A DVFS request to point t + 1 while a round
// is in flight abandons it (no decision; the handshakes complete and their counts are recorded),
// the loop is SUSPENDED during the step and starts no round, the step applies point t + 1's
// effective code (its offset seeded to -2 beforehand, so it differs from the OPP code) voltage
// first, and the first round after it starts one full period after the domain settles (the
// reference model times every round start). Then back to point t, which keeps the offset it
// learned, and the loop converges at each point in turn.
class arp_test_avs_susp extends arp_test_avs_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned       k;
    int unsigned       t;
    int unsigned       n;
    int                bt;
    int                b1;
    logic        [7:0] e_t;
    k = 0;
    t = NUM_OPP / 2 - 1;
    avs_start();
    avs_setup(k, t);
    bt = int'(src.base(k, t));
    b1 = int'(src.base(k, t + 1));
    avs_ofs(k, t + 1, -2);
    rosc_skew(k, 80, 100);
    for (int m = 0; m < NUM_ROSC; m++) begin
      ae.rosc[k][m].lat_min = 40;
      ae.rosc[k][m].lat_max = 50;
    end
    avs_ctrl(k, 1'b1);
    wait_avs_dec(k, arp_avs_ref::D_DOWN, 1, 3 * (avs.period_cycles(k) + 400), "a first step down");
    // Into the next round's MEASURE, then the DVFS request
    wait_avs_state(k, arp_avs_ref::S_MEASURE, 2 * (avs.period_cycles(k) + 400), "a round");
    env.wait_cycles(4);
    dvfs_req(k, t + 1);
    wait_avs_state(k, arp_avs_ref::S_SUSP, 200, "suspended by the DVFS step");
    check(avs.n_dec[k][arp_avs_ref::D_ABANDON] == 1, $sformatf(
          "%0d abandoned rounds, expected 1 (%s)",
          avs.n_dec[k][arp_avs_ref::D_ABANDON],
          avs.log_str(
              k
          )
          ));
    wait_dvfs(k, 6000, "point t + 1");
    check(env.drv.vreg[k].rail == 8'(b1 - 2), $sformatf(
          "rail at 0x%02h after the step, expected point t + 1's effective code 0x%02h",
          env.drv.vreg[k].rail,
          b1 - 2
          ));
    wait_avs_dec(k, arp_avs_ref::D_BAND, 1, 12 * (avs.period_cycles(k) + 600),
                 "convergence at point t + 1");
    e_t = avs.eff_code(k, t, 8'(bt));
    check(e_t < 8'(bt), "point t did not keep its learned offset");
    check_avs(k, "at point t + 1");
    // Back to point t: its learned effective code applied by the step
    dvfs_req(k, t);
    wait_dvfs(k, 6000, "back at point t");
    check(env.drv.vreg[k].rail <= e_t, $sformatf(
          "rail at 0x%02h back at point t, expected its learned code 0x%02h or below",
          env.drv.vreg[k].rail,
          e_t
          ));
    wait_avs_dec(k, arp_avs_ref::D_BAND, 1, 12 * (avs.period_cycles(k) + 600),
                 "convergence at point t");
    check_avs(k, "back at point t");
    check_irq("end");
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    n = chk.dvfs.n_done[k];
    env.wait_cycles(100);
    check(chk.dvfs.n_done[k] == n, "a done event without a DVFS step");
    avs_finish();
  endtask
endclass
