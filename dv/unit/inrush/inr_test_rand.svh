// Random traffic: random weights, budget, ageing threshold and latency-critical bits, moderate
// load, weight register changes.
class inr_test_rand extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_rand";
  endfunction
  virtual function void knobs();
    drv.req_pct = (num_pd > 8) ? 10 : 40;
  endfunction
  virtual function void end_checks();
    if (chk.n_b2b == 0) inr_util::fail("no grants in consecutive cycles were exercised");
  endfunction
endclass
