// APB4 requester agent: driver and monitor in one. Runs transfers through the driver clocking
// block, back to back (the next setup phase in the cycle the previous access completes) unless
// the transaction asks for idle cycles first. PPROT[1] is the transaction's world (0 secure, 1
// non-secure); PPROT[0] and PPROT[2] are random. A test that asks for it gets the world of each
// transfer drawn at random (pick_nonsec, with ns_pct percent non-secure). Measures access-phase
// wait states, checks PSLVERR against the caller's expectation and keeps wait-state statistics
// per access kind. An APB reset (presetn low) during a transfer abandons it: the bus goes idle
// and the transaction is marked aborted.
class arp_apb_master;
  virtual arp_apb_intf vif;
  semaphore lock;
  longint cycle;
  realtime t_evt;  // time of the last driver clocking event seen
  int unsigned timeout_cycles;  // an access longer than this fails the test
  bit trace;  // +APB_TRACE: print every transfer
  int unsigned ns_pct;  // pick_nonsec: percentage of non-secure transfers
  int unsigned n_nonsec;  // transfers driven with PPROT[1] high
  // Statistics
  int unsigned n_xfer;
  int unsigned n_abort;  // transfers abandoned by an APB reset
  int unsigned n_err_mismatch;
  int unsigned max_wait_posted;  // over posted writes
  int unsigned max_wait_other;
  int unsigned wait_hist[8];  // posted writes: 0..6 wait states, 7: more
  arp_apb_txn last;  // the transfer that completed last (or was abandoned)

  function new(virtual arp_apb_intf vif);
    this.vif       = vif;
    lock           = new(1);
    cycle          = 0;
    t_evt          = -1.0;
    timeout_cycles = 20000;
    trace          = $test$plusargs("APB_TRACE");
    ns_pct         = 50;
    clear_stats();
  endfunction

  function void clear_stats();
    n_xfer          = 0;
    n_abort         = 0;
    n_err_mismatch  = 0;
    n_nonsec        = 0;
    max_wait_posted = 0;
    max_wait_other  = 0;
    foreach (wait_hist[i]) wait_hist[i] = 0;
  endfunction

  // A random world for a transfer: 1 (non-secure) with ns_pct percent.
  function bit pick_nonsec();
    return ($urandom_range(99, 0) < ns_pct);
  endfunction

  task count_cycles();
    forever begin
      @(vif.drv_cb);
      cycle++;
      t_evt = $realtime;
    end
  endtask

  // Waits for the next driver clocking event; requests driven right after it are sampled by the
  // completer at the following edge.
  task next_edge();
    @(vif.drv_cb);
    t_evt = $realtime;
  endtask

  task idle_bus();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endtask

  // One transfer. posted: the access class is a posted write (for the statistics).
  task xfer(arp_apb_txn t, bit posted = 1'b0);
    int unsigned w;
    lock.get();
    // A transfer starts right after a clocking event: back to back when the previous transfer
    // completed in this time step, otherwise at the next edge
    if ($realtime != t_evt) next_edge();
    repeat (t.idle_before) begin
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      next_edge();
    end
    // Setup phase
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= t.write;
    vif.paddr   <= t.addr;
    vif.pwdata  <= t.write ? t.wdata : 32'h0;
    vif.pstrb   <= t.write ? t.strb : 4'h0;
    t.pprot = {1'($urandom_range(1, 0)), t.nonsec, 1'($urandom_range(1, 0))};
    vif.pprot <= t.pprot;
    if (t.nonsec) n_nonsec++;
    next_edge();
    // Access phase: the first sample is PREADY in the first access cycle
    vif.penable <= 1'b1;
    next_edge();
    w = 0;
    while (vif.drv_cb.pready !== 1'b1 || vif.presetn !== 1'b1) begin
      if (vif.presetn !== 1'b1) begin
        t.aborted   = 1'b1;
        t.waits     = w;
        t.t_done    = cycle;
        t.t_done_rt = $realtime;
        vif.psel    <= 1'b0;
        vif.penable <= 1'b0;
        n_abort++;
        last = t;
        if (trace) $display("%t APB aborted by presetn: %s", $realtime, t.sprint());
        lock.put();
        return;
      end
      w++;
      if (w > timeout_cycles) begin
        $error("APB: no PREADY within %0d cycles: %s", timeout_cycles, t.sprint());
        $fatal(1, "APB access hung");
      end
      next_edge();
    end
    t.rdata     = vif.drv_cb.prdata;
    t.err       = vif.drv_cb.pslverr;
    t.waits     = w;
    t.t_done    = cycle;
    t.t_done_rt = $realtime;
    // Back to idle unless the caller starts the next setup phase in this same cycle
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    n_xfer++;
    last = t;
    if (trace) $display("%t APB %s", $realtime, t.sprint());
    if (posted) begin
      if (w > max_wait_posted) max_wait_posted = w;
      wait_hist[(w>7)?7 : w]++;
    end else if (w > max_wait_other) begin
      max_wait_other = w;
    end
    if (t.chk_err && t.err !== t.exp_err) begin
      n_err_mismatch++;
      $error("APB: PSLVERR %0b, expected %0b: %s", t.err, t.exp_err, t.sprint());
    end
    lock.put();
  endtask
endclass
