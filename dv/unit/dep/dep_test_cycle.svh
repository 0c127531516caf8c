// Directed cycle attempts: builds random chains, then tries self-dependencies, edges that close
// a cycle through a descendant (direct or transitive), and mixed parent sets with one bad parent;
// between attempts, legal writes and row clears keep the table changing.
class dep_test_cycle extends dep_test_base;
  function new(virtual dep_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
    min_refused = 40;
  endfunction
  virtual function string name();
    return "dep_cycle";
  endfunction

  // A domain that has c among its ancestors, or -1.
  function int descendant_of(int unsigned c);
    int unsigned cands[$];
    for (int unsigned x = 0; x < num_pd; x++) if (model.is_ancestor(c, x)) cands.push_back(x);
    if (cands.size() == 0) return -1;
    return cands[dep_util::urange(0, cands.size()-1)];
  endfunction

  virtual task body();
    repeat (60) begin
      int unsigned c = dep_util::urange(0, num_pd - 1);
      int          d;
      // legal growth: a parent that is not a descendant (may still be refused if the model
      // says so; the checker compares either way)
      wr(c, model.tab[c] | (32'd1 << dep_util::urange(0, num_pd - 1)), dep_util::urange(0, 3));
      // self-dependency
      c = dep_util::urange(0, num_pd - 1);
      wr(c, model.tab[c] | (32'd1 << c), dep_util::urange(0, 2));
      // cycle through a descendant, with other parents mixed in
      c = dep_util::urange(0, num_pd - 1);
      d = descendant_of(c);
      if (d >= 0) wr(c, rand_parents() | (32'd1 << d), dep_util::urange(0, 2));
      // occasional row clear
      if (dep_util::urange(0, 4) == 0) wr(dep_util::urange(0, num_pd - 1), '0, 0);
    end
  endtask
endclass
