// Ageing with several grants: threshold 0 (every waiting first request aged at once) and bursts
// of every domain, so that the requests arriving together are tied as the oldest aged ones and
// are granted as a prefix of their order while the later arrivals wait, however well they fit;
// then a threshold of 2 to 6 under random first requests, where requests age while others
// arrive. Fails unless a cycle granted two aged requests or more.
class inr_test_agedmulti extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_agedmulti";
  endfunction
  virtual function void knobs();
    age            = 0;
    budget         = inr_util::urange(24, 60);
    crit_pct       = 40;
    drv.sync       = 1;
    drv.chain_pct  = 60;
    drv.second_pct = 10;
    drv.hold_min   = 1;
    drv.hold_max   = 8;
    drv.w_min      = 2;
    drv.w_max      = 12;
    min_grants     = 300;
  endfunction
  virtual task body();
    repeat (cycles / 2) @(vif.cb);
    vif.cb.age <= arp_pkg::AGE_W'(inr_util::urange(2, 6));
    drv.sync    = 0;
    drv.req_pct = (num_pd > 8) ? 30 : 60;
    repeat (cycles / 2) @(vif.cb);
  endtask
  virtual function void end_checks();
    if (chk.n_aged_multi == 0) inr_util::fail("no cycle granted two aged requests or more");
    if (chk.n_aged_grants < 50)
      inr_util::fail($sformatf("only %0d aged grants", chk.n_aged_grants));
  endfunction
endclass
