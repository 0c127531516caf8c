// Governor minimum and maximum points (specification: DVFS governor, decisions; GOV_PTS):
// selected, one-window hysteresis both ways. Bounds 1 and 2 from point 0: busy windows request 1,
// then 2, then an up decision at the maximum makes no request; idle windows request 1, then a
// down decision at the minimum makes no request. Then a minimum field at 15 and a maximum field
// at 0 (each at or above NUM_OPP counts as NUM_OPP - 1; with the minimum above the maximum the
// point is the maximum): an up decision from point 1 requests point 0.
class arp_test_gov_minmax extends arp_test_gov_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned n0;
    k = 0;
    avs_start();
    gov_setup(k);
    gov_hyst(k, 1, 1);
    gov_pts(k, 1, 2, 2);
    gov_ctrl(k, 1'b1, 1'b1, 1'b0, 0);
    busy_next(k, 100);
    wait_req(k, 1, 3, "up to the minimum");
    wait_req(k, 2, 3, "up to the maximum");
    n0 = gov.n_req[k];
    wait_windows(k, 2, "busy at the maximum");
    check(gov.n_req[k] == n0, "a request above the maximum");
    check(gov.n_dec[k][arp_gov_ref::G_AT_MAX] >= 1, "no decision at the maximum");
    check_gov(k, "at the maximum");
    busy_next(k, 0);
    wait_req(k, 1, 3, "down to the minimum");
    n0 = gov.n_req[k];
    wait_windows(k, 2, "idle at the minimum");
    check(gov.n_req[k] == n0, "a request below the minimum");
    check(gov.n_dec[k][arp_gov_ref::G_AT_MIN] >= 1, "no decision at the minimum");
    check_gov(k, "at the minimum");
    // Fields at or above NUM_OPP, minimum above maximum
    gov_pts(k, 15, 0, 15);
    busy_next(k, 100);
    wait_req(k, 0, 3, "the maximum (0) below the minimum (15 as NUM_OPP - 1)");
    wait_dvfs(k, 6000, "point 0");
    check_gov(k, "crossed bounds");
    check_irq("end");
    gov_ctrl(k, 1'b0, 1'b0, 1'b0, 0);
    avs_finish();
  endtask
endclass
