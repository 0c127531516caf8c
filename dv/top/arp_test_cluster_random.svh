// Clusters under power traffic (the cluster unit section of the specification): every cluster of
// the layout enabled (Bring-up one, Phone four) with a random idle mode and residency hysteresis,
// members in dynamic mode with random floors, woken by random wake pulses; random device and
// clock latencies; the idle modes and hysteresis rewritten now and then, the cluster registers
// read at random times. The reference model checks every transition (the cluster domain's own
// target lowered while held, ABORTED results) and every read. At the end every wake is low: each
// cluster must be held with its domain at the idle mode, and CL_COUNT must equal the cluster-down
// entries and aborts the test counts from the records at the pins.
class arp_test_cluster_random extends arp_test_cluster_base;
  localparam int unsigned Steps = 60;

  function new(arp_env env);
    super.new(env, "cluster_random");
  endfunction

  task body();
    int unsigned        seed;
    int unsigned        ncl;
    int unsigned        cds     [NUM_CLUSTER];
    logic        [31:0] mbs     [NUM_CLUSTER];
    int                 idles   [NUM_CLUSTER];
    int unsigned        ms      [          $];
    int                 ent_pins[NUM_CLUSTER];
    int                 abt_pins[NUM_CLUSTER];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    setup_default();
    env.drv.set_dev_behaviour(0, 0, 6);
    env.drv.set_clk_behaviour(0, 0, 4, 1'b0);
    all_inactive();
    ncl = (NUM_PD >= 24) ? NUM_CLUSTER : 1;
    for (int k = 0; k < ncl; k++) begin
      int unsigned        cd;
      logic        [31:0] mb;
      layout(k, cd, mb);
      cds[k]   = cd;
      mbs[k]   = mb;
      idles[k] = $urandom_range(2, 0);
      for (int d = 0; d < NUM_PD; d++) if (mb[d]) ms.push_back(d);
      cl_setup(k, cd, mb, idles[k], $urandom_range(50, 1), $urandom_range(2, 0), $urandom_range(
               12, 2));
    end
    for (int i = 0; i < Steps; i++) begin
      int unsigned x;
      x = $urandom_range(99, 0);
      if (x < 60) begin
        // Wake pulses of a few members
        int unsigned n;
        n = $urandom_range(3, 1);
        for (int j = 0; j < n; j++) wake(ms[$urandom_range(ms.size()-1, 0)], 1'b1);
        env.wait_cycles($urandom_range(150, 1));
        foreach (ms[j]) if ($urandom_range(1, 0)) wake(ms[j], 1'b0);
      end else if (x < 70) begin
        int unsigned k;
        k        = $urandom_range(ncl - 1, 0);
        idles[k] = $urandom_range(2, 0);
        cl_wr(k, ClCtrl, ctrl_word(1'b1, idles[k], cds[k]));
      end else if (x < 78) begin
        cl_wr($urandom_range(ncl - 1, 0), ClHyst, $urandom_range(60, 0));
      end else if (x < 90) begin
        logic        [31:0] v;
        int unsigned        k;
        k = $urandom_range(ncl - 1, 0);
        cl_rd(k, ClStatus, v);
        cl_rd(k, ClMdown, v);
        cl_rd(k, ClCount, v);
      end else begin
        env.drv.set_dev_behaviour(0, 0, $urandom_range(40, 0));
      end
      env.wait_cycles($urandom_range(300, 1));
    end
    foreach (ms[j]) wake(ms[j], 1'b0);
    env.drv.set_dev_behaviour(0, 0, 2);
    settle("every wake low", 40000);
    env.wait_cycles(200);
    // Entries and aborts at the pins, per cluster domain
    for (int k = 0; k < ncl; k++) begin
      ent_pins[k] = 0;
      abt_pins[k] = 0;
    end
    foreach (env.mon.closed_q[i]) begin
      arp_dom_record r;
      r = env.mon.closed_q[i];
      for (int k = 0; k < ncl; k++) begin
        if (r.d != cds[k]) continue;
        if (r.from_mode == ModeOn && r.to_mode != ModeOn && r.to_mode >= 0) ent_pins[k]++;
        if (r.from_mode == ModeOn && r.to_mode == ModeOn && !r.denied && r.tuples.size() == 0)
          abt_pins[k]++;
      end
    end
    for (int k = 0; k < ncl; k++) begin
      int ent;
      int abt;
      expect_status(k, StHold, $sformatf("cluster %0d at the end", k), 1, 1, 0);
      check(env.mon.settled[cds[k]] == idles[k], $sformatf(
            "cluster %0d: domain settled at %s, idle mode %s",
            k,
            arp_dom_record::mode_name(
                env.mon.settled[cds[k]]
            ),
            arp_dom_record::mode_name(
                idles[k]
            )
            ));
      read_count(k, ent, abt);
      $display("CLUSTER %s random: cluster %0d: %0d entries, %0d aborts", CFG_NAME, k, ent, abt);
      check(ent == ent_pins[k] && abt == abt_pins[k], $sformatf(
            "cluster %0d: CL_COUNT entries %0d aborts %0d, the pins show %0d and %0d",
            k,
            ent,
            abt,
            ent_pins[k],
            abt_pins[k]
            ));
      cl_wr(k, ClEvt, 32'h7);
    end
    env.wr(RegIrqRaw, 32'h1 << IrqCluster);
    env.wr(RegPdWake, 32'hFFFF_FFFF);
    env.wr(RegIrqRaw, 32'h1 << IrqWake);
    settle("end");
    env.check_status();
  endtask
endclass
