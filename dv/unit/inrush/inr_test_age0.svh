// Ageing threshold 0 under saturation: every waiting first request has waited "0 cycles or
// more" and is aged at once, so only the oldest waiting requests may be granted (those that
// arrived together, as a prefix of their order), with blocking while the first of them does not
// fit; latency-critical class and round robin do not apply among requests of different age.
class inr_test_age0 extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_age0";
  endfunction
  virtual function void knobs();
    age           = 0;
    budget        = inr_util::urange(16, 40);
    crit_pct      = 40;
    drv.req_pct   = 80;
    drv.chain_pct = 80;
    drv.w_min     = 2;
    drv.w_max     = 16;
    min_grants    = 300;
  endfunction
  virtual function void end_checks();
    if (chk.n_aged_grants == 0) inr_util::fail("no aged request was granted");
  endfunction
endclass
