// Statistics residency over a directed sequence (specification: statistics unit, cycle behaviour
// rules 1 to 11): counting enabled before the clear walk ends (INIT_DONE, STATS_STATUS), every
// domain through ON running, ON with every clock idle-gated, ON running again, MEM_RET, FULL_RET,
// OFF and ON; a DENIED result of one domain and a FAULT of another (a withheld switch
// acknowledge, then the fault clear); FREEZE and EN off held across idle cycles (the counts
// unchanged, read twice); a clear of one domain and of all; the whole set of counters of every
// domain (Phone: of four of them) read frozen at the end. Every read is compared by the
// cycle-exact model; the test itself checks what its sequence fixes (Phone: on the same four
// domains): one entry into ON_IDLE per domain, at least one into every other class, one DENIED
// and one FAULT, a longest transition up and down, the counts unchanged while frozen or disabled.
class arp_test_stats_res extends arp_test_stats_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task obs_body();
    longint v0;
    longint v1;
    bit     f;
    int     dd;
    int     df;
    st_ctrl(1'b1, 1'b0);
    env.rd(stats_reg(STATS_STATUS));
    env.rd(stats_reg(STATS_CTRL));
    setup_default();
    env.rd(stats_reg(STATS_STATUS));
    all_to(pd_all(), ModeOn, "every domain ON");
    for (int d = 0; d < NUM_PD; d++) dom_idle(d, 1'b1);
    for (int d = 0; d < NUM_PD; d++) wait_cls(d, 4, 2000, "idle-gated");
    st_dom(0);
    for (int d = 0; d < NUM_PD; d++) dom_idle(d, 1'b0);
    for (int d = 0; d < NUM_PD; d++) wait_cls(d, 3, 2000, "running again");
    all_to(pd_all(), ModeMemRet, "every domain MEM_RET");
    all_to(pd_all(), ModeFullRet, "every domain FULL_RET");
    all_to(pd_all(), ModeOff, "every domain OFF");
    all_to(pd_all(), ModeOn, "every domain ON again");
    dd = NUM_PD - 1;
    df = 0;
    deny_once(dd, ModeOff);
    fault_once(df, 64);
    req(df, ModeOn);
    settle("the faulted domain ON again");
    // The sequence's own figures (Phone: a sample of the domains, the first, the last and two
    // between, to keep the run short; the model compares every read either way)
    for (int d = 0; d < NUM_PD; d++) begin
      if (wide && !(d inside {0, 1, NUM_PD / 2, NUM_PD - 1})) continue;
      st_expect(d, 5 + 4, 1, "entries into ON_IDLE");
      for (int c = 0; c < 4; c++) begin
        st_cnt(d, 5 + c, v0, f);
        check(v0 >= 1, $sformatf("PD%0d: no entry into class %0d counted", d, c));
      end
      st_cnt(d, 13, v0, f);
      check(v0 > 0, $sformatf("PD%0d: no longest transition up", d));
      st_cnt(d, 14, v0, f);
      check(v0 > 0, $sformatf("PD%0d: no longest transition down", d));
    end
    st_expect(dd, 10, 1, "DENIED results");
    st_expect(df, 12, 1, "FAULT results");
    // Frozen and disabled: the counts stand still
    st_ctrl(1'b1, 1'b1);
    st_cnt(1, 3, v0, f);
    env.wait_cycles(200);
    st_cnt(1, 3, v1, f);
    check(v1 == v0, $sformatf("PD1 ON_RUN residency moved while frozen: %0d to %0d", v0, v1));
    env.rd(stats_reg(STATS_STATUS));
    st_ctrl(1'b0, 1'b0);
    st_cnt(1, 3, v0, f);
    env.wait_cycles(200);
    st_cnt(1, 3, v1, f);
    check(v1 == v0, $sformatf("PD1 ON_RUN residency moved while disabled: %0d to %0d", v0, v1));
    env.rd(stats_reg(STATS_STATUS));
    st_ctrl(1'b1, 1'b0);
    st_cnt(1, 3, v0, f);
    env.wait_cycles(200);
    st_cnt(1, 3, v1, f);
    check(v1 > v0 + 200, $sformatf("PD1 ON_RUN residency %0d to %0d over 200 counted cycles", v0, v1
          ));
    // Clears: one domain, then all
    st_clear(1);
    st_dom(1);
    st_set(sample (), "before the clear of every domain");
    st_clear_all();
    st_dom(0);
    all_to(pd_all(), ModeOff, "every domain OFF after the clear");
    st_set(sample (), "the end");
  endtask

  // Domains whose whole counter set is read: every one at Bring-up; at Phone the first, the
  // last and two between
  function logic [31:0] sample ();
    if (!wide) return pd_all();
    return (32'h1 << 0) | (32'h1 << 1) | (32'h1 << (NUM_PD / 2)) | (32'h1 << (NUM_PD - 1));
  endfunction
endclass
