// Releases in the cycle of the decision with several grants: short holds, most releases with the
// next request in the same cycle, a budget of 20 to 40 against weights of 2 to 10, so that the
// weight released in a cycle is granted again in that cycle to several requests at once. Fails
// unless at least 10 cycles of several grants fitted only with the weights released in them.
class inr_test_relmulti extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_relmulti";
  endfunction
  virtual function void knobs();
    budget         = inr_util::urange(20, 40);
    drv.req_pct    = (num_pd > 8) ? 30 : 70;
    drv.chain_pct  = 90;
    drv.second_pct = 20;
    drv.hold_min   = 1;
    drv.hold_max   = 4;
    drv.w_min      = 2;
    drv.w_max      = 10;
    min_grants     = 300;
  endfunction
  virtual function void end_checks();
    if (chk.n_rel_multi < 10)
      inr_util::fail(
          $sformatf(
          "only %0d cycles of several grants fitting by a same-cycle release", chk.n_rel_multi));
  endfunction
endclass
