// Reset under traffic: random requests, each cut by a reset at a random point of its sequence
// (during waits, grants, delays, strobes) or just after it; after every reset the outputs must be
// in the reset state, and a normal request must then run.
class seq_test_reset extends seq_test_base;
  function new(virtual seq_if vif, int unsigned n_lgc, int unsigned n_ram);
    super.new(vif, n_lgc, n_ram);
  endfunction
  virtual function string name();
    return "seq_reset";
  endfunction
  virtual function void knobs();
    dly_max = 3;
  endfunction
  virtual task body();
    repeat (30) begin
      // reach a random mode, then cut a request with a reset
      do_req(seq_util::urange(0, 3));
      do_req_reset(seq_util::urange(0, 3), 60);
      do_req(3);
    end
    if (n_reset_req < 30) seq_util::fail("too few resets under traffic");
    $display("%s: %0d resets, %0d with a sequence running", name(), n_reset_req, n_reset_in_seq);
    if (n_reset_in_seq < 10) seq_util::fail("too few resets in the middle of a sequence");
  endtask
endclass
