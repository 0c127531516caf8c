// PLL model behind the PLL pin interface (specification: integration, PLL). The lock rises a lock
// time after the enable rises (fixed, or drawn per attempt between lock_min and lock_max) and falls
// when the enable falls. A lock that never comes: never_lock, or the next fail_attempts attempts.
// Lock loss on command: lose_lock(n) drops the lock for n cycles (then it returns by itself), or
// until the next enable (n = 0). While stop_unlocked is set, the output clock stops (stop) while
// the lock is low, and runs again two cycles before the lock rises. While hold_lock is set a lock
// that is high stays high when the enable falls, until hold_lock is cleared (a PLL that breaks the
// pin protocol; the test sets the interface's pll_lock_hold with it). The setting is not modelled.
// Faults of the output clock that the lock does not show, for the clock monitor tests only (off
// by default): run_at(ps) runs the clock at another period with the lock unchanged (a frequency
// error), halt() stops it (no edges) and resume() restarts it; with cure_at_enable set the next
// enable rise ends both (the relock finds a good clock). The test drives out_period_ps and stop on
// the test bench's PLL clock (pll_half_ps, pll_stop).
class arp_pll_model;
  string       name;
  int unsigned lock_min;  // aon_clk cycles from enable high to lock high
  int unsigned lock_max;
  bit          never_lock;  // no attempt locks
  int unsigned fail_attempts;  // the next attempts that never lock
  bit          stop_unlocked;  // the PLL clock stops while lock is low
  bit          hold_lock;  // a high lock stays high after the enable falls
  logic        lock;
  logic        stop;  // the output clock should be held (drive pll_stop)
  int unsigned cnt;  // cycles since the enable rose
  int unsigned lock_time;  // lock time of this attempt (0: this attempt never locks)
  int unsigned drop_left;  // cycles left of a commanded lock-low pulse
  bit          lost;  // lock lost until the next enable
  logic        en_q;
  int unsigned n_enable;  // enable rising edges since reset
  int unsigned n_lock;  // lock rising edges since reset
  int unsigned err_ps;  // period of a frequency error (0: the test bench's period)
  bit          halted;  // the output clock is stopped whatever the lock
  bit          cure_at_enable;  // the next enable rise ends the frequency error and the halt
  bit          may_halt;  // a test may halt the clock (checks allow for the forced release)

  function new(string name);
    this.name      = name;
    lock_min       = 20;
    lock_max       = 20;
    never_lock     = 1'b0;
    fail_attempts  = 0;
    stop_unlocked  = 1'b0;
    hold_lock      = 1'b0;
    cure_at_enable = 1'b0;
    may_halt       = 1'b0;
    reset();
  endfunction

  function void reset();
    lock      = 1'b0;
    stop      = 1'b0;
    cnt       = 0;
    lock_time = 0;
    drop_left = 0;
    lost      = 1'b0;
    en_q      = 1'b0;
    n_enable  = 0;
    n_lock    = 0;
    err_ps    = 0;
    halted    = 1'b0;
  endfunction

  // A frequency error: the output clock runs at period ps (0: the test bench's period again)
  function void run_at(int unsigned ps);
    err_ps = ps;
  endfunction

  function void halt();
    halted = 1'b1;
    stop   = 1'b1;
  endfunction

  function void resume();
    halted = 1'b0;
  endfunction

  // Period the output clock runs at, given the test bench's period nominal_ps
  function int unsigned out_period_ps(int unsigned nominal_ps);
    return (err_ps != 0) ? err_ps : nominal_ps;
  endfunction

  // Lock low for n cycles while enabled (it then returns without a new enable); n = 0: until
  // the enable falls and rises again.
  function void lose_lock(int unsigned n);
    if (n == 0) lost = 1'b1;
    else drop_left = n;
  endfunction

  function void tick(logic en);
    logic nlock;
    if (en === 1'b1 && en_q !== 1'b1) begin
      // A new attempt
      n_enable++;
      cnt = 0;
      if (cure_at_enable) begin
        err_ps = 0;
        halted = 1'b0;
      end
      lost = 1'b0;
      if (never_lock) lock_time = 0;
      else if (fail_attempts > 0) begin
        fail_attempts--;
        lock_time = 0;
      end else begin
        lock_time = $urandom_range(lock_max, lock_min);
        if (lock_time == 0) lock_time = 1;
      end
    end
    en_q = en;
    if (en !== 1'b1) begin
      nlock     = hold_lock && lock === 1'b1;
      drop_left = 0;
    end else begin
      if (cnt < 32'hFFFF_FFFF) cnt++;
      nlock = (lock_time != 0 && cnt >= lock_time) && !lost;
      if (drop_left > 0) begin
        nlock = 1'b0;
        drop_left--;
      end
    end
    if (nlock && !lock) n_lock++;
    lock = nlock;
    // The clock runs again shortly before the lock rises (a PLL's output is valid at lock)
    stop = halted || (stop_unlocked && !lock &&
        !(en === 1'b1 && lock_time != 0 && !lost && drop_left == 0 && cnt + 2 >= lock_time));
  endfunction
endclass
