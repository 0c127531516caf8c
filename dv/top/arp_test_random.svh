// Random end-to-end traffic on a fixed seed: random policy requests to every domain (all four
// modes, or OFF and ON only with +MODES=2), random dependency rows (refused writes included),
// random distributor modes, weights, budget, step delays and latency classes, random device,
// bridge and clock behaviour (accept, deny, latency, activity), random switch latencies, and a
// power-on reset under traffic. The scoreboard and assertions check every cycle; after each
// round the state settles and every status register is compared with the model. Every domain
// must run OFF and ON at least once. +ROUNDS=<n> sets the number of rounds. Queues are filled past
// their depth and the register port's wait states checked (see random_requests); +FULL_QUEUES=0
// keeps one entry of every queue free instead.
class arp_test_random extends arp_test_base;
  int unsigned rounds;
  int unsigned modes;
  int unsigned n_bp_waits;  // posted writes that met a full command FIFO
  bit          full_queues;  // fill queues past their depth (backpressure); +FULL_QUEUES=0: not

  function new(arp_env env);
    super.new(env, "random");
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = (NUM_PD > 4) ? 6 : 10;
    if (!$value$plusargs("MODES=%d", modes)) modes = 4;
    n_bp_waits = 0;
    if (!$value$plusargs("FULL_QUEUES=%d", full_queues)) full_queues = 1'b1;
  endfunction

  function int pick_mode();
    if (modes == 2) return ($urandom_range(1, 0) == 1) ? 3 : 0;
    return int'($urandom_range(3, 0));
  endfunction

  task randomize_config();
    int unsigned wmax;
    wmax = 0;
    for (int d = 0; d < NUM_PD; d++) begin
      int unsigned        wl;
      int unsigned        wr_;
      logic        [31:0] dly;
      wl  = $urandom_range(8, 1);
      wr_ = $urandom_range(8, 1);
      if (wl > wmax) wmax = wl;
      if (wr_ > wmax) wmax = wr_;
      env.wr(env.regs.pd_addr(d, PD_CTRL), {
             16'd0, 10'd0, 2'd0, 1'b0, 1'($urandom_range(1, 0)), 1'($urandom_range(1, 0)), 1'b0});
      env.wr(env.regs.pd_addr(d, PD_WEIGHT), 32'((wr_ << 8) | wl));
      for (int k = 0; k < 4; k++) begin
        dly = {4{8'h0}};
        for (int b = 0; b < 4; b++)
        if ($urandom_range(3, 0) == 0) dly[8*b+:8] = 8'($urandom_range(3, 1));
        env.wr(env.regs.pd_addr(d, PD_DLY0 + 4 * k), dly);
      end
    end
    env.wr(REG_INRUSH_BUDGET, 32'($urandom_range(40, wmax)));
    env.wr(REG_INRUSH_AGE, 32'($urandom_range(64, 4)));
    env.wr(REG_DLY_PRESCALE, 32'($urandom_range(1, 0)));
    for (int c = 0; c < NUM_CLK; c++) begin
      env.wr(env.regs.clk_addr(c, CLK_CFG), ($urandom_range(3, 0) == 0) ? 32'h0003_0100 : 32'h0);
    end
  endtask

  task random_deps();
    int n;
    n = $urandom_range(NUM_PD, 1);
    repeat (n) begin
      int unsigned        c;
      logic        [31:0] row;
      bit                 e;
      c   = $urandom_range(NUM_PD - 1, 0);
      row = '0;
      // Mostly lower-numbered parents (acyclic), sometimes any domain (a cycle is possible)
      for (int p = 0; p < NUM_PD; p++) begin
        if ($urandom_range(NUM_PD, 0) < 2 && (p < c || $urandom_range(9, 0) == 0)) row[p] = 1'b1;
      end
      if ($urandom_range(15, 0) == 0) row[c] = 1'b1;
      dep(c, row, e);
    end
  endtask

  // Random requests. Unless +FULL_QUEUES=0, up to one more per domain than its queue holds, so that
  // full queues stall the register port (APB wait states); a request to a full queue is written
  // only when the model shows that queue draining without further writes (a queue whose domain
  // may stay held ON by a child never drains, and the register port would then stall for good,
  // as specified). Otherwise one entry of every queue stays free. Most requests differ from the
  // domain's last target, so that a lost write shows as a missing transition.
  task random_requests();
    for (int d = 0; d < NUM_PD; d++) begin
      int k;
      k = $urandom_range(full_queues ? QDEPTH + 1 : 3, 1);
      repeat (k) begin
        int m;
        if (!full_queues && env.model.queued(d) + 1 >= QDEPTH) break;
        if (env.model.queued(d) >= QDEPTH && env.model.may_be_held_on(d)) break;
        m = pick_mode();
        if (m == env.model.last_target(d) && $urandom_range(4, 0) != 0) m = pick_mode();
        req(d, m);
        if ($urandom_range(3, 0) == 0) env.wait_cycles($urandom_range(40, 1));
      end
    end
  endtask

  // Queue backpressure: one domain's queue filled past its depth with back-to-back requests,
  // then back-to-back posted writes (the inrush age register, rewritten with its value) until the
  // command FIFO behind the stalled request is full and the register port inserts wait states.
  // The model fails any posted write that waits while every queue has room.
  task backpressure();
    int unsigned        d;
    int                 n;
    logic        [31:0] age;
    arp_apb_txn         t;
    int unsigned        order[$];
    // The first domain, in random order, whose queue is sure to drain
    for (int x = 0; x < NUM_PD; x++) order.push_back(x);
    order.shuffle();
    while (order.size() > 0 && env.model.may_be_held_on(order[0])) void'(order.pop_front());
    if (order.size() == 0) return;
    d = order[0];
    n = 0;
    while (env.model.queued(
        d
    ) <= QDEPTH && n < QDEPTH + 2) begin
      int m;
      m = pick_mode();
      if (m == env.model.last_target(d)) m = (m == 3) ? 0 : 3;
      req(d, m);
      n++;
    end
    age = env.regs.get_rw(REG_INRUSH_AGE);
    repeat (24) begin
      env.write(REG_INRUSH_AGE, age, 4'hF, 0, t);
      if (t.waits > 0) n_bp_waits++;
    end
  endtask

  task clear_events();
    env.wr(REG_PD_DONE, 32'hFFFF_FFFF);
    env.wr(REG_PD_DENY, 32'hFFFF_FFFF);
    env.wr(REG_PD_FAULT, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_RAW, IRQ_ALL);
  endtask

  task body();
    int unsigned rst_round;
    env.watchdog_cycles = 100000 + rounds * 40000;
    setup_default();
    env.drv.set_dev_behaviour(10, 0, 6);
    env.drv.set_brg_behaviour(5, 0, 4);
    env.drv.set_clk_behaviour(5, 0, 3, 1'b1);
    env.drv.set_seg_behaviour(1, 20, 1, 10);
    randomize_config();
    rst_round = rounds / 2;
    for (int r = 0; r < rounds; r++) begin
      random_deps();
      random_requests();
      if (full_queues && r % 2 == 1) backpressure();
      if (r == rst_round) begin
        // Power-on reset under traffic, then the same set-up again
        env.wait_cycles($urandom_range(300, 20));
        env.por(5);
        setup_default();
        env.drv.set_dev_behaviour(10, 0, 6);
        env.drv.set_brg_behaviour(5, 0, 4);
        env.drv.set_clk_behaviour(5, 0, 3, 1'b1);
        env.drv.set_seg_behaviour(1, 20, 1, 10);
        randomize_config();
        continue;
      end
      settle($sformatf("round %0d", r), 20000);
      env.drv.set_clk_behaviour(5, 0, 3, 1'b0);
      env.wait_cycles(100);
      env.check_status();
      clear_events();
      env.drv.set_clk_behaviour(5, 0, 3, 1'b1);
    end
    // Every domain OFF -> ON -> OFF without dependencies or denies, so each runs both ways
    env.drv.set_dev_behaviour(0, 0, 6);
    env.drv.set_brg_behaviour(0, 0, 4);
    env.drv.set_clk_behaviour(0, 0, 3, 1'b1);
    for (int d = 0; d < NUM_PD; d++) begin
      bit e;
      dep(d, 32'h0, e);
    end
    for (int d = 0; d < NUM_PD; d++) req(d, 3);
    settle("final ON", 20000);
    for (int d = 0; d < NUM_PD; d++) req(d, 0);
    settle("final OFF", 20000);
    env.drv.set_clk_behaviour(5, 0, 3, 1'b0);
    env.wait_cycles(100);
    env.check_status();
    for (int d = 0; d < NUM_PD; d++) begin
      int on;
      int off;
      on  = 0;
      off = 0;
      for (int f = 0; f < 4; f++) begin
        on += env.cov.pair_hits[d][f][3];
        off += env.cov.pair_hits[d][f][0];
      end
      check(on > 0 && off > 0, $sformatf("PD%0d did not run both ON and OFF", d));
    end
    $display("RANDOM: %0d posted writes waited behind a full queue", n_bp_waits);
    if (full_queues) begin
      check(n_bp_waits > 0, "no posted write met a full queue: backpressure not exercised");
    end
  endtask
endclass
