// Statistics saturation from a bench deposit (specification: statistics unit, rule 9: a counter
// holds MAX with its flag once its count passes MAX, a count of exactly MAX is not saturated, the
// flag stays until a clear): 2^48 - 1 counted cycles cannot be simulated, so with counting never
// enabled since the reset (nothing pending, no clear waiting) the bench writes the RAM word of two
// domains with counters near their top (arp_stats_probe_pkg::dep_req) and the model takes the same
// counts. Then: every counter read at its deposit (RES[OFF] at exactly 2^48 - 1, no flag), counting
// enabled: ON_RUN residency past its top (flag set, value held), entries into ON_IDLE and ON_RUN
// to exactly 2^32 - 1 and past it, ON_IDLE residency past its top, DENIED past its top; a clear
// ends every flag. The test checks each value and flag from its own deposit and sequence; the
// model checks every read.
class arp_test_stats_sat extends arp_test_stats_base;
  localparam longint M48 = (longint'(1) << 48) - 1;
  localparam longint M32 = (longint'(1) << 32) - 1;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task deposit(int unsigned d, longint v[13]);
    arp_stats_probe_pkg::dep_d = d;
    foreach (v[i]) arp_stats_probe_pkg::dep_cnt[i] = v[i];
    arp_stats_probe_pkg::dep_req = 1'b1;
    `ARP_WAIT_UNTIL(arp_stats_probe_pkg::dep_done, 10, "the bench's deposit")
    arp_stats_probe_pkg::dep_done = 1'b0;
    st.deposit(d, v);
  endtask

  task sat_expect(int unsigned d, int unsigned i, longint exp, bit fexp, string what);
    longint v;
    bit     f;
    st_cnt(d, i, v, f);
    check(v == exp && f == fexp, $sformatf(
          "%s: PD%0d counter %0d reads %0d flag %0b, expected %0d flag %0b",
          what,
          d,
          i,
          v,
          f,
          exp,
          fexp
          ));
  endtask

  task obs_body();
    longint      v [13];
    int unsigned d;
    int unsigned e;
    setup_default();
    all_to(pd_all(), ModeOn, "every domain ON");
    env.rd(stats_reg(STATS_STATUS));
    d = 0;
    e = NUM_PD - 1;
    foreach (v[i]) v[i] = 0;
    v[0]  = M48;
    v[3]  = M48 - 300;
    v[4]  = M48 - 3;
    v[8]  = M32 - 1;
    v[9]  = M32 - 1;
    v[10] = M32;
    v[11] = M32 - 2;
    v[12] = M32 - 1;
    deposit(d, v);
    foreach (v[i]) v[i] = 0;
    v[3] = M48 - 40;
    v[2] = 1234567;
    deposit(e, v);
    st_dom(d);
    st_dom(e);
    sat_expect(d, 0, M48, 1'b0, "OFF residency at exactly its top");
    sat_expect(d, 10, M32, 1'b0, "DENIED at exactly its top");
    st_ctrl(1'b1, 1'b0);
    env.wait_cycles(400);
    sat_expect(d, 3, M48, 1'b1, "ON_RUN residency past its top");
    sat_expect(e, 3, M48, 1'b1, "ON_RUN residency past its top");
    sat_expect(e, 2, 1234567, 1'b0, "FULL_RET residency at its deposit");
    // ON_IDLE and back: each entry count to exactly its top
    dom_idle(d, 1'b1);
    wait_cls(d, 4, 2000, "idle-gated");
    dom_idle(d, 1'b0);
    wait_cls(d, 3, 2000, "running again");
    sat_expect(d, 9, M32, 1'b0, "ON_IDLE entries at exactly their top");
    sat_expect(d, 8, M32, 1'b0, "ON_RUN entries at exactly their top");
    dom_idle(d, 1'b1);
    wait_cls(d, 4, 2000, "idle-gated again");
    env.wait_cycles(20);
    dom_idle(d, 1'b0);
    wait_cls(d, 3, 2000, "running again");
    sat_expect(d, 9, M32, 1'b1, "ON_IDLE entries past their top");
    sat_expect(d, 8, M32, 1'b1, "ON_RUN entries past their top");
    sat_expect(d, 4, M48, 1'b1, "ON_IDLE residency past its top");
    deny_once(d, ModeOff);
    sat_expect(d, 10, M32, 1'b1, "DENIED past its top");
    sat_expect(d, 11, M32 - 2, 1'b0, "ABORTED at its deposit");
    st_dom(d);
    st_clear(d);
    env.wait_cycles(4);
    for (int i = 0; i < 13; i++) begin
      longint x;
      bit     f;
      st_cnt(d, i, x, f);
      check(!f && x < 100, $sformatf("PD%0d counter %0d after the clear: %0d flag %0b", d, i, x, f
            ));
    end
    st_set(pd_all(), "the end");
  endtask
endclass
