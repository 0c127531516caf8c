// Acknowledge timeouts at every kind of wait: random requests, half of them with one wait
// (segment acknowledge high or low, clock state, reset acknowledge) withheld, at a short
// timeout: FAULT with the step and code, isolation held on, outputs held, then the clear to
// OFF.
class seq_test_timeout extends seq_test_base;
  function new(virtual seq_if vif, int unsigned n_lgc, int unsigned n_ram);
    super.new(vif, n_lgc, n_ram);
  endfunction
  virtual function string name();
    return "seq_timeout";
  endfunction
  virtual function void knobs();
    timeout = seq_util::urange(40, 120);
    dly_max = 4;
  endfunction
  virtual task body();
    repeat (60) begin
      int t = seq_util::urange(0, 3);
      if (sb.cur_mode != 3 && seq_util::urange(0, 2) == 0) t = 3;
      do_req(t, 0, seq_util::urange(0, 1));
    end
    if (n_fault_req < 10) seq_util::fail("too few timeouts exercised");
    foreach (n_fault_kind[k]) $display("%s: %0d timeouts at %s", name(), n_fault_kind[k], k.name());
    if (!n_fault_kind.exists(
            W_ACK_HI
        ) || !n_fault_kind.exists(
            W_CHAIN_LO
        ) || !n_fault_kind.exists(
            W_CLK
        ) || !n_fault_kind.exists(
            W_RST
        ))
      seq_util::fail("a kind of wait was never timed out");
  endtask
endclass
