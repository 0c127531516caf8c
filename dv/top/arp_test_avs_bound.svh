// AVS bounds (specification: adaptive voltage scaling, decision and events): slow silicon with
// the point's vmax three codes above its OPP code: three steps up, the third onto vmax with the
// event bound (once), then the event limit in every later round with no change; then, the loop
// off, the offset seeded back to 0 and vmin two codes below the OPP code, fast silicon: two steps
// down, the second onto vmin with the event bound, then rounds at vmin with no change and no
// event. The steps, codes at the regulator pins, events, registers and IRQ_RAW against the
// models and the test's own calculation.
class arp_test_avs_bound extends arp_test_avs_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned t;
    int          b;
    int          code;
    int unsigned steps;
    int unsigned n0;
    k = 0;
    t = NUM_OPP / 2;
    avs_start();
    avs_setup(k, t);
    b = int'(src.base(k, t));
    // vmax
    avs_point(k, t, GAIN * b, BAND, b - 16, b + 3);
    rosc_skew(k, -75, -60);
    converge(b, -75, 1, b - 16, b + 3, code, steps);
    check(code == b + 3 && steps == 3, "test error: vmax case not 3 steps to vmax");
    avs_ctrl(k, 1'b1);
    wait_avs_dec(k, arp_avs_ref::D_LIMIT, 3, (steps + 5) * (avs.period_cycles(k) + 400),
                 "three rounds at vmax");
    check(avs.n_steps[k] == steps, $sformatf(
          "%0d steps to vmax, expected %0d", avs.n_steps[k], steps));
    check(avs.n_evt[k][arp_avs_ref::E_BOUND] == 1, $sformatf(
          "%0d bound events going up, expected 1", avs.n_evt[k][arp_avs_ref::E_BOUND]));
    check(avs.n_dec[k][arp_avs_ref::D_BOUND_UP] == 1, "the step onto vmax not seen");
    check(env.drv.vreg[k].rail == 8'(b + 3), $sformatf(
          "rail at 0x%02h, expected vmax 0x%02h", env.drv.vreg[k].rail, b + 3));
    check(avs.evt[k] == 4'b0101, $sformatf("AVS_EVT 0x%0h, expected limit and bound", avs.evt[k]));
    check_avs(k, "at vmax");
    check_irq("at vmax");
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    avs_evt_clear(k, 4'hF);
    // vmin
    avs_ofs(k, t, 0);
    avs_point(k, t, GAIN * b, BAND, b - 2, b + 16);
    rosc_skew(k, 80, 120);
    n0 = avs.n_steps[k];
    // The first round measures at the rail the vmax case left (b + 3), from effective code b
    converge(b, 80, 1, b - 2, b + 16, code, steps);
    check(code == b - 2 && steps == 2, "test error: vmin case not 2 steps to vmin");
    avs_ctrl(k, 1'b1);
    wait_avs_dec(k, arp_avs_ref::D_AT_VMIN, 2, (steps + 5) * (avs.period_cycles(k) + 400),
                 "two rounds at vmin");
    check(avs.n_steps[k] - n0 == steps, $sformatf(
          "%0d steps to vmin, expected %0d", avs.n_steps[k] - n0, steps));
    check(avs.n_dec[k][arp_avs_ref::D_BOUND_DN] == 1, "the step onto vmin not seen");
    check(env.drv.vreg[k].rail == 8'(b - 2), $sformatf(
          "rail at 0x%02h, expected vmin 0x%02h", env.drv.vreg[k].rail, b - 2));
    check(avs.evt[k] == 4'b0100, $sformatf("AVS_EVT 0x%0h, expected bound only", avs.evt[k]));
    check_avs(k, "at vmin");
    check_irq("at vmin");
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    avs_finish();
  endtask
endclass
