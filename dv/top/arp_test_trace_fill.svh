// The whole ring at the configuration's depth (specification: transition trace buffer, "RAM port,
// write pointer, wrap and stop", "Software read", type 10): security violations (non-secure
// writes to the secure registers of the trace range, in turn over seven offsets), one record
// each. Wrap mode: TRACE_DEPTH + 16 records, so the ring wraps once: WRAP set, WPTR 16, nothing
// lost, and the whole ring read back oldest first from WPTR, each word the violation the test
// made at that place of the sequence (type 10, instance 0, its address and the write bit) with a
// timestamp later than the one before. Stop mode after a restart: TRACE_DEPTH + 8 violations:
// STOP_FULL with WPTR 0 and nothing counted lost, the interrupt pending, and the first and last
// 32 words read back: word w holds violation w (the last 8 were not captured). The trace model
// checks each read and each RAM access in its cycle.
class arp_test_trace_fill extends arp_test_stats_base;
  localparam int unsigned Extra = 16;  // records past the depth in wrap mode
  localparam int unsigned NOff = 7;
  localparam int unsigned Edge = 32;  // words read back at each end of the ring in stop mode

  logic [9:0] offs[NOff];

  function new(arp_env env, string name);
    super.new(env, name);
    offs = '{TR_CTRL, TR_TYPE_EN, TR_PD_MASK, TR_TRIG_TYPES, TR_TRIG_POST, TR_RPTR, TR_CMD};
  endfunction

  function logic [15:0] viol_addr(int unsigned i);
    return tr_reg(offs[i%NOff]);
  endfunction

  // Violations i0 to i0 + n - 1 (non-secure writes of zero)
  task viols(int unsigned i0, int unsigned n);
    for (int unsigned i = i0; i < i0 + n; i++) env.wr(viol_addr(i), 32'h0, 4'hF, 1'b1);
  endtask

  // Reads n words from word w0 on; word j must hold violation v0 + j
  task read_ring(int unsigned w0, int unsigned n, int unsigned v0, longint ts_min, string what);
    logic        [31:0] lo;
    logic        [31:0] hi;
    longint             ts_prev;
    int unsigned        n_bad;
    ts_prev = ts_min;
    n_bad   = 0;
    env.wr(tr_reg(TR_RPTR), 32'(w0));
    for (int unsigned j = 0; j < n; j++) begin
      logic [15:0] a;
      env.read(tr_reg(TR_DATA_LO), lo);
      env.read(tr_reg(TR_DATA_HI), hi);
      a = viol_addr(v0 + j);
      if (!(lo[31:28] == 4'd10 && lo[27:22] == 6'd0 && lo[21:0] == {7'd0, 1'b1, a[15:2]} &&
            longint'(hi) > ts_prev)) begin
        n_bad++;
        check(1'b0, $sformatf(
              "%s: word %0d 0x%08h_%08h, expected violation %0d (write of 0x%04h) after 0x%08h",
              what,
              (w0 + j) % TRACE_DEPTH,
              hi,
              lo,
              v0 + j,
              a,
              ts_prev
              ));
      end
      ts_prev = longint'(hi);
    end
    $display("FILL %s %s: %0d words read from word %0d, %0d not as expected", name, what, n, w0,
             n_bad);
  endtask

  task obs_body();
    logic   [31:0] v;
    longint        ts0;
    setup_default();
    tr_wait_init("the fill");
    // Wrap mode
    tr_ctrl(1'b1, 1'b0, 1'b0);
    tr_restart();
    env.wait_cycles(4);
    ts0 = longint'(env.pmu_vif.wk_ts_lo);
    viols(0, TRACE_DEPTH + Extra);
    tr_drain("the wrap-mode records");
    env.read(tr_reg(TR_STATUS), v);
    check(v[2] && !v[3] && !v[4] && v[31:16] == Extra, $sformatf(
          "wrap mode: TR_STATUS 0x%08h, expected WRAP with WPTR %0d", v, Extra));
    env.read(tr_reg(TR_LOST), v);
    check(v == 0, $sformatf("wrap mode: TR_LOST %0d", v));
    read_ring(Extra, TRACE_DEPTH, Extra, ts0, "wrap");
    // Stop when full
    tr_ctrl(1'b1, 1'b1, 1'b0);
    tr_restart();
    env.wait_cycles(4);
    env.wr(REG_IRQ_EN, 32'h1 << IRQ_TRACE);
    ts0 = longint'(env.pmu_vif.wk_ts_lo);
    viols(0, TRACE_DEPTH + 8);
    tr_drain("the stop-mode records");
    env.sec.irqm.event_inst(IRQ_TRACE, 0);
    env.read(tr_reg(TR_STATUS), v);
    check(!v[2] && v[3] && !v[4] && !v[1] && v[31:16] == 0, $sformatf(
          "stop mode: TR_STATUS 0x%08h, expected STOP_FULL, not active, WPTR 0", v));
    env.read(tr_reg(TR_LOST), v);
    check(v == 0, $sformatf("stop mode: TR_LOST %0d (nothing counts while stopped)", v));
    env.read(REG_IRQ_RAW, v);
    check(v[IRQ_TRACE], $sformatf("IRQ_RAW 0x%08h without the TRACE source", v));
    // The first and the last words (the model has checked every record write at the port)
    read_ring(0, Edge, 0, ts0, "stop, first words");
    read_ring(TRACE_DEPTH - Edge, Edge, TRACE_DEPTH - Edge, ts0, "stop, last words");
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_TRACE);
    tr_ctrl(1'b0, 1'b0, 1'b0);
  endtask
endclass
