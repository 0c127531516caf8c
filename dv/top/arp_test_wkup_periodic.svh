// Wake-up timer, periodic matches (specification: wake-up timer, comparators rules 1, 4 and 5,
// timing): comparator 0 periodic with interval 37 from a value ahead: the first match in t_V + 2,
// then one every 37 cycles with no drift, the value advanced by the interval (WK_VAL_LO reads
// the next value); comparator 1 periodic with interval 0 (acts as 1): a match every cycle (its
// WK_VAL_LO read four times meanwhile, one more at every cycle: predicted by the register model
// at each read's execute cycle; here: each read above the last), then disabled by a write;
// comparator 0 reprogrammed with interval 3 and a value 30 cycles in the past: a catch-up run of
// late matches in consecutive cycles, then one match every 3 cycles, WK_EVT reads match and late.
// Cycle budget: about 3,000 cycles of matches.
class arp_test_wkup_periodic extends arp_test_wkup_base;
  localparam int unsigned Ival = 37;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    logic        [63:0] v;
    longint             tv;
    logic        [31:0] r;
    int unsigned        n0;
    int unsigned        i0;
    int unsigned        nlate;
    wkdv_setup();
    irq_only((32'd1 << IrqWkup) | (32'd1 << IrqDbg));
    // Interval 37
    v = wk.T + 64'd1000;
    program_cmp(0, v, 1'b1, 32'(Ival), 32'h1);
    tv = wk.cycle_of(v);
    wait_matches(0, 8, 1000 + 10 * Ival, "periodic matches, interval 37");
    check(wk.first_match_t[0] == tv + MatchLag, $sformatf(
          "periodic: first match in cycle %0d, expected t_V + 2 = %0d",
          wk.first_match_t[0],
          tv + MatchLag
          ));
    for (int i = 1; i < wk.match_t[0].size(); i++) begin
      check(wk.match_t[0][i] - wk.match_t[0][i-1] == Ival && !wk.match_late[0][i], $sformatf(
            "periodic: match %0d %0d cycles after the last (late %b), interval %0d",
            i,
            wk.match_t[0][i] - wk.match_t[0][i-1],
            wk.match_late[0][i],
            Ival
            ));
    end
    wk_read(cmp_addr(0, WkValLo), r);
    check(r == 32'(v + 64'(Ival) * wk.n_match[0]) || r == 32'(v + 64'(Ival) * (wk.n_match[0] + 1)),
          $sformatf("periodic: WK_VAL_LO 0x%08h, not the value advanced by the matches", r));
    wk_wr(0, WkCtrl, 32'h0);
    // Interval 0 acts as 1: a match every cycle
    n0 = wk.n_match[1];
    v  = wk.T + 64'd400;
    program_cmp(1, v, 1'b1, 32'h0, 32'h0);
    wait_matches(1, n0 + 20, 600, "periodic matches, interval 0");
    begin
      logic [31:0] last;
      wk_read(cmp_addr(1, WkValLo), last);
      for (int k = 0; k < 3; k++) begin
        wk_read(cmp_addr(1, WkValLo), r);
        check(r > last, $sformatf(
              "interval 0: WK_VAL_LO_1 0x%08h after 0x%08h, not advanced", r, last));
        last = r;
      end
    end
    i0 = wk.match_t[1].size() - 20;
    for (int i = i0 + 1; i < wk.match_t[1].size(); i++) begin
      check(
          wk.match_t[1][i] - wk.match_t[1][i-1] == 1, $sformatf(
          "interval 0: matches %0d cycles apart, expected 1", wk.match_t[1][i] - wk.match_t[1][i-1]
          ));
    end
    wk_wr(1, WkCtrl, 32'h0);
    env.wait_cycles(20);
    n0 = wk.n_match[1];
    env.wait_cycles(100);
    check(wk.n_match[1] == n0, "interval 0: matches after the disable");
    // Catch-up run: interval 3, value 30 cycles in the past
    wk_wr(0, WkEvt, 32'h3);
    n0 = wk.n_match[0];
    v  = wk.T - 64'd30;
    wk_wr(0, WkValLo, v[31:0]);
    wk_wr(0, WkValHi, v[63:32]);
    wk_wr(0, WkIval, 32'd3);
    wk_wr(0, WkCtrl, 32'h3);
    wait_matches(0, n0 + 40, 400, "catch-up run and periodic matches, interval 3");
    nlate = 0;
    for (int i = wk.match_t[0].size() - 40; i < wk.match_t[0].size(); i++) begin
      if (wk.match_late[0][i]) begin
        nlate++;
        if (i > wk.match_t[0].size() - 40)
          check(wk.match_t[0][i] - wk.match_t[0][i-1] == 1,
                "catch-up: late matches not in consecutive cycles");
      end else if (i > 0 && !wk.match_late[0][i-1]) begin
        check(wk.match_t[0][i] - wk.match_t[0][i-1] == 3, $sformatf(
              "interval 3 after the catch-up: matches %0d cycles apart",
              wk.match_t[0][i] - wk.match_t[0][i-1]
              ));
      end
    end
    check(nlate >= 5, $sformatf("catch-up: %0d late matches, expected a run of them", nlate));
    wk_read(cmp_addr(0, WkEvt), r);
    check(r[1:0] == 2'b11, $sformatf("catch-up: WK_EVT 0x%08h, expected match and late", r));
    wk_wr(0, WkCtrl, 32'h0);
    env.wait_cycles(50);
    irq_clear();
    env.check_status();
    wkdv_finish();
  endtask
endclass
