// AVS convergence (specification: adaptive voltage scaling): DVFS domain 0 at its middle point,
// every point's target the count a nominal monitor gives at its OPP code, band 1.5 codes, vmin
// and vmax 16 codes away. +SILICON=slow: the slowest monitor counts 4.7 codes' worth below
// nominal, so the loop steps up one code per round; otherwise (fast) it counts 5 codes above, so
// the loop steps down one code per round. The test's own calculation gives the number of steps
// and the final code; the loop must reach the band after exactly that many rounds with a step
// plus the in-band round (each round's start, capture, decision and AVS step are checked by the
// AVS reference model, the codes at the regulator pins by the DVFS reference model), the rail
// must carry the final code, the offset must be the difference, no AVS event and no DVFS done
// event may fire, and the AVS registers and IRQ_RAW must match the model.
class arp_test_avs_conv extends arp_test_avs_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned t;
    int          b;
    int          s0;
    int          code;
    int unsigned steps;
    bit          slow;
    string       sil;
    k = 0;
    t = NUM_OPP / 2;
    if (!$value$plusargs("SILICON=%s", sil)) sil = "fast";
    slow = sil == "slow";
    s0   = slow ? -75 : 80;
    avs_start();
    avs_setup(k, t);
    b = int'(src.base(k, t));
    rosc_skew(k, s0, s0 + 40);
    converge(b, s0, 1, b - 16, b + 16, code, steps);
    $display("AVS CONV %s: %s silicon, point %0d code 0x%02h, expected %0d steps to 0x%02h", name,
             sil, t, b, steps, code);
    check(steps >= 4, "test error: fewer than 4 steps expected");
    avs_ctrl(k, 1'b1);
    wait_avs_dec(k, arp_avs_ref::D_BAND, 1, (steps + 3) * (avs.period_cycles(k) + 400),
                 "convergence to the band");
    check(avs.n_rounds[k] == steps + 1, $sformatf(
          "%0d rounds to the band, expected %0d (%s)", avs.n_rounds[k], steps + 1, avs.log_str(k)));
    check(avs.n_steps[k] == steps, $sformatf("%0d AVS steps, expected %0d", avs.n_steps[k], steps));
    check(int'(avs.eff_code(k, t, 8'(b))) == code, $sformatf(
          "effective code 0x%02h, expected 0x%02h", avs.eff_code(k, t, 8'(b)), code));
    check(avs.ofs_int(k, t) == code - b, $sformatf(
          "offset %0d, expected %0d", avs.ofs_int(k, t), code - b));
    check(chk.dvfs.n_avs_steps[k] == steps, $sformatf(
          "%0d AVS steps at the regulator pins, expected %0d", chk.dvfs.n_avs_steps[k], steps));
    check(env.drv.vreg[k].rail == 8'(code), $sformatf(
          "rail at code 0x%02h, expected 0x%02h", env.drv.vreg[k].rail, code));
    check(avs.evt[k] == 4'h0, $sformatf("AVS events 0x%0h, expected none", avs.evt[k]));
    // A further round inside the band changes nothing
    wait_avs_dec(k, arp_avs_ref::D_BAND, 1, 2 * (avs.period_cycles(k) + 400), "second band round");
    check(avs.n_steps[k] == steps, "a step after the band was reached");
    check_avs(k, "converged");
    check_irq("converged");
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 2000, "loop off");
    check_avs(k, "loop off");
    avs_finish();
  endtask
endclass
