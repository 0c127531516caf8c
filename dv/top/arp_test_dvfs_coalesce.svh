// Coalescing of DVFS requests during a transition (specification: DVFS controller, steps): with a
// slow regulator, requests written while a voltage step is in flight replace the pending target;
// the step in flight completes, the next step goes to the latest target, nothing is reordered and
// a superseded target leaves no step. Step lists are the specification's rule applied by hand.
class arp_test_dvfs_coalesce extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task wait_vreq(int unsigned k, bit level);
    int unsigned n;
    n = 0;
    while (env.pmu_vif.vreg_req[k] !== level && n < 2000) begin
      env.wait_cycles(1);
      n++;
    end
    check(env.pmu_vif.vreg_req[k] === level, $sformatf("DVFS %0d: vreg_req_o not %0b", k, level));
  endtask

  task pdt_body();
    int    hi;
    int    mid;
    string got;
    hi  = NUM_OPP - 1;
    mid = NUM_OPP / 2;
    for (int k = 0; k < NUM_DVFS; k++) begin
      dvfs_setup(k, 8'h10, 4, 2000, 300, 320);
      void'(steps(k));
      // Up to hi, then mid and 1 written while the raise to hi is in flight: the raise completes,
      // then the frequency goes straight to 1 and the voltage down to 1
      dvfs_req(k, hi);
      wait_vreq(k, 1'b1);
      env.wait_cycles(30);
      dvfs_req(k, mid);
      env.wait_cycles(30);
      dvfs_req(k, 1);
      wait_dvfs(k, 8000, "coalesced down");
      got = steps(k);
      check(got == $sformatf("V%0d F1 V1", hi), $sformatf(
            "DVFS %0d: steps '%s', expected 'V%0d F1 V1'", k, got, hi));
      // From 1: up to hi, replaced by mid during the raise: raise to hi completes, then the
      // frequency to mid and the voltage down to mid
      dvfs_req(k, hi);
      wait_vreq(k, 1'b1);
      env.wait_cycles(20);
      dvfs_req(k, mid);
      wait_dvfs(k, 8000, "coalesced up");
      got = steps(k);
      check(got == $sformatf("V%0d F%0d V%0d", hi, mid, mid), $sformatf(
            "DVFS %0d: steps '%s', expected 'V%0d F%0d V%0d'", k, got, hi, mid, mid));
      // A request back to the point in use during a raise: the raise completes and the voltage
      // comes back; the frequency never moves
      dvfs_req(k, hi);
      wait_vreq(k, 1'b1);
      env.wait_cycles(20);
      dvfs_req(k, mid);
      wait_dvfs(k, 8000, "request back to the point in use");
      got = steps(k);
      check(got == $sformatf("V%0d V%0d", hi, mid), $sformatf(
            "DVFS %0d: steps '%s', expected 'V%0d V%0d'", k, got, hi, mid));
      chk.check_regs($sformatf("DVFS %0d coalescing", k));
    end
  endtask
endclass
