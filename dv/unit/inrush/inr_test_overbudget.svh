// Weights above the budget: such a request is granted only when nothing is in use, alone, with a
// cfg_err_o pulse; weight registers change often (some to values above the budget).
class inr_test_overbudget extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_overbudget";
  endfunction
  virtual function void knobs();
    budget       = inr_util::urange(16, 40);
    drv.ob_pct   = 25;
    drv.wchg_pct = 20;
    drv.req_pct  = (num_pd > 8) ? 15 : 40;
    min_grants   = 200;
  endfunction
  virtual function void end_checks();
    if (chk.n_ob_grants == 0) inr_util::fail("no over-budget grant was exercised");
  endfunction
endclass
