// Software override of the governor (specification: DVFS governor, request path; DVFS_REQ):
// with the governor selected (and its windows idle between the thresholds) DVFS_REQ writes are
// accepted and ignored: the requested index and the domain's point stay, and nothing appears on
// the request path (the governor reference model fails on any request it did not decide).
// Deselected, the governor still measures (GOV_STATUS valid, utilization) but decides nothing
// (run counts zero, GOV_DECS zero) even with every input busy, and DVFS_REQ drives the
// requested index again. Changing select leaves the requested index as it is. Hold in FAULT:
// the governor's request raises the voltage and the regulator never answers, so the controller
// enters FAULT; window ends in FAULT make no decision and clear both runs (GOV_STATUS hold) while
// windows and utilization go on; after the fault clear the domain recovers.
class arp_test_gov_sw extends arp_test_gov_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned        k;
    int unsigned        n;
    logic        [31:0] n0;
    k = 0;
    avs_start();
    gov_setup(k);
    dvfs_go(k, 1, "point 1");
    busy_next(k, 50);
    gov_ctrl(k, 1'b1, 1'b1, 1'b0, 0);
    wait_windows(k, 1, "selected, between the thresholds");
    sw_req(k, NUM_OPP - 1);
    sw_req(k, 0);
    sw_req(k, 2);
    env.wait_cycles(400);
    check(chk.dvfs.req[k] == 1 && env.avs.vif.cur_opp[k] == 4'd1, $sformatf(
          "requested index %0d after ignored DVFS_REQ writes, expected 1", env.avs.vif.cur_opp[k]));
    wait_dvfs(k, 6000, "point 1 kept");
    check_gov(k, "writes ignored");
    // Deselected: measures, decides nothing, DVFS_REQ works
    gov_ctrl(k, 1'b1, 1'b0, 1'b0, 0);
    busy_windows(k, 100, 3, "busy windows deselected");
    check(gov.n_req[k] == 0 && gov.decs(k) == 0, "a governor decision while deselected");
    check_gov(k, "deselected");
    sw_req(k, 2);
    wait_dvfs(k, 6000, "point 2 by DVFS_REQ");
    // Select again: the requested index stays until the governor decides
    busy_next(k, 50);
    gov_ctrl(k, 1'b1, 1'b1, 1'b0, 0);
    wait_windows(k, 2, "selected again");
    check(env.avs.vif.cur_opp[k] == 4'd2, "select changed the requested index");
    check_gov(k, "selected again");
    // Hold in FAULT
    env.drv.vreg[k].never_ack = 1'b1;
    gov_hyst(k, 1, 1);
    busy_next(k, 100);
    n = 0;
    while (chk.dvfs.st[k] != arp_dvfs_ref::S_FAULT && n < 4 * gov.win_len(
        k
    ) + 2000) begin
      env.wait_cycles(1);
      n++;
    end
    check(chk.dvfs.st[k] == arp_dvfs_ref::S_FAULT, "the controller did not enter FAULT");
    n0 = gov.decs(k);
    wait_windows(k, 3, "windows in FAULT");
    check(gov.decs(k) == n0 && gov.n_dec[k][arp_gov_ref::G_HOLD] >= 3, $sformatf(
          "decisions in FAULT (%0d hold windows)", gov.n_dec[k][arp_gov_ref::G_HOLD]));
    check_gov(k, "held in FAULT");
    gov_ctrl(k, 1'b1, 1'b0, 1'b0, 0);
    env.drv.vreg[k].never_ack = 1'b0;
    dvfs_clear_fault(k);
    wait_dvfs(k, 8000, "recovered after the fault clear");
    check_irq("end");
    gov_ctrl(k, 1'b0, 1'b0, 1'b0, 0);
    avs_finish();
  endtask
endclass
