// Clock denies: random requests; every request from ON to a lower mode is denied by the clock
// controller half of the time (result DENIED, clocks back to RUN, nothing switched).
class seq_test_deny extends seq_test_base;
  function new(virtual seq_if vif, int unsigned n_lgc, int unsigned n_ram);
    super.new(vif, n_lgc, n_ram);
  endfunction
  virtual function string name();
    return "seq_deny";
  endfunction
  virtual function void knobs();
  endfunction
  virtual task body();
    repeat (80) begin
      int t = seq_util::urange(0, 3);
      if (sb.cur_mode != 3 && seq_util::urange(0, 1) == 0) t = 3;
      do_req(t, seq_util::urange(0, 1));
    end
    if (sb.n_denied < 5) seq_util::fail("too few denies exercised");
  endtask
endclass
