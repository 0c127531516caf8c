// Wake-up timer, one-shot matches (specification: wake-up timer, comparators rules 1 to 3,
// events and interrupt, timing): every comparator programmed one-shot ahead of the timestamp with
// a mask naming one power domain (software mode: a wake event, PD_WAKE bit and IRQ_WAKE),
// comparators 0 and 1 on the same value (two matches in one cycle). Each match comes in t_V + 2
// of the model's timestamp, once; the enable reads 0 after it, WK_EVT_j reads match without late,
// the WKUP pending bit and the interrupt line follow (line check), the masked domain's PD_WAKE bit
// is set. A comparator far ahead never matches, and nothing matches again in the following
// cycles. WK_CTRL_0 and WK_EVT_0 are read over and over from 80 cycles before comparator 0's
// match to 40 cycles after it, so that reads execute on both sides of the enable's clear and the
// event's set (each read predicted by the register model at its execute cycle and by the timer
// model at its strobe; here: the enable reads 1 in some read and 0 in a later one, never 1 after
// a 0). Cycle budget: 1,500 + 200 per comparator cycles to the last match.
class arp_test_wkup_oneshot extends arp_test_wkup_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    logic        [63:0] v     [NC];
    longint             tv    [NC];
    logic        [31:0] r;
    int unsigned        far_j;
    logic        [63:0] t0;
    wkdv_setup();
    irq_only((32'd1 << IrqWkup) | (32'd1 << IrqDbg));
    far_j = NC - 1;
    t0    = wk.T;
    for (int j = 0; j < NC; j++) begin
      v[j] = t0 + 64'(1500 + 200 * ((j == 1) ? 0 : j));
      if (j == far_j && NC > 2) v[j] = wk.T + (64'd1 << 40);
      program_cmp(j, v[j], 1'b0, 32'h0, 32'd1 << (j % NUM_PD));
      tv[j] = wk.cycle_of(v[j]);
      check(tv[j] > wk.t + 10, $sformatf(
            "comparator %0d: value 0x%016h no longer ahead after programming (test error)", j, v[j]
            ));
    end
    // Reads of comparator 0's enable and events across its match
    `ARP_WAIT_UNTIL(wk.t >= tv[0] - 80, 1500, "80 cycles before comparator 0's value")
    begin
      int unsigned n1;
      int unsigned n0;
      n1 = 0;
      n0 = 0;
      while (wk.t < tv[0] + MatchLag + 40) begin
        wk_read(cmp_addr(0, WkCtrl), r);
        if (r[0]) n1++;
        else n0++;
        check(!(r[0] && n0 > 0), $sformatf("WK_CTRL_0 0x%08h: enable read 1 after a 0", r));
        wk_read(cmp_addr(0, WkEvt), r);
      end
      check(n1 > 0 && n0 > 0, $sformatf(
            "WK_CTRL_0 around the match: %0d reads with the enable, %0d without: not both", n1, n0
            ));
    end
    for (int j = 0; j < NC; j++) begin
      if (j == far_j && NC > 2) continue;
      wait_matches(j, 1, 1500 + 200 * NC, "one-shot match");
      check(wk.first_match_t[j] == tv[j] + MatchLag, $sformatf(
            "comparator %0d: match in cycle %0d, expected t_V + 2 = %0d",
            j,
            wk.first_match_t[j],
            tv[j] + MatchLag
            ));
      check(!wk.match_late[j][0], $sformatf("comparator %0d: a value ahead matched late", j));
    end
    check(wk.first_match_t[0] == wk.first_match_t[1],
          "comparators 0 and 1 on one value: not one cycle");
    env.wait_cycles(200);
    for (int j = 0; j < NC; j++) begin
      wk_read(cmp_addr(j, WkCtrl), r);
      if (j == far_j && NC > 2) begin
        check(r[0] == 1'b1 && wk.n_match[j] == 0, $sformatf(
              "comparator %0d far ahead: WK_CTRL 0x%08h, %0d matches", j, r, wk.n_match[j]));
        continue;
      end
      check(r[0] == 1'b0, $sformatf("comparator %0d: WK_CTRL 0x%08h, enable not cleared", j, r));
      check(wk.n_match[j] == 1, $sformatf("comparator %0d: %0d matches, one-shot", j, wk.n_match[j]
            ));
      wk_read(cmp_addr(j, WkEvt), r);
      check(r[1:0] == 2'b01, $sformatf("comparator %0d: WK_EVT 0x%08h, expected match only", j, r));
      wk_wr(j, WkEvt, 32'h3);
      wk_read(cmp_addr(j, WkEvt), r);
      check(r[1:0] == 2'b00, $sformatf("comparator %0d: WK_EVT 0x%08h after the clear", j, r));
    end
    env.read(RegIrqRaw, r, 1'b0);
    check(r[IrqWkup] == 1'b1, $sformatf("IRQ_RAW 0x%08h: WKUP not pending", r));
    check(env.pmu_vif.irq === 1'b1, "irq_s_o low with WKUP pending and enabled");
    // The masked domains' wake events (the power model predicts PD_WAKE and IRQ_WAKE)
    env.read(RegPdWake, r);
    for (int j = 0; j < NC; j++) begin
      if (j == far_j && NC > 2) continue;
      check(r[j%NUM_PD] == 1'b1, $sformatf("PD_WAKE 0x%08h: domain %0d not woken", r, j % NUM_PD));
    end
    irq_clear();
    check(env.pmu_vif.irq === 1'b0, "irq_s_o high after the WKUP clear");
    env.wait_cycles(500);
    for (int j = 0; j < NC; j++) begin
      if (j == far_j && NC > 2) continue;
      check(wk.n_match[j] == 1, $sformatf("comparator %0d matched again", j));
    end
    env.check_status();
    wkdv_finish();
  endtask
endclass
