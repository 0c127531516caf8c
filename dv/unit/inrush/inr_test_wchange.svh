// Weight register changes while weights are held: the in-use sum must fall by the weight taken
// at the grant, not by the register's new value.
class inr_test_wchange extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_wchange";
  endfunction
  virtual function void knobs();
    drv.wchg_pct = 80;
    drv.hold_min = 4;
    drv.hold_max = 20;
    drv.req_pct  = (num_pd > 8) ? 15 : 40;
  endfunction
  virtual function void end_checks();
    if (chk.n_held_wchg < 50) inr_util::fail("too few weight changes while held");
  endfunction
endclass
