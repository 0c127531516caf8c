// Regulator timeout to FAULT and clear (specification: DVFS controller, regulator handshake):
// a regulator that never acknowledges a raise: after the timeout the domain is in FAULT with the
// fault event, the request and code held, the frequency unchanged and no step started even on a
// new request; DVFS_CMD fault clear releases the request and re-applies the current frequency
// point, voltage first; the domain then follows requests again. Then the same for a lowering.
class arp_test_dvfs_fault extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task fault_and_clear(int unsigned k, int unsigned to, string what);
    int unsigned       n;
    logic        [7:0] code;
    env.drv.vreg[k].never_ack = 1'b1;
    dvfs_req(k, to);
    n = 0;
    while (chk.dvfs.st[k] != arp_dvfs_ref::S_FAULT && n < 3000) begin
      env.wait_cycles(1);
      n++;
    end
    check(chk.dvfs.st[k] == arp_dvfs_ref::S_FAULT, $sformatf("%s: no FAULT", what));
    code = env.pmu_vif.vreg_code[k];
    // A new request in FAULT starts nothing; the request and code are held
    dvfs_req(k, 0);
    env.wait_cycles(300);
    check(env.pmu_vif.vreg_req[k] === 1'b1 && env.pmu_vif.vreg_code[k] == code, $sformatf(
          "%s: regulator request or code not held in FAULT", what));
    chk.check_regs({what, ": in FAULT"});
    void'(steps(k));
    env.drv.vreg[k].never_ack = 1'b0;
    dvfs_clear_fault(k);
    wait_dvfs(k, 6000, {what, ": after the clear"});
    chk.check_regs({what, ": cleared"});
  endtask

  task pdt_body();
    for (int k = 0; k < NUM_DVFS; k++) begin
      dvfs_setup(k, 8'h10, 4, 150);
      dvfs_go(k, 1, "start point");
      // A raise that times out
      fault_and_clear(k, NUM_OPP - 1, $sformatf("DVFS %0d raise", k));
      dvfs_evt_clear(k, 2'b11);
      // Then a normal transition
      dvfs_go(k, NUM_OPP - 1, "after the first fault");
      // A lowering that times out (the frequency is already the lower point's)
      fault_and_clear(k, 1, $sformatf("DVFS %0d lowering", k));
      dvfs_go(k, NUM_OPP / 2, "after the second fault");
    end
  endtask
endclass
