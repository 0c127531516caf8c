// Second requests: light first-request load (at most four domains requesting), frequent second
// requests (a domain asking for the
// next segment's grant while it holds one), so that second requests are granted often; the
// checker tests each against the specification's rule (granted only when no first request
// waits, never aged, within the budget with both weights counted). At least 50 such grants.
class inr_test_second extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_second";
  endfunction
  virtual function void knobs();
    drv.req_pct    = 5;
    drv.n_active   = (num_pd > 4) ? 4 : num_pd;
    drv.second_pct = 40;
    drv.chain_pct  = 20;
    min_second     = 50;
    min_grants     = 200;
  endfunction
  virtual function void end_checks();
  endfunction
endclass
