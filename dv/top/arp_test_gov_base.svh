// Base of the governor tests: DVFS domain 0 ready at point 0 (PLL, table, power domains ON),
// the busy inputs at a duty changed only just after a window's end (so that a window sees one
// duty, up to the synchronizer's 3 cycles), and the checks of the requested index.
class arp_test_gov_base extends arp_test_avs_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task gov_setup(int unsigned k);
    dvfs_setup(k, 8'h10);
    dvfs_go(k, 0, "point 0");
    ae.busy[k].set_all(0);
  endtask

  // Busy inputs of domain k at pct percent from the next window on (pct 50: half of the inputs
  // always busy, utilization 128)
  task busy_next(int unsigned k, int unsigned pct);
    if (gov.win_on[k]) wait_windows(k, 1, "a window's end");
    if (pct == 50) ae.busy[k].set_half();
    else ae.busy[k].set_all(pct);
  endtask

  // n windows at pct percent busy, from the next window
  task busy_windows(int unsigned k, int unsigned pct, int unsigned n, string what);
    busy_next(k, pct);
    wait_windows(k, n, what);
  endtask
endclass
