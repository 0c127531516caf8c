// Reset under traffic: random writes, with reset applied at random points (during a closure
// recompute, just after a response, with inputs toggling); after each reset the table must be
// empty and the outputs those of an empty table.
class dep_test_reset extends dep_test_base;
  function new(virtual dep_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
    min_refused = 1;
  endfunction
  virtual function string name();
    return "dep_reset";
  endfunction
  virtual task body();
    repeat (8) begin
      repeat (dep_util::urange(
          10, 30
      ))
      wr(dep_util::urange(0, num_pd - 1), rand_parents(), dep_util::urange(0, 2));
      wr(dep_util::urange(0, num_pd - 1), rand_parents(), 0);
      repeat (dep_util::urange(0, num_pd)) @(vif.cb);
      reset(dep_util::urange(1, 3));
    end
  endtask
endclass
