// Governor up decisions (specification: DVFS governor, decisions and timing): selected, every
// busy input high (utilization 256), one-window up hysteresis, 256-cycle windows. Step mode: one
// up decision per window, each a request of R + 1 in the second cycle after the window's last
// cycle (the governor reference model checks the request path cycle by cycle), to the top point;
// then a window at the top is an up decision with no request. Jump mode from point 0: the first
// up decision requests the up point, the next R + 1. The DVFS reference model follows every
// request; GOV_STATUS, GOV_DECS, GOV_EVT and IRQ_RAW against the models.
class arp_test_gov_up extends arp_test_gov_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned k;
    int unsigned up;
    k = 0;
    avs_start();
    gov_setup(k);
    gov_hyst(k, 1, 4);
    gov_ctrl(k, 1'b1, 1'b1, 1'b0, 0);
    busy_windows(k, 100, 1, "first window");
    wait_req(k, NUM_OPP - 1, NUM_OPP + 1, "step mode to the top");
    check(gov.n_req[k] == NUM_OPP - 1, $sformatf(
          "%0d requests in step mode, expected %0d", gov.n_req[k], NUM_OPP - 1));
    wait_windows(k, 2, "at the top");
    check(gov.n_dec[k][arp_gov_ref::G_AT_MAX] >= 2, "no decision at the maximum");
    wait_dvfs(k, 6000, "top point");
    check_gov(k, "step mode");
    check_irq("step mode");
    // Back to point 0 by software (deselected), then jump mode
    gov_ctrl(k, 1'b1, 1'b0, 1'b0, 0);
    dvfs_req(k, 0);
    wait_dvfs(k, 6000, "point 0");
    up = NUM_OPP - 2;
    gov_pts(k, 0, NUM_OPP - 1, up);
    gov_ctrl(k, 1'b1, 1'b1, 1'b1, 0);
    wait_req(k, up, 3, "jump to the up point");
    check(gov.n_dec[k][arp_gov_ref::G_UP_JUMP] == 1, "no jump decision");
    wait_req(k, NUM_OPP - 1, 3, "R + 1 above the up point");
    wait_dvfs(k, 6000, "top point after the jump");
    check_gov(k, "jump mode");
    check_irq("jump mode");
    gov_ctrl(k, 1'b0, 1'b0, 1'b0, 0);
    avs_finish();
  endtask
endclass
