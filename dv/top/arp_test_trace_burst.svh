// The trace buffer's burst figure (specification: transition trace buffer, timing: "with all 24
// power domains ending a transition in the same cycle t and the trace enabled for them, all 24
// records are kept, none lost, and written in cycles t + 2 to t + 25 in the arbiter's order from
// R + 1, each with timestamp ts_lo_i of cycle t"), then lost records by a planted overload. Every
// device, clock and switch model answers with one fixed latency and a system state move takes
// every domain from ON to OFF in one command, so every domain starts, and ends, in one cycle.
// The test fails unless the ends fall in one cycle (the figure's condition), and then on any
// record not captured, lost, written out of the cycles t + 2 to t + 1 + NUM_PD, out of the
// arbiter's order or with another timestamp; the records are read back through TR_RPTR and their
// fields checked against the move (type 0, instance, ON to OFF, DONE, cause SYS). The trace model
// checks each RAM write in its cycle and every read. The overload: the same move again with a
// stream of non-secure writes to a secure register (each a security violation, a record of
// source B_X + 4) timed around the ends: the violation source waits behind the domains in the
// round robin and loses records (TR_LOST above zero, as the model counts them), while the 24
// domain records are still all kept.
class arp_test_trace_burst extends arp_test_stats_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  // The move of every domain to OFF with the trace enabled; returns the index in tr.evs of the
  // first record formed after the command
  task burst(output int e0, output longint dur, input bit overload, input longint lead);
    longint t_cmd;
    all_to(pd_all(), ModeOn, "every domain ON before the move");
    tr_wait_init("the burst");
    tr_restart();
    tr_ctrl(1'b1, 1'b0, 1'b0);
    env.wait_cycles(8);
    e0    = tr.evs.size();
    t_cmd = tr.t;
    sys_cmd(0);
    if (overload) begin
      env.wait_cycles(int'(lead));
      for (int i = 0; i < 48; i++) env.wr(sec_reg(SEC_CTRL), 32'h0, 4'hF, 1'b1);
    end
    wait_sys_idle("the move of every domain to OFF");
    tr_drain("the burst written");
    dur = -1;
    for (int i = e0; i < tr.evs.size(); i++) begin
      if (tr.evs[i].src < NUM_PD) begin
        dur = tr.evs[i].t - t_cmd;
        break;
      end
    end
  endtask

  task obs_body();
    int                 e0;
    longint             dur;
    longint             te;
    int                 n;
    int unsigned        nd;
    logic        [31:0] lo;
    logic        [31:0] hi;
    logic        [31:0] ts0;
    setup_default();
    env.drv.set_dev_behaviour(0, 3, 3);
    env.drv.set_brg_behaviour(0, 2, 2);
    env.drv.set_clk_behaviour(0, 2, 2, 1'b0);
    env.drv.set_seg_behaviour(4, 4, 2, 2);
    masks[0] = pd_all();
    for (int d = 0; d < NUM_PD; d++) modes[0][d] = ModeOff;
    write_row(0);
    burst(e0, dur, 1'b0, 0);
    // The figure's condition: every domain's end in one cycle
    te = -1;
    nd = 0;
    for (int i = e0; i < tr.evs.size(); i++) begin
      if (tr.evs[i].src >= NUM_PD) continue;
      nd++;
      if (te < 0) te = tr.evs[i].t;
      check(tr.evs[i].t == te, $sformatf(
            "the figure's condition: PD%0d ended in cycle %0d, PD%0d in cycle %0d",
            tr.evs[e0].src,
            te,
            tr.evs[i].src,
            tr.evs[i].t
            ));
    end
    check(nd == NUM_PD, $sformatf("%0d domain records formed by the move, expected %0d", nd, NUM_PD
          ));
    // Kept, none lost, each in its cycle, in the arbiter's order (from source 0: the restart set
    // the pointer to N_SRC - 1), with the timestamp of cycle t
    n = 0;
    for (int i = e0; i < tr.evs.size(); i++) begin
      if (tr.evs[i].src >= NUM_PD) continue;
      check(tr.evs[i].captured && !tr.evs[i].lost, $sformatf(
            "PD%0d's record not kept (captured %0b, lost %0b)",
            tr.evs[i].src,
            tr.evs[i].captured,
            tr.evs[i].lost
            ));
      check(tr.evs[i].wr_t == te + 2 + n && tr.evs[i].word == n, $sformatf(
            "PD%0d's record written in cycle %0d to word %0d, expected cycle %0d word %0d",
            tr.evs[i].src,
            tr.evs[i].wr_t,
            tr.evs[i].word,
            te + 2 + n,
            n
            ));
      n++;
    end
    $display("BURST %s: %0d domain ends in cycle %0d (command + %0d), written %0d to %0d", name,
             nd, te, dur, te + 2, te + 1 + n);
    // Read back: word w holds domain w's end, ON to OFF, DONE, cause SYS, one timestamp
    env.rd(tr_reg(TR_LOST));
    env.rd(tr_reg(TR_STATUS));
    env.wr(tr_reg(TR_RPTR), 32'h0);
    for (int w = 0; w < NUM_PD; w++) begin
      env.read(tr_reg(TR_DATA_LO), lo);
      env.read(tr_reg(TR_DATA_HI), hi);
      if (w == 0) ts0 = hi;
      check(
          lo[31:28] == 4'd0 && lo[27:22] == 6'(w) && lo[1:0] == 2'd3 && lo[3:2] == 2'd0 &&
            lo[6:4] == 3'd1 && lo[9:7] == 3'd3 && lo[10] == 1'b0 && hi == ts0,
          $sformatf(
          "word %0d: 0x%08h_%08h, expected PD%0d ON to OFF, DONE, cause SYS, timestamp 0x%08h",
          w,
          hi,
          lo,
          w,
          ts0
          ));
    end
    // The overload: violations through the grant window of the next burst
    burst(e0, dur, 1'b1, dur > 30 ? dur - 30 : 0);
    env.rd(tr_reg(TR_LOST));
    env.rd(tr_reg(TR_STATUS));
    check(tr.LOST > 0, "no record lost by the violations through the burst");
    n = 0;
    for (int i = e0; i < tr.evs.size(); i++) begin
      if (tr.evs[i].src >= NUM_PD) continue;
      n++;
      check(tr.evs[i].captured && !tr.evs[i].lost && tr.evs[i].wr_t >= 0, $sformatf(
            "overload: PD%0d's record not kept", tr.evs[i].src));
    end
    check(n == NUM_PD, $sformatf("overload: %0d domain records, expected %0d", n, NUM_PD));
    $display("OVERLOAD %s: %0d records lost by the model's count, TR_LOST %0d", name,
             tr.n_lost_model, tr.LOST);
    tr_dump(0, NUM_PD + 8);
    env.wr(tr_reg(TR_CMD), 32'h2);
    env.rd(tr_reg(TR_LOST));
  endtask
endclass
