// A weight above the budget among requests arriving together: bursts of every domain with
// weight register changes of which a quarter go above the budget; such a weight is granted only
// by the fallback, alone, with nothing kept and a cfg_err_o pulse in its grant cycle, and every
// other grant of the cycles around it must follow the prefix rule. Fails unless at least 3
// weights above the budget were granted.
class inr_test_obmulti extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_obmulti";
  endfunction
  virtual function void knobs();
    budget         = inr_util::urange(16, 40);
    drv.sync       = 1;
    drv.ob_pct     = 25;
    drv.wchg_pct   = 20;
    drv.chain_pct  = 20;
    drv.second_pct = 10;
    drv.hold_min   = 1;
    drv.hold_max   = 8;
    drv.w_min      = 2;
    drv.w_max      = 12;
    min_grants     = 200;
  endfunction
  virtual function void end_checks();
    if (chk.n_ob_grants < 3)
      inr_util::fail($sformatf("only %0d over-budget grants", chk.n_ob_grants));
    if (chk.n_multi == 0) inr_util::fail("no cycle of several grants");
  endfunction
endclass
