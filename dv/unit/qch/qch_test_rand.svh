// Random traffic: random entry and hold times per controller, bridge accept or deny with random
// latency, random QACTIVE.
class qch_test_rand extends qch_test_base;
  function new(virtual qch_if vif, int unsigned num_port, bit [31:0] pmask);
    super.new(vif, num_port, pmask);
  endfunction
  virtual function string name();
    return "qch_rand";
  endfunction
  virtual function void knobs();
  endfunction
  virtual function void end_checks();
    if (chk.n_fast == 0) qch_util::fail("no request arrived while the bridge was held");
  endfunction
endclass
