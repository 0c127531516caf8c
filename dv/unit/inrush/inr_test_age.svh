// Ageing thresholds at the extremes under saturation: 1 (nearly every waiting request is aged:
// oldest-first with blocking) and 255 (class priority and round robin alone within the run),
// changed at run time; plus a reset in the middle of the traffic. Threshold 0 is inr_age0.
class inr_test_age extends inr_test_base;
  function new(virtual inr_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
  endfunction
  virtual function string name();
    return "inr_age";
  endfunction
  virtual function void knobs();
    age           = 1;
    budget        = inr_util::urange(16, 40);
    crit_pct      = 40;
    drv.req_pct   = 80;
    drv.chain_pct = 80;
    drv.w_min     = 2;
    drv.w_max     = 16;
    min_grants    = 300;
  endfunction
  virtual task body();
    repeat (cycles / 4) @(vif.cb);
    vif.cb.age <= 8'd255;
    repeat (cycles / 4) @(vif.cb);
    vif.cb.age <= 8'd2;
    repeat (cycles / 4) @(vif.cb);
    reset(2);
    vif.cb.age <= 8'd1;
    repeat (cycles / 4) @(vif.cb);
  endtask
  virtual function void end_checks();
    if (chk.n_aged_grants == 0) inr_util::fail("no aged request was granted");
  endfunction
endclass
