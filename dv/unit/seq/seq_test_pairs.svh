// Every ordered mode pair (an Euler walk over the 12) and same-mode requests, twice, with new
// random step delays for the second walk.
class seq_test_pairs extends seq_test_base;
  function new(virtual seq_if vif, int unsigned n_lgc, int unsigned n_ram);
    super.new(vif, n_lgc, n_ram);
  endfunction
  virtual function string name();
    return "seq_pairs";
  endfunction
  virtual function void knobs();
  endfunction
  virtual task body();
    walk_all_pairs(1);
    program_delays();
    @(vif.cb);
    walk_all_pairs(1);
    for (int f = 0; f < 4; f++)
      for (int t = 0; t < 4; t++)
        if (sb.n_pairs[f][t] == 0) seq_util::fail($sformatf("pair %0d -> %0d not run", f, t));
  endtask
endclass
