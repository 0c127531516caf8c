// SEC_VIOL_POP, the violation record's read and clear (specification: register section, "Security
// range"): a secure read returns SEC_VIOL_INFO's address and PWRITE, SEC_VIOL_COUNT in [27:20] and
// the valid bit, and clears the record in the cycle the read executes, so no violation is lost: a
// violation executed before the read is in the value, one executed after it starts the new record
// (count 1, its address). Violations land right before the read (posted writes back to back with
// it, executing in the aon_clk cycles just before the read's), in the read's own cycle (a
// non-secure read of SEC_VIOL_POP, itself a violation, which clears nothing) and right after it
// (the first command the APB issues once the read completes). The register model predicts every
// value; independently of it, the counts popped plus the count left add up to the violations
// issued (no saturation), and SEC_VIOL_INFO and SEC_VIOL_COUNT read zero right after a pop.
// With ERR_EN set the non-secure read answers PSLVERR. 300 violations saturate the count (255),
// and one pop clears it. The test fails at once if SEC_VIOL_POP is not mapped (PSLVERR).
class arp_test_sec_pop extends arp_test_sec_base;
  // Rounds of at most 2 MAX_BURST violating posted writes and up to four reads each (the phase
  // watchdog's bound of each round); the saturation burst of 300 writes
  localparam int unsigned ROUNDS = 40;
  localparam int unsigned MAX_BURST = 6;

  int unsigned n_issued;  // violations issued since the last clear seen by a pop
  int unsigned n_popped;

  function new(arp_env env);
    super.new(env, "sec_pop");
  endfunction

  // A posted non-secure write of a secure-only register: a violation with no effect
  task viol_write(int unsigned i);
    logic [15:0] a;
    a = (i % 2 == 0) ? REG_INRUSH_AGE : REG_DLY_PRESCALE;
    env.wr(a, probe_value(a, 1'b1), 4'hF, 1'b1);
    n_issued++;
  endtask

  // A secure pop; returns the count it showed (checked against the model by the read itself)
  task pop(string when, output int unsigned cnt);
    logic [31:0] v;
    env.read(sec_reg(SEC_VIOL_POP), v, 1'b1, 1'b0);
    cnt = v[SEC_POP_CNT_LSB+:8];
    n_popped += cnt;
    check(v[SEC_VIOL_VALID] == (cnt != 0), $sformatf(
          "%s: SEC_VIOL_POP 0x%08h: valid %0b with count %0d", when, v, v[SEC_VIOL_VALID], cnt));
  endtask

  // A non-secure read of SEC_VIOL_POP: a violation, zero, nothing cleared
  task ns_pop();
    env.rd(sec_reg(SEC_VIOL_POP), 1'b1);
    n_issued++;
  endtask

  task sec_body();
    int unsigned        cnt;
    logic        [31:0] v;
    arp_apb_txn         t;
    // The register must be mapped: a design without it answers PSLVERR
    t         = new(1'b0, sec_reg(SEC_VIOL_POP));
    t.chk_err = 1'b0;
    env.apb.xfer(t, 1'b0);
    check(!t.err, "SEC_VIOL_POP answers PSLVERR: the register is not in the design");
    if (t.err) return;
    check(t.rdata == 32'h0, $sformatf("SEC_VIOL_POP after reset 0x%08h, expected 0", t.rdata));
    env.regs.has_sec_pop = 1'b1;
    setup_default();
    n_issued = 0;
    n_popped = 0;
    // An empty record pops as zero
    pop("empty record", cnt);
    check(cnt == 0, "an empty record popped a count");
    // Violations right before the read, then the read, then violations right after it
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      int unsigned nb;
      int unsigned na;
      bit          ns_in;
      nb    = $urandom_range(MAX_BURST, 0);
      na    = $urandom_range(MAX_BURST, 0);
      ns_in = $urandom_range(1, 0);
      phase($sformatf("round %0d: violations around a pop", r), acc_cycles(2 * MAX_BURST + 4));
      if (r % 8 == 4) err_en($urandom_range(1, 0));
      for (int unsigned i = 0; i < nb; i++) viol_write(i + r);
      if (ns_in) ns_pop();
      pop($sformatf("round %0d", r), cnt);
      for (int unsigned i = 0; i < na; i++) viol_write(i + r + 1);
      // SEC_VIOL_INFO and SEC_VIOL_COUNT hold exactly the violations after the pop
      if (r % 4 == 0) check_viol($sformatf("round %0d", r));
    end
    pop("after the rounds", cnt);
    check(n_popped == n_issued, $sformatf(
          "%0d violations issued, %0d popped: a violation was lost or counted twice",
          n_issued,
          n_popped
          ));
    // Saturation: 300 violations back to back, one pop returns 255 and clears
    phase("300 violations and a pop", acc_cycles(301));
    for (int unsigned i = 0; i < 300; i++) viol_write(i);
    pop("saturated", cnt);
    check(cnt == SEC_VIOL_MAX, $sformatf("saturated pop count %0d, expected %0d", cnt, SEC_VIOL_MAX
          ));
    env.read(sec_reg(SEC_VIOL_COUNT), v);
    check(v == 32'h0, $sformatf("SEC_VIOL_COUNT 0x%08h after the pop, expected 0", v));
    pop("after the saturated pop", cnt);
    check(cnt == 0, "the saturated pop did not clear the record");
    // The interrupt's pending bit is not the record: SEC_VIOL stays pending on the secure line
    irq_regs();
    lines("after the pops");
    env.check_status();
  endtask
endclass
