// Random row writes (random child, sparse, empty or dense parent sets, self-dependencies and
// cycles arise naturally) with random gaps, under random need_on / is_on.
class dep_test_rand extends dep_test_base;
  function new(virtual dep_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
    min_refused = 5;
  endfunction
  virtual function string name();
    return "dep_rand";
  endfunction
  virtual task body();
    repeat (300) wr(dep_util::urange(0, num_pd - 1), rand_parents(), dep_util::urange(0, 6));
  endtask
endclass
