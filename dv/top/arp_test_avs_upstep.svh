// Programmable up step (specification: adaptive voltage scaling, decision; AVS_CTRL [5:4]), a
// feature the specification added last: slow silicon that needs 10 codes more than the OPP code,
// vmax 5 codes above it. Up step 2 codes: steps to +2, +4, then +5 (clamped onto vmax, event
// bound), then limit; the loop off, the offset seeded back to 0, up step 4 codes (field 2): +4,
// then +5 (clamped, bound); then field 3 (also 4 codes) from 0 again. The down step stays one
// code: fast silicon afterwards steps down one code per round. Codes at the regulator pins, the
// number of steps and the registers against the models and the test's own calculation.
class arp_test_avs_upstep extends arp_test_avs_base;
  function new(arp_env env, string name);
    super.new(env, name);
    new_feats = 1'b1;
  endfunction

  task run_case(int unsigned k, int unsigned t, int b, int unsigned field, int unsigned up,
                string what);
    int          code;
    int unsigned steps;
    int unsigned n0;
    n0 = avs.n_steps[k];
    converge(b, -150, up, b - 16, b + 5, code, steps);
    check(code == b + 5, "test error: the case does not end at vmax");
    avs_ctrl(k, 1'b1, field);
    wait_avs_dec(k, arp_avs_ref::D_LIMIT, 1, (steps + 4) * (avs.period_cycles(k) + 400), what);
    check(avs.n_steps[k] - n0 == steps, $sformatf(
          "%s: %0d steps, expected %0d (%s)", what, avs.n_steps[k] - n0, steps, avs.log_str(k)));
    check(env.drv.vreg[k].rail == 8'(code), $sformatf(
          "%s: rail at 0x%02h, expected 0x%02h", what, env.drv.vreg[k].rail, code));
    check_avs(k, what);
    avs_ctrl(k, 1'b0, field);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    avs_ofs(k, t, 0);
    avs_evt_clear(k, 4'hF);
  endtask

  task pdt_body();
    int unsigned k;
    int unsigned t;
    int          b;
    int unsigned n0;
    k = 0;
    t = NUM_OPP / 2;
    avs_start();
    avs_setup(k, t);
    b = int'(src.base(k, t));
    avs_point(k, t, GAIN * b, BAND, b - 16, b + 5);
    rosc_skew(k, -150, -140);
    run_case(k, t, b, 1, 2, "up step 2");
    run_case(k, t, b, 2, 4, "up step 4");
    run_case(k, t, b, 3, 4, "up step field 3");
    // The down step stays one code with up step 4
    rosc_skew(k, 80, 90);
    n0 = avs.n_steps[k];
    avs_ctrl(k, 1'b1, 2);
    wait_avs_dec(k, arp_avs_ref::D_DOWN, 2, 4 * (avs.period_cycles(k) + 400), "down steps");
    avs_ctrl(k, 1'b0, 2);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    check(avs.n_steps[k] - n0 >= 2 && int'(avs.eff_code(k, t, 8'(b)
          )) == b - int'(avs.n_steps[k] - n0), $sformatf(
          "effective code 0x%02h after %0d down steps from 0x%02h",
          avs.eff_code(
              k, t, 8'(b)
          ),
          avs.n_steps[k] - n0,
          b
          ));
    check_avs(k, "down steps");
    check_irq("end");
    avs_finish();
  endtask
endclass
