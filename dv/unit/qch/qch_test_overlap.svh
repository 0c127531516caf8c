// Overlapping holds and exit races: long holds, frequent requests, fast and slow bridge
// answers, so that controllers join a held bridge, the last one leaves while another arrives,
// and requests land while the bridge exits; a reset in the middle of the traffic.
class qch_test_overlap extends qch_test_base;
  function new(virtual qch_if vif, int unsigned num_port, bit [31:0] pmask);
    super.new(vif, num_port, pmask);
  endfunction
  virtual function string name();
    return "qch_overlap";
  endfunction
  virtual function void knobs();
    dev.deny_pct = 10;
    dev.lat_min  = 0;
    dev.lat_max  = 20;
    foreach (ctl[i]) begin
      ctl[i].req_pct  = 15;
      ctl[i].hold_min = 1;
      ctl[i].hold_max = 60;
    end
  endfunction
  virtual task body();
    repeat (cycles / 2) @(vif.cb);
    reset(2);
    repeat (cycles / 2) @(vif.cb);
  endtask
  virtual function void end_checks();
    if (chk.n_exit_race == 0) qch_util::fail("no request arrived during a bridge exit");
    if (chk.n_fast == 0) qch_util::fail("no request arrived while the bridge was held");
  endfunction
endclass
