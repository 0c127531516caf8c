// The governor under a thermal cap and an emergency (specification: DVFS governor, request
// path: the caps and the emergency apply to its requests; thermal manager): every sensor warm,
// so DVFS domain 0 is capped at its warm cap; selected, busy: the governor's requests take the
// requested index to the top point while the effective target stays at the cap (the DVFS and
// thermal reference models follow both); idle: it comes down again. Then the emergency by
// TH_TRIG (no domain masked): the domain goes to point 0 while the governor's requests go on
// changing the requested index, and the trip follows; the governor is held by nothing but FAULT.
class arp_test_gov_therm extends arp_test_gov_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned wcap;
    int unsigned n;
    k    = 0;
    wcap = NUM_OPP / 2;
    avs_start();
    gov_setup(k);
    therm_setup(all_sensors(), 0, 40, 400, 550, 500, 600, 1000);
    n = 0;
    while (chk.therm.cap_k[k] != wcap && n < 4000) begin
      env.wait_cycles(1);
      n++;
    end
    check(chk.therm.cap_k[k] == wcap, $sformatf(
          "cap %0d, expected the warm cap %0d", chk.therm.cap_k[k], wcap));
    gov_hyst(k, 1, 1);
    gov_ctrl(k, 1'b1, 1'b1, 1'b0, 0);
    busy_next(k, 100);
    wait_req(k, NUM_OPP - 1, NUM_OPP + 1, "requests above the cap");
    wait_dvfs(k, 6000, "capped");
    check(chk.dvfs.eff(k) == wcap, $sformatf(
          "effective target %0d, expected the cap %0d", chk.dvfs.eff(k), wcap));
    check_gov(k, "capped");
    busy_next(k, 0);
    wait_req(k, wcap - 1, NUM_OPP + 1, "down below the cap");
    wait_dvfs(k, 6000, "below the cap");
    // Emergency: point 0 whatever the governor requests
    busy_next(k, 100);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_EMG_MASK), 32'h0);
    chk.uwr(chk.regs.th_addr(arp_pdt_regs::TH_TRIG), arp_pdt_regs::TH_TRIG_KEY);
    chk.therm.start_emergency(1'b1);
    n = 0;
    while (env.pmu_vif.thermtrip !== 1'b1 && n < 8000) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.pmu_vif.thermtrip === 1'b1, "no trip after the emergency");
    n = gov.n_req[k];
    wait_windows(k, 2, "windows in the emergency");
    check(gov.n_req[k] > n, "no governor request in the emergency");
    wait_dvfs(k, 6000, "point 0 in the emergency");
    check(chk.dvfs.volt[k] == 0 && chk.dvfs.freq[k] == 0, "not at point 0 in the emergency");
    check_gov(k, "emergency");
    check_irq("end");
    avs_finish();
  endtask
endclass
