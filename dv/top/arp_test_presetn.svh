// APB-only reset under traffic: presetn_i falls at a random point of random register traffic,
// with the power domains idle, while por_n stays high. The specification (register block
// microarchitecture, resets): an APB reset flushes the APB slave only; every command already
// pushed into the command FIFO still executes in aon_clk, a transfer cut by the reset is not
// completed on APB, and a cut read's late response is dropped. Checked against the model:
// - a read cut by the reset: the next reads (issued 0 to 3 apb_clk cycles after the release, or
//   +RELEASE_GAP=<n> to n + 3) return their own register's value, never the cut read's late
//   response;
// - posted writes that completed on APB before the reset take effect; a write cut by the reset
//   leaves its register at its old or its new value (the model then follows what the read showed);
// - every register reads back as the model holds it; no domain moves; the port works normally
//   afterwards.
class arp_test_presetn extends arp_test_base;
  // aon_clk cycles after its APB completion by which a posted write has certainly taken effect
  // (the specification's 4, at most 5, aon_clk edges, with margin)
  localparam int unsigned SAFE_AON = 10;

  logic [15:0] scratch[$];  // read/write registers with no effect on idle domains
  int unsigned n_cut_reads;
  int unsigned n_cut_writes;
  longint t_rst;  // aon_clk cycle of the last APB reset assertion; -1 before it
  int unsigned gap_min;  // +RELEASE_GAP=<n>: apb_clk cycles from the release to the next transfer

  function new(arp_env env);
    super.new(env, "presetn");
    n_cut_reads  = 0;
    n_cut_writes = 0;
    t_rst        = -1;
    if (!$value$plusargs("RELEASE_GAP=%d", gap_min)) gap_min = 0;
  endfunction

  // A new value for a scratch register, different from the one the model holds.
  function logic [31:0] new_value(logic [15:0] a);
    arp_reg_model::cls_e         c;
    arp_reg_model::kind_e        k;
    int unsigned                 i;
    logic                 [31:0] m;
    logic                 [31:0] v;
    env.regs.decode(a, c, k, i);
    m = env.regs.rw_mask(k);
    do v = $urandom & m; while (v == env.regs.get_rw(a));
    return v;
  endfunction

  // APB reset for a few apb_clk cycles, after `delay` apb_clk cycles.
  task apb_reset(int unsigned delay);
    repeat (delay) @(posedge env.apb_vif.clk);
    #(100ps);
    env.apb_vif.presetn = 1'b0;
    t_rst               = env.cycle();
    repeat ($urandom_range(6, 3)) @(posedge env.apb_vif.clk);
    #(100ps);
    env.apb_vif.presetn = 1'b1;
  endtask

  // A read that the reset cuts; then reads of other registers at once.
  task cut_read();
    arp_apb_txn        t;
    logic       [15:0] victim;
    logic       [15:0] next;
    logic       [31:0] v;
    victim = scratch[$urandom_range(scratch.size()-1, 0)];
    // Sometimes the posted writes before it are still in flight
    if ($urandom_range(1, 0)) env.wait_cycles(SAFE_AON);
    t = new(1'b0, victim);
    void'(env.model.new_cmd(-1));
    fork
      env.apb.xfer(t, 1'b0);
      apb_reset($urandom_range(8, 1));
    join
    if (t.aborted) begin
      n_cut_reads++;
      env.model.cmd_aborted();
    end else begin
      env.model.cmd_completed(t.waits, 1'b0, 1'b1);
      check(t.rdata == env.regs.get_rw(victim), $sformatf(
            "read of 0x%04h completed before the reset with 0x%08h, expected 0x%08h",
            victim,
            t.rdata,
            env.regs.get_rw(
                victim
            )
            ));
    end
    // The next reads: other registers, whose values differ from the cut read's
    repeat ($urandom_range(gap_min + 3, gap_min)) @(posedge env.apb_vif.clk);
    for (int k = 0; k < 3; k++) begin
      do
      next = scratch[$urandom_range(scratch.size()-1, 0)];
      while (next == victim || env.regs.get_rw(
          next
      ) == env.regs.get_rw(
          victim
      ));
      env.rd(next);
    end
    env.rd(victim);
  endtask

  // A burst of posted writes to distinct registers that the reset cuts.
  task cut_writes();
    logic   [15:0] a      [$];
    logic   [31:0] old_v  [$];
    logic   [31:0] new_v  [$];
    longint        done_t [$];
    bit            aborted[$];
    int            n;
    n = $urandom_range(8, 2);
    a = scratch;
    a.shuffle();
    a = a[0:n-1];
    foreach (a[i]) begin
      old_v.push_back(env.regs.get_rw(a[i]));
      new_v.push_back(new_value(a[i]));
    end
    t_rst = -1;
    fork
      begin
        foreach (a[i]) begin
          arp_apb_txn t;
          if (env.apb_vif.presetn !== 1'b1 || t_rst >= 0) break;
          t = new(1'b1, a[i], new_v[i]);
          void'(env.model.new_cmd(-1));
          env.apb.xfer(t, 1'b1);
          done_t.push_back(env.cycle());
          aborted.push_back(t.aborted);
          if (t.aborted) env.model.cmd_aborted();
          else env.model.cmd_completed(t.waits, 1'b1, 1'b0);
        end
      end
      apb_reset($urandom_range(4 * n, 1));
    join
    repeat (gap_min) @(posedge env.apb_vif.clk);
    // Each write: completed on APB (taken), cut by the reset (either value), or never issued
    foreach (a[i]) begin
      logic [31:0] v;
      if (i >= done_t.size()) begin
        env.regs.put_rw(a[i], old_v[i], 4'hF);
        env.rd(a[i]);
      end else if (!aborted[i]) begin
        env.regs.put_rw(a[i], new_v[i], 4'hF);
        env.rd(a[i]);
      end else begin
        n_cut_writes++;
        env.read(a[i], v, 1'b0);
        check(v == old_v[i] || v == new_v[i], $sformatf(
              "0x%04h reads 0x%08h after a write cut by the APB reset: neither 0x%08h nor 0x%08h",
              a[i],
              v,
              old_v[i],
              new_v[i]
              ));
        env.regs.put_rw(a[i], v, 4'hF);
      end
    end
  endtask

  task body();
    int unsigned rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 40;
    setup_default();
    for (int d = 0; d < NUM_PD; d++) begin
      scratch.push_back(env.regs.pd_addr(d, PD_WAKE_MASK));
      scratch.push_back(env.regs.pd_addr(d, PD_DLY0));
      scratch.push_back(env.regs.pd_addr(d, PD_DLY1));
      scratch.push_back(env.regs.pd_addr(d, PD_DLY2));
      scratch.push_back(env.regs.pd_addr(d, PD_DLY3));
    end
    // Distinct values everywhere to start
    foreach (scratch[i]) env.wr(scratch[i], new_value(scratch[i]));
    for (int r = 0; r < rounds; r++) begin
      // Random traffic between the resets: writes and checked reads
      repeat ($urandom_range(
          6, 1
      )) begin
        logic [15:0] x;
        x = scratch[$urandom_range(scratch.size()-1, 0)];
        if ($urandom_range(1, 0)) env.wr(x, new_value(x));
        else env.rd(x);
      end
      if (r % 3 == 2) cut_writes();
      else cut_read();
    end
    // Everything as the model holds it; the domains never moved
    foreach (scratch[i]) env.rd(scratch[i]);
    env.rd(REG_ID);
    env.rd(REG_CONFIG0);
    env.rd(REG_CONFIG1);
    env.check_status();
    for (int d = 0; d < NUM_PD; d++) begin
      check(env.mon.rec[d] == null && env.mon.settled[d] == 0, $sformatf(
            "PD%0d moved during the register traffic", d));
    end
    // The port still works: a domain goes ON and OFF
    req(0, 3);
    settle("PD0 ON after the APB resets");
    req(0, 0);
    settle("PD0 OFF");
    env.check_status();
    $display("PRESETN: %0d reads and %0d posted writes cut by an APB reset", n_cut_reads,
             n_cut_writes);
    check(n_cut_reads > rounds / 3, "too few reads were cut by the APB reset");
  endtask
endclass
