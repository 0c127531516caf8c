// Statistics reads, clears and state changes against the flush (specification: statistics unit,
// rule 10 and "Read value": a read includes every count up to its cycle whatever the flush of its
// domain is doing): with every domain counting, rounds of class changes of every domain (its
// clocks idle-gated, or running again), reads of the counters of the domain two places after the
// one whose flush issued last (so the read's strobe tends to meet that domain's flush), a clear of
// such a domain between reads and a read right after it, and requests of other domains in
// flight. A read right behind a write executes at the read hold after it (register section,
// "Access classes"), and the reads behind it follow one round trip apart (eight cycles at
// Bring-up, two of the flush's four-cycle steps), so the first read of a group fixes the stage in
// which the group meets the flush; it waits past the hold by 0 to 3 cycles in turn. The stage of
// a domain's flush at each read, clear and class change is taken from the RAM port (the flush's
// RAM read is its issue, its RAM write the write stage): the test fails unless a read and a class
// change fell in each of the four stages and a clear fell on a flush in flight. Every read is
// compared by the cycle-exact model.
class arp_test_stats_flush extends arp_test_stats_base;
  // Register section, "Access classes": a read executes no earlier than the fifth aon_clk cycle
  // after the execute cycle of the command before it
  localparam int unsigned RdHold = 5;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task obs_body();
    int unsigned rounds;
    setup_default();
    all_to(pd_all(), ModeOn, "every domain ON");
    st_ctrl(1'b1, 1'b0);
    rounds = wide ? 12 : 16;
    for (int r = 0; r < rounds; r++) begin
      bit idle;
      idle = r % 2 == 0;
      for (int d = 0; d < NUM_PD; d++) begin
        dom_idle(d, idle);
        env.wr(st_reg(d, ST_SEL), 32'((r + d) % 16));
        // The group's first read past the read hold of the write before it, by 0 to 3 cycles in
        // turn (it executes as it arrives)
        env.wait_cycles(RdHold + (r * NUM_PD + d) % 4);
        for (int k = 0; k < (wide ? 6 : 3); k++) begin
          int unsigned x;
          x = (st.last_issued() + 1 + k) % NUM_PD;
          env.rd(st_reg(x, ST_LO));
        end
        env.rd(st_reg(d, ST_HI));
        if (wide || d % 2 == r % 2) begin
          int unsigned x;
          x = (st.last_issued() + (r + d) % 3) % NUM_PD;
          st_clear(x);
          env.rd(st_reg(x, ST_LO));
        end
      end
      if (r % 4 == 3) begin
        req(r % NUM_PD, ModeMemRet);
        env.rd(st_reg(r % NUM_PD, ST_LO));
        req(r % NUM_PD, ModeOn);
      end
    end
    settle("after the rounds");
    st_set(pd_all(), "the end");
    // A read takes the RAM port in its own cycle, so no flush issues in a read's cycle: reads
    // meet a flush in ADD, INC and WR
    for (int i = 0; i < 4; i++) begin
      if (i > 0) begin
        check(st.cov_rd_stage[i] > 0, $sformatf("no read with its domain's flush in stage %0d", i));
      end
      check(st.cov_chg_stage[i] > 0, $sformatf(
            "no class change with the domain's flush in stage %0d", i));
    end
    check(st.cov_clr_flush > 0, "no clear with the domain's flush in flight");
  endtask
endclass
