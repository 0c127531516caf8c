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
class arp_test_sec_map extends arp_test_sec_base;
  function new(arp_env env);
    super.new(env, "sec_map");
  endfunction

  // One pass over the map with the attributes set: a random sample of each range (sample_map),
  // drawn again for each ERR_EN setting and for the secure writes.
  task pass(string when);
    logic [15:0] q[$];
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
    pass("all secure");
    for (int n = 0; n < 3; n++) begin
      random_attrs();
      pass($sformatf("random attributes %0d", n));
    end
    // Every resource non-secure
    set_attrs('1, '1, '1);
    pass("all non-secure");
  endtask
endclass
