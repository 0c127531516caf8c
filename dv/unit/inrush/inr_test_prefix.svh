// A budget that admits only some of the domains requesting at once: bursts of every domain with
// weights of 4 to 16 against a budget of 20 to 40, so that each cycle grants the prefix of the
// order that fits and leaves the rest; a first candidate too heavy for the slack leaves the cycle
// to the fallback's single grant to a later candidate that fits. Fails unless both were seen,
// and a cycle of several grants that fit only with the weights released in that cycle.
class inr_test_prefix extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_prefix";
  endfunction
  virtual function void knobs();
    budget         = inr_util::urange(20, 40);
    age            = inr_util::urange(16, 48);
    drv.sync       = 1;
    drv.chain_pct  = 30;
    drv.second_pct = 10;
    drv.hold_min   = 1;
    drv.hold_max   = 8;
    drv.w_min      = 4;
    drv.w_max      = 16;
    min_grants     = 300;
  endfunction
  virtual function void end_checks();
    if (chk.n_cut < 10)
      inr_util::fail($sformatf("only %0d cycles granting a prefix and leaving the rest", chk.n_cut
                     ));
    if (chk.n_fb_skip == 0) inr_util::fail("no fallback grant to a candidate after the first");
    if (chk.n_rel_multi == 0)
      inr_util::fail("no cycle of several grants fitting only by a same-cycle release");
  endfunction
endclass
