// Clock monitor run count (specification: clock frequency monitors, decision of a window, rule
// 4, RUN): PLL NUM_PLL - 1 locked, its monitor at the nominal limits of the specification's
// example (window 256), fallback disabled. No fault at the nominal frequency. A frequency error
// (the PLL 10 % slow, lock shown): RUN 1 faults at every judged window out of range; RUN 3 (a
// CM_CTRL write that leaves EN at 1) faults every third window, exactly three windows apart. The
// error for two windows, then one window back in range, three times over: the run is cleared
// each time and no fault comes; then three windows out of range: one fault. The PLL is never
// restarted (no fallback) and its status shows no loss. Every decision is also checked by the
// clock monitor model (status, run count, pulse, no pulse elsewhere).
class arp_test_clkmon_run extends arp_test_clkmon_base;
  localparam int unsigned W = 256;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task err_windows(int unsigned p, int unsigned n_err, int unsigned ps, string what);
    wait_window_start(p, what);
    pll_freq_err(p, ps);
    repeat (n_err) wait_window_start(p, what);
    pll_freq_err(p, 0);
  endtask

  task cm_body();
    int unsigned p;
    int unsigned f0;
    int unsigned n0;
    int unsigned o0;
    int unsigned ps;
    int          nk;
    p  = NUM_PLL - 1;
    ps = err_period(p, 1.10);
    pll_timing(1024, 4, 2, 2);
    pll_start(p, 8'h21, "start");
    cm_nominal(p, W, 1);
    wait_dec(p, 6, "nominal");
    check(cm.n_range[p] == 0 && cm.n_noedge[p] == 0, "a fault at the nominal frequency");
    check(cm.n_rule[p][4] >= 3, $sformatf(
          "%0d windows judged at the nominal frequency, expected 3 or more", cm.n_rule[p][4]));
    // RUN 1: every judged window out of range is a fault
    pll_freq_err(p, ps);
    wait_fault(p, 1'b0, 4, "RUN 1, frequency error");
    f0 = cm.n_range[p];
    n0 = cm.n_dec[p];
    wait_dec(p, 4, "RUN 1, four more windows");
    check(
        cm.n_range[p] - f0 == cm.n_dec[p] - n0, $sformatf(
        "RUN 1: %0d range faults in %0d windows out of range", cm.n_range[p] - f0, cm.n_dec[p] - n0
        ));
    // RUN 3: faults three windows apart
    cm_wr(p, arp_cm_model::O_CTRL, cm_ctrl(1'b1, 1'b0, 3));
    wait_fault(p, 1'b0, 6, "RUN 3");
    f0 = cm.n_range[p];
    wait_fault(p, 1'b0, 5, "RUN 3, second fault");
    wait_fault(p, 1'b0, 5, "RUN 3, third fault");
    nk = cm.fault_ks[p].size();
    check(
        nk >= 3 && cm.fault_ks[p][nk-1] - cm.fault_ks[p][nk-2] == 3 &&
              cm.fault_ks[p][nk-2] - cm.fault_ks[p][nk-3] == 3,
        $sformatf(
        "RUN 3: faults not three windows apart (last windows %0d, %0d, %0d)",
        cm.fault_ks[p][nk-3],
        cm.fault_ks[p][nk-2],
        cm.fault_ks[p][nk-1]
        ));
    cm_check(p, arp_cm_model::O_STATUS, "RUN 3");
    // Back in range before the run reaches RUN: two windows out of range, one in, three times
    pll_freq_err(p, 0);
    wait_dec(p, 3, "nominal again");
    f0 = cm.n_range[p];
    o0 = cm.n_oor[p];
    for (int i = 0; i < 3; i++) begin
      err_windows(p, 2, ps, $sformatf("two windows out of range, %0d", i));
      wait_window_start(p, "one window in range");
      cm_check(p, arp_cm_model::O_STATUS, "alternation");
    end
    wait_dec(p, 3, "after the alternation");
    check(cm.n_oor[p] - o0 == 6, $sformatf(
          "the alternation gave %0d windows out of range, expected 6 (test error)", cm.n_oor[p] - o0
          ));
    check(cm.n_range[p] == f0, $sformatf(
          "%0d range faults with no three consecutive windows out of range", cm.n_range[p] - f0));
    // Three in a row: one fault
    err_windows(p, 3, ps, "three windows out of range");
    wait_dec(p, 3, "after three windows out of range");
    check(cm.n_range[p] == f0 + 1, $sformatf(
          "%0d range faults after three consecutive windows out of range, expected 1",
          cm.n_range[p] - f0
          ));
    // Never a lock loss with the fallback disabled
    check(env.drv.pll[p].n_enable == 1, $sformatf(
          "PLL %0d enabled %0d times with FB_EN clear, expected once", p, env.drv.pll[p].n_enable));
    check(cm.n_loss[p] == 0 && chk.pll.n_loss[p] == 0, "a lock loss with FB_EN clear");
    cm_check(p, arp_cm_model::O_EVT, "end");
    check_irq("end");
    chk.check_regs("end");
    cm_disable(p);
  endtask
endclass
