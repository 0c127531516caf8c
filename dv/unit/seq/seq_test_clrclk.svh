// Fault clear with clocks that do not stop (the specification's sequences section, FAULT):
// random requests, each with one wait withheld at a short timeout, so the domain enters FAULT at
// every kind of wait; before the clear the clock responder is made never to report STOP. A
// clear whose clocks were already requested and reported STOP goes to OFF as usual; any other
// keeps the switches and controls until the clocks report STOP, which never comes, so after the
// acknowledge timeout it is abandoned: FAULT kept, nothing dropped, the report becomes
// STEP_LGC_OFF with FLT_CLK (the scoreboard). The outputs then hold, also once the clocks do
// report STOP, until a second clear, which goes to OFF.
class seq_test_clrclk extends seq_test_base;
  int unsigned n_abandoned = 0;
  int unsigned n_plain     = 0;

  function new(virtual seq_if vif, int unsigned n_lgc, int unsigned n_ram);
    super.new(vif, n_lgc, n_ram);
  endfunction
  virtual function string name();
    return "seq_clrclk";
  endfunction
  virtual function void knobs();
    timeout = seq_util::urange(40, 120);
    dly_max = 4;
  endfunction

  task clear_and_wait(int unsigned max_cycles);
    int unsigned n = 0;
    sb.fault_cleared_start(longint'(seq_util::cycle) + 1);
    drv.fault_clear();
    while (sb.st == seq_scoreboard::S_CLEAR && n < max_cycles) begin
      @(vif.cb);
      n++;
    end
  endtask

  task do_req_clrclk(int to);
    int res, mode;
    int          from;
    int unsigned n;
    seq_wait_e   k    [$];
    int unsigned a    [$];
    int          p;
    wait_mode_on();
    from = sb.cur_mode;
    sb.start(from, to, 0, longint'(seq_util::cycle) + 1);
    sb.waits(k, a);
    if (k.size() == 0) begin
      drv.request(to, res, mode);
      repeat (seq_util::urange(0, 4)) @(vif.cb);
      return;
    end
    p = seq_util::urange(0, k.size() - 1);
    sb.plan_fault(k[p], a[p]);
    n_fault_kind[k[p]]++;
    case (k[p])
      W_ACK_HI:   ctx.sw_withhold_on[a[p]/8][a[p]%8] = 1;
      W_CHAIN_LO: ctx.sw_withhold_off[a[p]] = 1;
      W_CLK:      ctx.clk_withhold = a[p];
      default:    ctx.rst_withhold = a[p];
    endcase
    n_fault_req++;
    drv.request(to, res, mode);
    n = 0;
    while (sb.st == seq_scoreboard::S_SEQ && n < 20) begin
      @(vif.cb);
      n++;
    end
    if (sb.st != seq_scoreboard::S_FAULT) begin
      seq_util::fail("no FAULT after a withheld acknowledge");
      return;
    end
    ctx.relaxed = 1;
    repeat (seq_util::urange(10, 60)) @(vif.cb);
    // Only the clock state STOP is withheld from now on
    ctx.release_all();
    ctx.clk_withhold = arp_pkg::CLKD_STOP;
    clear_and_wait(timeout + 200);
    if (sb.st == seq_scoreboard::S_FAULT && sb.clr_abandoned) begin
      n_abandoned++;
      repeat (seq_util::urange(10, 40)) @(vif.cb);
      // The clocks now report STOP: the domain still waits for a new clear
      ctx.release_all();
      repeat (seq_util::urange(30, 80)) @(vif.cb);
      if (!vif.cb.rsp.fault) seq_util::fail("abandoned fault clear: FAULT left without a clear");
      clear_and_wait(200);
      if (sb.st != seq_scoreboard::S_IDLE) seq_util::fail("second fault clear did not reach OFF");
    end else begin
      n_plain++;
      if (sb.st != seq_scoreboard::S_IDLE) seq_util::fail("FAULT not cleared after fault_clr");
      ctx.release_all();
    end
    ctx.relaxed = 0;
    repeat (seq_util::urange(0, 4)) @(vif.cb);
  endtask

  virtual task body();
    repeat (40) begin
      int t = seq_util::urange(0, 3);
      if (sb.cur_mode != 3 && seq_util::urange(0, 2) == 0) t = 3;
      do_req_clrclk(t);
    end
    $display("%s: %0d clears abandoned (clocks not stopped), %0d cleared at once", name(),
             n_abandoned, n_plain);
    if (n_abandoned < 5) seq_util::fail("too few clears with clocks that do not stop");
    if (n_plain < 3) seq_util::fail("too few clears with the clocks already stopped");
  endtask
endclass
