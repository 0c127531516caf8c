// Random test of the wake-up timer, the debug power requests and power traffic (specification:
// wake-up timer; debug power requests; the power path): every domain in software mode, a
// dependency row (domain 1 a child of domain 0); 120 steps, each one of: a comparator programmed
// one-shot or periodic (interval 1 to 300) with a value in the past, near or far ahead and a
// random mask; a comparator disabled; an event clear; a register or timestamp-pair read of either
// world; a debug request raised or dropped on a random domain (asynchronously); a software
// request of a random mode for a random domain; a wait of up to 300 cycles. The timer and debug
// models compare every cycle, the power model every transition and read; at the end every debug
// request is dropped, every comparator disabled and the domains settle where the model expects.
// Cycle budget: 120 steps of at most about 400 cycles, then the settle.
class arp_test_wkup_random extends arp_test_wkup_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    int unsigned        seed;
    bit                 err;
    logic        [31:0] r;
    logic        [63:0] ts;
    logic        [31:0] all_pd;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    all_pd = (NUM_PD >= 32) ? 32'hFFFF_FFFF : ((32'd1 << NUM_PD) - 1);
    wkdv_setup();
    dep(1, 32'h1, err);
    check(!err, "dependency row refused");
    irq_only((32'd1 << IrqWkup) | (32'd1 << IrqDbg), 1'b1);
    for (int step = 0; step < 120; step++) begin
      int unsigned a;
      int unsigned j;
      int unsigned d;
      j = $urandom_range(0, NC - 1);
      d = $urandom_range(0, NUM_PD - 1);
      a = $urandom_range(0, 99);
      if (a < 15) begin
        logic        [63:0] v;
        int unsigned        k;
        k = $urandom_range(0, 9);
        if (k < 3) v = wk.T - 64'($urandom_range(0, 2000));
        else if (k < 8) v = wk.T + 64'($urandom_range(80, 1500));
        else v = wk.T + (64'd1 << 34);
        program_cmp(j, v, $urandom_range(0, 1), $urandom_range(1, 300), $urandom() & all_pd);
      end else if (a < 22) begin
        wk_wr(j, WkCtrl, 32'h0);
      end else if (a < 28) begin
        wk_wr(j, WkEvt, 32'h3);
      end else if (a < 36) begin
        read_ts($urandom_range(0, 1), ts, $urandom_range(0, 1));
      end else if (a < 42) begin
        wk_read(cmp_addr(j, 5'($urandom_range(0, 5) * 4)), r);
      end else if (a < 56) begin
        dbg_set(d, !env.pmu_vif.dbg_req[d]);
      end else if (a < 60) begin
        dbg_read(10'($urandom_range(0, 2) * 4), r, $urandom_range(0, 1));
      end else if (a < 63) begin
        env.wr(DbgBase + DbgEvt, $urandom());
      end else if (a < 78) begin
        // Never a request to a full queue (a held domain would stall the register port)
        if (env.model.queued(d) + 1 < QDEPTH) sw_req(d, $urandom_range(0, 3));
      end else if (a < 82) begin
        env.wr(RegPdWake, $urandom());
      end else begin
        env.wait_cycles($urandom_range(1, 300));
      end
    end
    for (int d = 0; d < NUM_PD; d++) if (env.pmu_vif.dbg_req[d]) dbg_set(d, 1'b0);
    for (int j = 0; j < NC; j++) wk_wr(j, WkCtrl, 32'h0);
    settle("end of the random steps", 40000);
    irq_clear();
    env.check_status();
    $display(
        "WKUP RANDOM %s: cover oneshot %0d periodic %0d past %0d catch-up %0d; debug off %0d %s",
        name, wk.c_oneshot, wk.c_periodic, wk.c_past, wk.c_catchup, dbg.c_off,
        $sformatf("entry %0d software below ON %0d", dbg.c_entry, dbg.c_swoff));
    wkdv_finish();
  endtask
endclass
