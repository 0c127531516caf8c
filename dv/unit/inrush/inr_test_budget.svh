// Budget register changes under traffic, including below the weights held: no grant until the
// in-use sum fits again, and the in-use bookkeeping is unaffected.
class inr_test_budget extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_budget";
  endfunction
  virtual function void knobs();
    drv.bchg_pct = 20;
    drv.b_min    = 4;
    drv.b_max    = 64;
    drv.req_pct  = (num_pd > 8) ? 20 : 50;
    min_grants   = 200;
  endfunction
endclass
