// Deny-heavy traffic: the bridge denies most entries, controllers request often, so denies fan
// out to several waiting controllers and requests arrive during the deny handshake.
class qch_test_deny extends qch_test_base;
  function new(virtual qch_if vif, int unsigned num_port, bit [31:0] pmask);
    super.new(vif, num_port, pmask);
  endfunction
  virtual function string name();
    return "qch_deny";
  endfunction
  virtual function void knobs();
    dev.deny_pct = 70;
    dev.lat_min  = 2;
    dev.lat_max  = 16;
    foreach (ctl[i]) begin
      ctl[i].req_pct  = 20;
      ctl[i].hold_max = 10;
    end
  endfunction
  virtual function void end_checks();
    if (chk.n_fanout == 0) qch_util::fail("no deny with two or more controllers waiting");
  endfunction
endclass
