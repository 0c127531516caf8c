// Acknowledge timeout 0 (off): random requests, each with one wait withheld for 400 to 600
// cycles; no FAULT may come, and each request completes with DONE once the wait is released.
class seq_test_notimeout extends seq_test_base;
  function new(virtual seq_if vif, int unsigned n_lgc, int unsigned n_ram);
    super.new(vif, n_lgc, n_ram);
  endfunction
  virtual function string name();
    return "seq_notimeout";
  endfunction
  virtual function void knobs();
    timeout = 0;
    dly_max = 3;
  endfunction
  virtual task body();
    repeat (16) begin
      int t = seq_util::urange(0, 3);
      if (t == sb.cur_mode) t = (t == 3) ? 0 : 3;
      do_req_no_timeout(t, seq_util::urange(400, 600));
    end
    $display("%s: %0d of 16 requests held up by the withheld wait", name(), n_blocked);
    if (n_blocked < 4) seq_util::fail("too few requests were held up by a withheld wait");
  endtask
endclass
