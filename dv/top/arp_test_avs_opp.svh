// An OPP change with learned offsets (specification: DVFS controller, voltage codes and steps;
// adaptive voltage scaling, effective codes): fast silicon at point t, the loop learns an offset
// of -4 there and is switched off; point t + 1 gets seeded offsets that put its effective code
// above, equal to and below the rail (OPP code + 8 in every case, so an order decided on OPP
// codes would always raise the voltage first). Each change t -> t + 1 -> t must take the order
// of the effective codes: voltage up first only when point t + 1's effective code is above the
// rail, no regulator handshake when it equals the rail, frequency first and voltage down after
// when it is below, each handshake to the effective code (the DVFS reference model follows each
// step), and the clock checker compares every clock of the domain with the rail throughout.
// Finally the loop runs at point t + 1 from its seeded offset to the band.
class arp_test_avs_opp extends arp_test_avs_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned t;
    int          bt;
    int          b1;
    int          et;
    int          ofs[3];
    string       s;
    int unsigned nv;
    k = 0;
    t = NUM_OPP / 2 - 1;
    avs_start();
    avs_setup(k, t);
    bt = int'(src.base(k, t));
    b1 = int'(src.base(k, t + 1));
    rosc_skew(k, 80, 100);
    avs_ctrl(k, 1'b1);
    wait_avs_dec(k, arp_avs_ref::D_BAND, 1, 8 * (avs.period_cycles(k) + 400), "learning at t");
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    et = int'(avs.eff_code(k, t, 8'(bt)));
    check(et == bt - 4, $sformatf("learned code 0x%02h, expected 0x%02h", et, bt - 4));
    // Point t + 1 above, at and below the rail (et)
    ofs = '{et + 2 - b1, et - b1, et - 2 - b1};
    foreach (ofs[j]) begin
      string exp_up;
      string exp_dn;
      avs_ofs(k, t + 1, ofs[j]);
      void'(steps(k));
      nv = env.drv.vreg[k].n_req;
      dvfs_go(k, t + 1, $sformatf("to t + 1, offset %0d", ofs[j]));
      s = steps(k);
      exp_up = (j == 0) ? $sformatf("V%0d F%0d", t + 1, t + 1) :
          ((j == 1) ? $sformatf("F%0d V%0d", t + 1, t + 1) : $sformatf("F%0d V%0d", t + 1, t + 1));
      check(s == exp_up, $sformatf(
            "offset %0d: steps to t + 1 '%s', expected '%s'", ofs[j], s, exp_up));
      check(env.drv.vreg[k].rail == 8'(b1 + ofs[j]), $sformatf(
            "rail at 0x%02h at t + 1, expected its effective code 0x%02h",
            env.drv.vreg[k].rail,
            b1 + ofs[j]
            ));
      check((env.drv.vreg[k].n_req - nv) == ((j == 1) ? 0 : 1), $sformatf(
            "offset %0d: %0d regulator handshakes, expected %0d",
            ofs[j],
            env.drv.vreg[k].n_req - nv,
            (j == 1) ? 0 : 1
            ));
      nv = env.drv.vreg[k].n_req;
      dvfs_go(k, t, "back to t");
      s = steps(k);
      exp_dn = (j == 0) ? $sformatf("F%0d V%0d", t, t) :
          ((j == 1) ? $sformatf("F%0d V%0d", t, t) : $sformatf("V%0d F%0d", t, t));
      check(s == exp_dn, $sformatf(
            "offset %0d: steps back to t '%s', expected '%s'", ofs[j], s, exp_dn));
      check(env.drv.vreg[k].rail == 8'(et), $sformatf(
            "rail at 0x%02h back at t, expected its learned code 0x%02h", env.drv.vreg[k].rail, et
            ));
    end
    // The loop at t + 1 from the last seeded offset
    dvfs_go(k, t + 1, "to t + 1 for the loop");
    avs_ctrl(k, 1'b1);
    wait_avs_dec(k, arp_avs_ref::D_BAND, 1, 16 * (avs.period_cycles(k) + 400), "loop at t + 1");
    check_avs(k, "loop at t + 1");
    avs_ctrl(k, 1'b0);
    wait_avs_state(k, arp_avs_ref::S_OFF, 3000, "loop off");
    check_irq("end");
    avs_finish();
  endtask
endclass
