// The trace's and the statistics unit's RAM clear walks after reset (specification: shared
// definitions, RAM wrapper; transition trace buffer, "Clear walk"; statistics unit, rule 2): the
// test starts right after the power-on reset (no idle cycles), reads TR_STATUS and STATS_STATUS
// while the walks run, writes TR_RPTR and reads TR_DATA_LO and TR_DATA_HI before INIT_DONE (no
// fetch, DATA_VALID 0, zero data; the pointer still moves), and a statistics counter before its
// walk is done; then waits for INIT_DONE and reads back words of the trace RAM (every word at
// Bring-up; the first and last 64 at Phone): each reads 0. The trace model checks the walk's zero
// write of word i in cycle i at the RAM port, and no other access before it ends; every read is
// compared by the models. Run twice: a second power-on reset walks again.
class arp_test_trace_walk extends arp_test_stats_base;
  function new(arp_env env, string name);
    super.new(env, name);
    env.post_por_cycles = 0;
  endfunction

  task walk_pass(string what);
    logic [31:0] v;
    env.rd(tr_reg(TR_STATUS));
    env.rd(stats_reg(STATS_STATUS));
    env.rd(st_reg(0, ST_LO));
    env.wr(tr_reg(TR_RPTR), 32'h3);
    env.rd(tr_reg(TR_DATA_LO));
    env.rd(tr_reg(TR_DATA_HI));
    env.rd(tr_reg(TR_RPTR));
    env.rd(tr_reg(TR_STATUS));
    `ARP_WAIT_UNTIL(tr.t > TRACE_DEPTH + 2, TRACE_DEPTH + 200, {what, ": the trace's walk"})
    env.rd(tr_reg(TR_STATUS));
    env.rd(stats_reg(STATS_STATUS));
    env.rd(tr_reg(TR_INFO));
    if (wide) begin
      tr_dump(0, 64);
      tr_dump(TRACE_DEPTH - 64, 64);
    end else begin
      tr_dump(0, TRACE_DEPTH);
    end
    env.read(tr_reg(TR_DATA_LO), v);
    check(v == 0, $sformatf("%s: a word of the trace RAM reads 0x%08h after the walk", what, v));
    check(tr.n_acc_checked >= TRACE_DEPTH, $sformatf(
          "%s: %0d RAM accesses checked, fewer than the walk's %0d",
          what,
          tr.n_acc_checked,
          TRACE_DEPTH
          ));
  endtask

  task obs_body();
    walk_pass("after the first reset");
    env.por();
    tr.n_acc_checked = 0;
    walk_pass("after the second reset");
  endtask
endclass
