// Random power traffic with the statistics unit and the trace buffer both on (specification:
// statistics unit; transition trace buffer): random requests of random domains (queued, several in
// flight, all four modes), random device latencies and denies, clocks idle-gated and running at
// random, and between them at random: statistics reads of random counters, clears of a domain and
// of all, FREEZE and EN toggles; trace reads through the read pointer, status reads, restarts,
// lost-count clears, switches between wrap and stop mode, filters, a trigger armed at random,
// and violations from the non-secure world. Every read of both ranges is compared by the models,
// every access of the trace's RAM port checked in its cycle, every transition by the reference
// model and scoreboard. Ends with every domain settled, the trace drained and read back, and the
// counters of every domain read frozen. Rounds: +ROUNDS (default 60 at Bring-up, 40 at Phone).
class arp_test_trace_random extends arp_test_stats_base;
  int unsigned rounds;

  function new(arp_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = wide ? 40 : 60;
  endfunction

  task one_op();
    int unsigned d;
    d = $urandom_range(NUM_PD - 1, 0);
    case ($urandom_range(
        15, 0
    ))
      0, 1, 2: req(d, int'($urandom_range(3, 0)));
      3: begin
        env.wr(st_reg(d, ST_SEL), $urandom_range(15, 0));
        env.rd(st_reg(d, ST_LO));
        env.rd(st_reg(d, ST_HI));
      end
      4:       env.rd(st_reg(d, ST_LO));
      5: begin
        if ($urandom_range(3, 0) == 0) st_clear_all();
        else st_clear(d);
      end
      6:       st_ctrl($urandom_range(7, 0) != 0, $urandom_range(3, 0) == 0);
      7:       dom_idle(d, $urandom_range(1, 0));
      8: begin
        env.wr(tr_reg(TR_RPTR), $urandom_range(TRACE_DEPTH - 1, 0));
        env.rd(tr_reg(TR_DATA_LO));
        env.rd(tr_reg(TR_DATA_HI));
        env.rd(tr_reg(TR_DATA_LO));
      end
      9:       tr_status();
      10: begin
        if ($urandom_range(3, 0) == 0) tr_restart();
        else env.wr(tr_reg(TR_CMD), 32'h2);
      end
      11:      tr_ctrl($urandom_range(7, 0) != 0, $urandom_range(1, 0), $urandom_range(3, 0) == 0);
      12: begin
        env.wr(tr_reg(TR_TRIG_TYPES), $urandom() & TR_TYPE_EN_RST);
        env.wr(tr_reg(TR_TRIG_POST), $urandom_range(20, 0));
      end
      13: begin
        env.wr(tr_reg(TR_TYPE_EN), ($urandom_range(3, 0) == 0) ? $urandom() : 32'hFFFF_FFFF);
        env.wr(tr_reg(TR_PD_MASK), ($urandom_range(3, 0) == 0) ? $urandom() : 32'hFFFF_FFFF);
      end
      14:
      for (int i = 0; i < $urandom_range(6, 1); i++) begin
        env.wr(sec_reg(SEC_CTRL), 32'h0, 4'hF, 1'b1);
      end
      default: env.wait_cycles($urandom_range(60, 1));
    endcase
  endtask

  task obs_body();
    setup_default();
    env.drv.set_dev_behaviour(5, 0, 6);
    st_ctrl(1'b1, 1'b0);
    tr_ctrl(1'b1, 1'b0, 1'b0);
    for (int r = 0; r < rounds; r++) begin
      for (int k = 0; k < 8; k++) one_op();
      if (r % 10 == 9) begin
        for (int d = 0; d < NUM_PD; d++) dom_idle(d, 1'b0);
        settle($sformatf("round %0d", r));
      end
    end
    for (int d = 0; d < NUM_PD; d++) dom_idle(d, 1'b0);
    settle("the end of the rounds");
    tr_drain("the trace at the end");
    tr_status();
    tr_dump(0, wide ? 64 : TRACE_DEPTH);
    st_set(pd_all(), "the end");
  endtask
endclass
