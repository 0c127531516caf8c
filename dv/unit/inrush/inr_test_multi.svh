// Several grants in one cycle with room: every domain requests in the same cycle (bursts), small
// weights and the largest budget, so that every waiting request fits together and all of them
// must be granted in the one cycle; second requests asked meanwhile must be granted beside the
// first requests when everything fits. Fails unless a cycle granted every domain at once and a
// second request was granted in a cycle that also granted a first request.
class inr_test_multi extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_multi";
  endfunction
  virtual function void knobs();
    budget         = 1023;
    drv.sync       = 1;
    drv.chain_pct  = 40;
    drv.second_pct = 30;
    drv.hold_min   = 1;
    drv.hold_max   = 6;
    drv.w_min      = 1;
    drv.w_max      = 8;
    drv.wchg_pct   = 5;
    min_grants     = 500;
  endfunction
  virtual function void end_checks();
    if (chk.max_per_cycle != num_pd)
      inr_util::fail(
          $sformatf(
          "at most %0d grants in one cycle, never all %0d domains", chk.max_per_cycle, num_pd));
    if (chk.n_multi < 20)
      inr_util::fail($sformatf("only %0d cycles of several grants", chk.n_multi));
    if (chk.n_sec_with_first == 0)
      inr_util::fail("no second request granted beside a first request");
  endfunction
endclass
