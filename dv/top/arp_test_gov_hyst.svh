// Governor down decisions and hysteresis counts (specification: DVFS governor, decisions):
// from the top point, selected, up hysteresis 3 windows, down 2. Idle inputs (utilization 0): a
// down run of 1 (no request), then a down decision requesting R - 1, twice. Busy inputs: up runs
// of 1 and 2 with no request, the third window an up decision. A run is broken by a window
// between the thresholds (utilization 128: both runs clear): two busy windows, one at half duty,
// two busy windows make no decision. The down threshold equal to the utilization is not below it.
// GOV_STATUS with the run counts is read between the windows; GOV_DECS counts each decision and
// GOV_CMD clears it.
class arp_test_gov_hyst extends arp_test_gov_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned top;
    int unsigned n0;
    k   = 0;
    top = NUM_OPP - 1;
    avs_start();
    gov_setup(k);
    dvfs_go(k, top, "top point");
    gov_hyst(k, 3, 2);
    gov_ctrl(k, 1'b1, 1'b1, 1'b0, 0);
    // Down: a run of 1, then the decision
    wait_windows(k, 1, "idle window 1");
    check_gov(k, "down run 1");
    wait_req(k, top - 1, 2, "first down decision");
    wait_req(k, top - 2, 3, "second down decision");
    check(gov.n_dec[k][arp_gov_ref::G_RUN_DN] >= 2, "down runs not counted");
    // Up: runs of 1 and 2, then the decision
    n0 = gov.n_req[k];
    busy_windows(k, 100, 2, "busy windows 1 and 2");
    check(gov.n_req[k] == n0, "a request before the up hysteresis");
    check_gov(k, "up run 2");
    wait_req(k, top - 1, 2, "up decision after 3 windows");
    // A run broken by a window between the thresholds
    n0 = gov.n_req[k];
    wait_windows(k, 1, "busy window");
    busy_windows(k, 50, 1, "a half-busy window");
    check_gov(k, "runs cleared");
    busy_windows(k, 100, 2, "busy windows after the break");
    check(gov.n_req[k] == n0, $sformatf(
          "%0d requests with the up run broken, expected none", gov.n_req[k] - n0));
    wait_windows(k, 1, "third busy window");
    check(gov.n_req[k] == n0 + 1, "no up decision after three busy windows");
    // Utilization equal to the down threshold is no down window
    gov_thr(k, 192, 128);
    busy_windows(k, 50, 3, "half-busy at the down threshold");
    check_gov(k, "decisions counted");
    gov_wr(k, arp_gov_ref::GOV_CMD, 32'h1);
    check_gov(k, "decisions cleared");
    check_irq("end");
    gov_ctrl(k, 1'b0, 1'b0, 1'b0, 0);
    avs_finish();
  endtask
endclass
