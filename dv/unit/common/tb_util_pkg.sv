// Test-bench utilities shared by the cell and clock generator unit benches: time in picoseconds,
// delays, error accounting and the clock source class.
package tb_util_pkg;

  int unsigned err_count = 0;
  int unsigned err_limit = 10;
  longint n_checked = 0;  // data comparisons made; a test that made none fails

  // Current simulation time in integer picoseconds (the time unit is 1 ns, precision 1 ps).
  function automatic longint now_ps();
    return longint'($realtime * 1000.0);
  endfunction

  task automatic delay_ps(longint ps);
    #(real'(ps) * 1ps);
  endtask

  // Reports one failed check; ends the test once the error limit is reached.
  function automatic void check_fail(string msg);
    err_count++;
    $error("[%0t] CHECK FAILED: %s", $realtime, msg);
    if (err_count >= err_limit) $fatal(1, "error limit reached");
  endfunction

  // Random integer in [lo, hi].
  function automatic int unsigned urand_range(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // Reads the +seed=<n> plusarg (default 1) and seeds $urandom with it.
  function automatic int unsigned seed_from_plusarg();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    return seed;
  endfunction

  // Ends a test: TEST PASSED when no check failed, else $fatal.
  function automatic void finish_test(string name);
    if (err_count != 0) $fatal(1, "%s: %0d check(s) failed", name, err_count);
    if (n_checked == 0) $fatal(1, "%s: no check was made", name);
    $display("%s: %0d comparisons made", name, n_checked);
    $display("%s: TEST PASSED", name);
    $finish;
  endfunction

  `include "tb_clk_src.svh"

endpackage
