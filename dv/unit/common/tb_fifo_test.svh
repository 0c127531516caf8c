// Test of one arp_async_fifo instance: four traffic phases, each with new random write and read
// clock periods (ratios 1:7 to 7:1) and phases; the first phase can be pinned by +clk= to
// apb_aon (write 400 MHz, read 200 MHz) or aon_apb. Phase 1 resets both ends together in the
// middle of its traffic (asynchronous assertion, release synchronous to each clock) and then runs
// new traffic. Every phase ends by draining the FIFO and checking the counts. A progress
// watchdog fails the test when no write or read completes for 200 slow-clock periods.
class tb_fifo_test;
  string             name;
  virtual tb_fifo_if vif;
  int unsigned       width;
  int unsigned       depth;
  int unsigned       n_items;
  tb_clk_src         wsrc;
  tb_clk_src         rsrc;
  tb_fifo_sb         sb;
  tb_fifo_writer     wr;
  tb_fifo_reader     rd;
  longint            total_push;
  longint            total_pop;

  function new(string name, virtual tb_fifo_if vif, virtual tb_src_clk_if cvif, int unsigned width,
               int unsigned depth, int unsigned n_items);
    this.name    = name;
    this.vif     = vif;
    this.width   = width;
    this.depth   = depth;
    this.n_items = n_items;
    wsrc         = new(cvif, 0, 1250, 1250, 0);
    rsrc         = new(cvif, 1, 2500, 2500, 0);
    sb           = new(name, depth);
    wr           = new(vif, sb, width);
    rd           = new(vif, sb);
    total_push   = 0;
    total_pop    = 0;
  endfunction

  // Picks write and read periods with a ratio n:d (1 to 7 each) and an offset that keeps the two
  // clocks from a fixed phase relation.
  function void pick_clocks(int phase, output longint wper, output longint rper);
    string       mode;
    int unsigned base;
    int unsigned n;
    int unsigned d;
    if (phase == 0 && $value$plusargs("clk=%s", mode) && mode == "apb_aon") begin
      wper = 2500;
      rper = 5000;
      return;
    end
    if (phase == 0 && $value$plusargs("clk=%s", mode) && mode == "aon_apb") begin
      wper = 5000;
      rper = 2500;
      return;
    end
    base = urand_range(1600, 3200);
    n    = urand_range(1, 7);
    d    = urand_range(1, 7);
    if ($urandom % 3 == 0) begin
      // extreme ratio, 1:7 or 7:1
      n = ($urandom % 2) ? 1 : 7;
      d = 8 - n;
    end
    wper = 2 * ((base * n + urand_range(0, 97)) / 2);
    rper = 2 * ((base * d + urand_range(0, 97)) / 2);
  endfunction

  function void set_clock(tb_clk_src src, longint per);
    src.hi_ps = per / 2;
    src.lo_ps = per - per / 2;
  endfunction

  // Asserts both resets together at a random time (asynchronously), applies the new clock
  // periods, and releases each reset synchronously to its own clock.
  task reset_both(longint wper, longint rper);
    longint slow;
    wr.enable = 1'b0;
    rd.enable = 1'b0;
    delay_ps(urand_range(0, 3000));
    wr.sample  = 1'b0;
    rd.sample  = 1'b0;
    vif.wrst_n = 1'b0;
    vif.rrst_n = 1'b0;
    total_push += sb.n_push;
    total_pop += sb.n_pop;
    sb.n_push = 0;
    sb.n_pop  = 0;
    sb.flush(now_ps());
    slow = (wsrc.period_ps() > rsrc.period_ps()) ? wsrc.period_ps() : rsrc.period_ps();
    set_clock(wsrc, wper);
    set_clock(rsrc, rper);
    sb.wper_ps = wper;
    sb.rper_ps = rper;
    if (wper > slow) slow = wper;
    if (rper > slow) slow = rper;
    delay_ps(4 * slow);
    fork
      begin
        repeat (urand_range(1, 3)) @(negedge vif.wclk);
        vif.wrst_n = 1'b1;
      end
      begin
        repeat (urand_range(1, 3)) @(negedge vif.rclk);
        vif.rrst_n = 1'b1;
      end
    join
    sb.flush(now_ps());
    wr.sample = 1'b1;
    rd.sample = 1'b1;
    repeat (2) @(posedge vif.wclk);
    wr.n_sent   = 0;
    wr.n_target = n_items;
    wr.enable   = 1'b1;
    rd.drain    = 1'b0;
    rd.enable   = 1'b1;
  endtask

  // Fails the test when neither side completes a transfer for 200 periods of the slower clock
  // while traffic is pending.
  task progress_watchdog();
    longint last;
    longint slow;
    last = -1;
    forever begin
      slow = (sb.wper_ps > sb.rper_ps) ? sb.wper_ps : sb.rper_ps;
      delay_ps(200 * slow);
      if (wr.enable && (wr.n_sent < wr.n_target || sb.q.size() != 0) &&
          sb.n_push + sb.n_pop + total_push + total_pop == last)
        $fatal(
            1,
            "%s: watchdog: no transfer for 200 periods (%0d of %0d written, %0d queued)",
            name,
            wr.n_sent,
            wr.n_target,
            sb.q.size()
        );
      last = sb.n_push + sb.n_pop + total_push + total_pop;
    end
  endtask

  // Waits until every write of the phase is accepted and read back, then checks the counts.
  task finish_phase(int phase);
    wait (wr.n_sent == wr.n_target);
    rd.drain = 1'b1;
    wait (sb.q.size() == 0);
    repeat (4) @(posedge vif.rclk);
    if (sb.n_push != n_items || sb.n_pop != n_items)
      check_fail($sformatf(
                 "%s phase %0d: %0d written, %0d read, %0d issued",
                 name,
                 phase,
                 sb.n_push,
                 sb.n_pop,
                 n_items
                 ));
  endtask

  task run();
    longint wper;
    longint rper;
    delay_ps(1000);  // reset was high since time 0: this assertion is an edge
    vif.wrst_n    = 1'b0;
    vif.rrst_n    = 1'b0;
    vif.wvalid    = 1'b0;
    vif.wdata     = '0;
    vif.rready    = 1'b0;
    wsrc.phase_ps = urand_range(0, 5000);
    rsrc.phase_ps = urand_range(0, 5000);
    wsrc.start();
    rsrc.start();
    wr.start();
    rd.start();
    sb.wper_ps = 10000;
    sb.rper_ps = 10000;
    fork
      progress_watchdog();
    join_none
    for (int phase = 0; phase < 4; phase++) begin
      pick_clocks(phase, wper, rper);
      $display("%s phase %0d: write period %0d ps, read period %0d ps", name, phase, wper, rper);
      reset_both(wper, rper);
      if (phase == 1) begin
        // reset both ends together in the middle of the traffic; the next phase starts with it
        wait (sb.n_push >= n_items / 3);
        delay_ps(urand_range(0, 20000));
        if (sb.q.size() == 0) wait (sb.q.size() != 0);
        $display("%s: reset with %0d entries queued after %0d writes", name, sb.q.size(),
                 sb.n_push);
      end else begin
        finish_phase(phase);
      end
    end
    total_push += sb.n_push;
    total_pop += sb.n_pop;
    if (sb.n_full_seen == 0)
      check_fail($sformatf("%s: the FIFO was never full: the overflow check did not run", name));
    if (sb.n_empty_seen == 0) check_fail($sformatf("%s: the FIFO was never seen empty", name));
    $display("%s: %0d writes, %0d reads, max occupancy %0d of %0d, full cycles %0d", name,
             total_push, total_pop, sb.max_occ, depth, sb.n_full_seen);
  endtask

endclass
