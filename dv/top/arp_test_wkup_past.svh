// Wake-up timer, values in the past (specification: wake-up timer, comparators rules 1, 2, 5 and
// 6, timing): a one-shot comparator enabled with value 0 matches in the cycle after its first
// compare, w + 2 from the enabling write strobe w, with late (WK_EVT_j match and late, the wake of
// its masked domain); a one-shot comparator enabled far ahead whose high word is then rewritten
// to 0 while it is enabled matches w + 2 from that write, late; a periodic comparator enabled
// with a value 100 cycles in the past and an interval of 400 matches once late (w + 2), then on
// time every 400 cycles.
// Cycle budget: a few hundred cycles per case.
class arp_test_wkup_past extends arp_test_wkup_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    logic        [63:0] v;
    logic        [31:0] r;
    longint             w;
    int unsigned        n0;
    int unsigned        n1;
    wkdv_setup();
    irq_only((32'd1 << IrqWkup) | (32'd1 << IrqDbg));
    // Value 0, enabled last
    program_cmp(0, 64'd0, 1'b0, 32'h0, 32'h1);
    wait_matches(0, 1, 100, "match of a value in the past");
    w = wk.wr_t[0];
    check(wk.first_match_t[0] == w + MatchLag && wk.match_late[0][0], $sformatf(
          "value 0: match in cycle %0d (late %b), the enabling write in %0d: expected w + 2, late",
          wk.first_match_t[0],
          wk.match_late[0][0],
          w
          ));
    wk_read(cmp_addr(0, WkEvt), r);
    check(r[1:0] == 2'b11, $sformatf("value in the past: WK_EVT 0x%08h, expected match and late", r
          ));
    wk_read(cmp_addr(0, WkCtrl), r);
    check(r[0] == 1'b0, $sformatf("value in the past: WK_CTRL 0x%08h, enable not cleared", r));
    // Far ahead, then the high word written to 0 while enabled
    v = wk.T + (64'd1 << 36);
    program_cmp(1, v, 1'b0, 32'h0, 32'h0);
    env.wait_cycles(50);
    check(wk.n_match[1] == 0, "a value far ahead matched");
    wk_wr(1, WkValHi, 32'h0);
    wait_matches(1, 1, 100, "match after the high word was written below the timestamp");
    w = wk.wr_t[1];
    check(wk.first_match_t[1] == w + MatchLag && wk.match_late[1][0], $sformatf(
          "high word rewritten: match in cycle %0d (late %b), the write in %0d: expected w + 2",
          wk.first_match_t[1],
          wk.match_late[1][0],
          w
          ));
    // Periodic, 100 cycles in the past with an interval of 400: one late match, then every 400
    n0 = wk.n_match[0];
    v  = wk.T - 64'd100;
    program_cmp(0, v, 1'b1, 32'd400, 32'h0);
    wait_matches(0, n0 + 3, 1500, "periodic matches after a value in the past");
    n1 = wk.match_t[0].size();
    check(wk.match_late[0][n1-3] && !wk.match_late[0][n1-2] && !wk.match_late[0][n1-1], $sformatf(
          "periodic from the past: late flags %b %b %b, expected 1 0 0",
          wk.match_late[0][n1-3],
          wk.match_late[0][n1-2],
          wk.match_late[0][n1-1]
          ));
    check(wk.match_t[0][n1-3] == wk.wr_t[0] + MatchLag, $sformatf(
          "periodic from the past: first match in %0d, the enabling write in %0d",
          wk.match_t[0][n1-3],
          wk.wr_t[0]
          ));
    check(wk.match_t[0][n1-1] - wk.match_t[0][n1-2] == 400, "periodic from the past: interval");
    wk_wr(0, WkCtrl, 32'h0);
    env.wait_cycles(50);
    irq_clear();
    env.check_status();
    wkdv_finish();
  endtask
endclass
