// Random requests over all pairs with random delays, prescale and responder latencies,
// including zero-latency answers; a reset from ON in the middle.
class seq_test_rand extends seq_test_base;
  function new(virtual seq_if vif, int unsigned n_lgc, int unsigned n_ram);
    super.new(vif, n_lgc, n_ram);
  endfunction
  virtual function string name();
    return "seq_rand";
  endfunction
  virtual function void knobs();
    ctx.sw_min  = 0;
    ctx.clk_min = 0;
    ctx.rst_min = 0;
  endfunction
  virtual task body();
    repeat (60) do_req(seq_util::urange(0, 3));
    do_req(3);
    reset(2);
    program_delays();
    @(vif.cb);
    repeat (60) do_req(seq_util::urange(0, 3));
  endtask
endclass
