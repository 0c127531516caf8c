// The latency-critical class with several grants: bursts of every domain, half of them latency-
// critical, a budget of 20 to 48 and class bits changing between bursts, so that the critical
// requests come first in the order (and take the slack first) and the normal ones follow in the
// same cycle when they fit. Fails unless a cycle granted both classes and a cycle granted a
// critical request while leaving a normal one waiting.
class inr_test_critmulti extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_critmulti";
  endfunction
  virtual function void knobs();
    budget         = inr_util::urange(20, 48);
    crit_pct       = 50;
    drv.sync       = 1;
    drv.cchg_pct   = 20;
    drv.chain_pct  = 30;
    drv.second_pct = 10;
    drv.hold_min   = 1;
    drv.hold_max   = 8;
    drv.w_min      = 2;
    drv.w_max      = 12;
    min_grants     = 300;
  endfunction
  virtual function void end_checks();
    if (chk.n_cls_both < 5)
      inr_util::fail($sformatf("only %0d cycles granted both classes", chk.n_cls_both));
    if (chk.n_crit_cut == 0)
      inr_util::fail("no cycle granted a critical request and left a normal one");
  endfunction
endclass
