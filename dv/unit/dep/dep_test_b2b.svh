// Back-to-back writes: each write is presented in the cycle after the previous response, so the
// unit must hold ready low until its closure is recomputed, and a write that closes a cycle made
// by the write just before it (direct or through a chain) must be refused with the new closure.
class dep_test_b2b extends dep_test_base;
  function new(virtual dep_if vif, int unsigned num_pd);
    super.new(vif, num_pd);
    min_refused = 20;
  endfunction
  virtual function string name();
    return "dep_b2b";
  endfunction
  virtual task body();
    repeat (40) begin
      int unsigned a = dep_util::urange(0, num_pd - 1);
      int unsigned b = dep_util::urange(0, num_pd - 1);
      int unsigned c = dep_util::urange(0, num_pd - 1);
      // clear the three rows, build a <- b <- c, then close c <- a
      wr(a, '0, 0);
      wr(b, '0, 0);
      wr(c, '0, 0);
      wr(a, 32'd1 << b, 0);
      wr(b, 32'd1 << c, 0);
      wr(c, 32'd1 << a, 0);
      wr(b, 32'd1 << a, 0);
      wr(dep_util::urange(0, num_pd - 1), rand_parents(), 0);
    end
  endtask
endclass
