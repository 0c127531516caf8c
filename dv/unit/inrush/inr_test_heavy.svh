// Saturation: every domain requests almost always, a small budget and many latency-critical
// domains, so that normal requests age and the oldest-first rule and the starvation bound are
// exercised.
class inr_test_heavy extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_heavy";
  endfunction
  virtual function void knobs();
    budget        = inr_util::urange(16, 32);
    age           = inr_util::urange(4, 24);
    crit_pct      = 50;
    drv.req_pct   = 90;
    drv.chain_pct = 90;
    drv.hold_min  = 2;
    drv.hold_max  = 16;
    drv.w_min     = 4;
    drv.w_max     = 16;
    min_grants    = 300;
  endfunction
  virtual function void end_checks();
    if (chk.n_aged_grants == 0) inr_util::fail("no aged request was granted");
    if (chk.n_crit_over_normal == 0) inr_util::fail("critical-over-normal never exercised");
  endfunction
endclass
