// Long grant waits with a short acknowledge timeout: the wait for an inrush grant is not an
// acknowledge wait, so no FAULT may come from it.
class seq_test_grantwait extends seq_test_base;
  function new(virtual seq_if vif, int unsigned n_lgc, int unsigned n_ram);
    super.new(vif, n_lgc, n_ram);
  endfunction
  virtual function string name();
    return "seq_grantwait";
  endfunction
  virtual function void knobs();
    timeout       = 30;
    dly_max       = 2;
    ctx.gnt_min   = 20;
    expect_second = 0;
    ctx.gnt_max   = 100;
  endfunction
  virtual task body();
    repeat (30) do_req((sb.cur_mode == 3) ? seq_util::urange(0, 2) : 3);
  endtask
endclass
