// Both ranges from both worlds (specification: statistics unit, registers and attributes: a
// domain's block follows its power domain's attribute, the globals are secure only; transition
// trace buffer, registers: the whole range is secure only, a non-secure access never reaches the
// unit): with SEC_PD_NS at a random setting, then every domain non-secure, and SEC_CTRL.ERR_EN
// clear and set, every register of both ranges (Phone: the blocks of four domains) read and
// written from both worlds; a non-secure read of TR_DATA_HI does not advance the pointer (the
// next secure read finds it unchanged); the violations' own records in the trace (type 10,
// address and direction). The register model predicts each access's verdict (violation,
// PSLVERR, ignored), the unit models every read that reaches a unit.
class arp_test_trace_sec extends arp_test_stats_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task both_worlds(string what);
    logic [9:0] tr_off[$];
    for (int d = 0; d < NUM_PD; d++) begin
      if (!sample () [d]) continue;
      for (int w = 0; w < 2; w++) begin
        env.wr(st_reg(d, ST_SEL), 32'(d + 3 * w), 4'hF, w[0]);
        env.rd(st_reg(d, ST_SEL), w[0]);
        env.rd(st_reg(d, ST_LO), w[0]);
        env.rd(st_reg(d, ST_HI), w[0]);
        if (d == 0) env.wr(st_reg(d, ST_CMD), 32'h1, 4'hF, w[0]);
      end
    end
    for (int w = 1; w >= 0; w--) begin
      env.wr(stats_reg(STATS_CTRL), 32'h1, 4'hF, w[0]);
      env.rd(stats_reg(STATS_CTRL), w[0]);
      env.rd(stats_reg(STATS_STATUS), w[0]);
      env.wr(stats_reg(STATS_CMD), 32'h0, 4'hF, w[0]);
    end
    tr_off = '{
        TR_CTRL,
        TR_TYPE_EN,
        TR_PD_MASK,
        TR_TRIG_TYPES,
        TR_TRIG_POST,
        TR_STATUS,
        TR_TRIG_POS,
        TR_LOST,
        TR_RPTR,
        TR_DATA_LO,
        TR_DATA_HI,
        TR_CMD,
        TR_INFO
    };
    foreach (tr_off[i]) begin
      env.rd(tr_reg(tr_off[i]), 1'b1);
      env.rd(tr_reg(tr_off[i]), 1'b0);
    end
    env.wr(tr_reg(TR_CTRL), 32'h0, 4'hF, 1'b1);
    env.wr(tr_reg(TR_RPTR), 32'h5, 4'hF, 1'b1);
    env.wr(tr_reg(TR_CMD), 32'h1, 4'hF, 1'b1);
    env.rd(tr_reg(TR_RPTR), 1'b0);
    env.rd(tr_reg(TR_DATA_HI), 1'b1);
    env.rd(tr_reg(TR_RPTR), 1'b0);
    env.rd(tr_reg(TR_CTRL), 1'b0);
    // Unmapped words of both ranges, from both worlds
    env.rd(16'(STATS_BASE + 16'h0200), 1'b0);
    env.rd(16'(STATS_BASE + 16'h030C), 1'b1);
    env.rd(16'(TRACE_BASE + 16'h0034), 1'b0);
    if (NUM_PD < 32) env.rd(st_reg(NUM_PD, ST_LO), 1'b0);
    tr_drain({what, ": the violations' records"});
    tr_status();
    $display("%t %s: both ranges from both worlds", $realtime, what);
  endtask

  // Domains whose blocks are accessed: every one at Bring-up; at Phone the first, the last and
  // two between (the run's length), with random attributes drawn over all of them
  function logic [31:0] sample ();
    if (!wide) return pd_all();
    return (32'h1 << 0) | (32'h1 << 1) | (32'h1 << (NUM_PD / 2)) | (32'h1 << (NUM_PD - 1));
  endfunction

  task obs_body();
    setup_default();
    st_ctrl(1'b1, 1'b0);
    tr_ctrl(1'b1, 1'b0, 1'b0);
    all_to(pd_all(), ModeOn, "every domain ON");
    env.wr(sec_reg(SEC_PD_NS), $urandom() & pd_all());
    both_worlds("random attributes");
    env.wr(sec_reg(SEC_CTRL), 32'h1);
    both_worlds("random attributes, ERR_EN");
    env.wr(sec_reg(SEC_PD_NS), pd_all());
    both_worlds("every domain non-secure, ERR_EN");
    env.wr(sec_reg(SEC_CTRL), 32'h0);
    env.wr(sec_reg(SEC_PD_NS), 32'h0);
    both_worlds("every domain secure");
    tr_dump(0, tr.WPTR);
    st_set(sample (), "the end");
    check(tr.cov_type[10] > 0, "no violation record written");
  endtask
endclass
