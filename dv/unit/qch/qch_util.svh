// Error accounting and small utilities of the Q-Channel combiner bench.
class qch_util;
  static int unsigned     err_count = 0;
  static int unsigned     err_limit = 20;
  static longint unsigned cycle     = 0;  // rising edges of the bench clock since time zero

  static function void fail(string msg);
    err_count++;
    $error("[cycle %0d] CHECK FAILED: %s", cycle, msg);
    if (err_count >= err_limit) $fatal(1, "error limit reached");
  endfunction

  static function int unsigned urange(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  static function void finish(string name);
    if (err_count != 0) $fatal(1, "%s: %0d check(s) failed", name, err_count);
    $display("%s: TEST PASSED", name);
    $finish;
  endfunction
endclass
