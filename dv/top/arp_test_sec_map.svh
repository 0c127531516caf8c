// Security map test (specification: register section, "Security split", access rules and the
// attribute of every register): every register of the map, and the first unmapped word of each
// block, read from both worlds at reset (every resource secure); then after each attribute setting
// (every resource secure, three random settings, every resource non-secure) a random sample of
// each range of the map (one word of each access class the range holds, an unmapped word among
// them, up to five words, from any of the range's blocks) read from both worlds, each read
// checked against the register model and the reference model, written from the non-secure world
// (values that would act if a secure register took them: keys, mode changes) and read back from
// both worlds; then another sample written from the secure world. Each pass runs with
// SEC_CTRL.ERR_EN clear and set (PSLVERR on a violating read or checked write). Some domains are
// ON with requests completing, so status and event registers hold values of both worlds. The
// violation record is compared after every pass and the interrupt lines at the end of each. The
// whole map in every pass took the Phone run past the run script's wall-clock limit; the sample
// per range keeps it to a few minutes. Each phase ends a hang at its cycle watchdog (the base's).
// The wake-up timer's registers are read after time has passed: before the first pass the test
// bench's jump moves the timestamp to a random high word (the snapshots the LO reads load are not
// zero), comparator 1 runs a catch-up of late periodic matches from a value four intervals and 100
// cycles in the past (interval 2^24 cycles: five late matches in consecutive cycles, the value
// advanced five times, the next match far past the test's end), and before each pass comparator 0
// matches once, one-shot, from a value in the past (its enable cleared, its events set); each
// pass after the first draws SEC_WKUP_NS at random (every comparator non-secure in the last). The
// register model predicts every word of ranges 10 and 11 at the cycle its read executes; the WKUP
// pending bits of those matches are told to the interrupt model.
class arp_test_sec_map extends arp_test_sec_base;
  localparam int unsigned WkIval = 32'h0100_0000;

  function new(arp_env env);
    super.new(env, "sec_map");
  endfunction

  // Waits for n matches in all of comparator j (the timer model's count, compared with the
  // design's pulses every cycle), then its WKUP pending bit is set.
  task wk_wait(int unsigned j, int unsigned n, string what);
    `ARP_WAIT_UNTIL(env.model.wk.n_match[j] >= n, 100, what)
    env.wait_cycles(4);
    env.sec.irqm.event_inst(IRQ_WKUP, j);
  endtask

  // The timestamp moved by the test bench's jump to a random high word, then comparator 1's
  // catch-up run: five late matches in consecutive cycles, then none for about 2^24 cycles.
  task timer_setup();
    logic [63:0] v;
    phase("the timestamp jump and the catch-up run of comparator 1", acc_cycles(5) + 200);
    env.pmu_vif.wk_jump_to  = {32'($urandom_range(32'h7FFF_FFFF, 1)), $urandom()};
    env.pmu_vif.wk_jump_req = 1'b1;
    env.wait_cycles(3);
    env.pmu_vif.wk_jump_req = 1'b0;
    env.wait_cycles(1);
    check(env.model.wk.T[63:32] != 0, "the timestamp jump did not reach the timer model");
    v = env.model.wk.T - 64'(4 * 64'(WkIval)) - 64'd100;
    env.wr(wk_cmp_reg(1, WK_CTRL), 32'h0);
    env.wr(wk_cmp_reg(1, WK_VAL_LO), v[31:0]);
    env.wr(wk_cmp_reg(1, WK_VAL_HI), v[63:32]);
    env.wr(wk_cmp_reg(1, WK_IVAL), WkIval);
    env.wr(wk_cmp_reg(1, WK_CTRL), 32'h3);
    wk_wait(1, 5, "the catch-up run of comparator 1");
  endtask

  // Comparator 0 one-shot with a value in the past: one late match (its enable cleared).
  task timer_oneshot();
    logic        [63:0] v;
    int unsigned        n;
    phase("the one-shot match of comparator 0", acc_cycles(4) + 200);
    n = env.model.wk.n_match[0];
    v = env.model.wk.T - 64'($urandom_range(5000, 1));
    env.wr(wk_cmp_reg(0, WK_CTRL), 32'h0);
    env.wr(wk_cmp_reg(0, WK_VAL_LO), v[31:0]);
    env.wr(wk_cmp_reg(0, WK_VAL_HI), v[63:32]);
    env.wr(wk_cmp_reg(0, WK_CTRL), 32'h1);
    wk_wait(0, n + 1, "the one-shot match of comparator 0");
  endtask

  // One pass over the map with the attributes set: a random sample of each range (sample_map),
  // drawn again for each ERR_EN setting and for the secure writes.
  task pass(string when);
    logic [15:0] q[$];
    timer_oneshot();
    for (int e = 0; e < 2; e++) begin
      err_en(e[0]);
      sample_map(q);
      read_list(q, $sformatf("%s, ERR_EN %0d", when, e));
      check_viol(when);
      write_list(q, 1'b1, $sformatf("%s, ERR_EN %0d, after non-secure writes", when, e));
      check_viol(when);
      settle($sformatf("%s: settled after the non-secure writes", when));
      env.check_status();
      irq_regs();
      lines(when);
      clear_viol();
      check_viol(when);
    end
    sample_map(q);
    write_list(q, 1'b0, $sformatf("%s, after secure writes", when));
    settle($sformatf("%s: settled after the secure writes", when));
    env.check_status();
    irq_regs();
    lines(when);
  endtask

  task sec_body();
    // At reset: every resource secure
    read_map("at reset");
    check_viol("at reset");
    irq_regs();
    setup_default();
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_EN, 32'hFFFF_FFFF);
    for (int d = 0; d < NUM_PD; d += 2) req(d, 3);
    settle("every other domain ON");
    timer_setup();
    pass("all secure");
    for (int n = 0; n < 3; n++) begin
      random_attrs();
      env.wr(sec_reg(SEC_WKUP_NS), $urandom());
      env.rd(sec_reg(SEC_WKUP_NS));
      pass($sformatf("random attributes %0d", n));
    end
    // Every resource non-secure
    set_attrs('1, '1, '1);
    env.wr(sec_reg(SEC_WKUP_NS), '1);
    pass("all non-secure");
    $display("REGISTER MODEL %s: %s", name, env.regs.live_text());
  endtask
endclass
