// Security lock test (specification: register section, "Security split", lock): attributes set
// and changed freely while unlocked; a secure write of zero to SEC_LOCK leaves it clear; a write
// of one sets it, and from the next command on every write of SEC_PD_NS, SEC_DVFS_NS and
// SEC_PLL_NS is ignored (no PSLVERR, no violation, the attribute in effect unchanged, seen by the
// accesses of both worlds that follow, back to back with the refused writes); a write of zero to
// SEC_LOCK does not clear it; SEC_CTRL still changes; a non-secure write of SEC_LOCK is a
// violation. A power-on reset clears the lock and every attribute; the attributes change again.
class arp_test_sec_lock extends arp_test_sec_base;
  function new(arp_env env);
    super.new(env, "sec_lock");
  endfunction

  // Accesses of both worlds that depend on the attributes: a register of the last domain, of
  // DVFS domain 0 and of PLL 0, and the split PD_DONE.
  task probe(string when);
    env.rd(env.regs.pd_addr(NUM_PD - 1, PD_CTRL), 1'b1);
    env.rd(env.regs.dvfs_addr(0, DVFS_TIMING), 1'b1);
    env.rd(env.regs.pll_addr(0, PLL_CTRL), 1'b1);
    env.rd(REG_PD_DONE, 1'b1);
    env.wr(env.regs.pd_addr(NUM_PD - 1, PD_DLY0), $urandom(), 4'hF, 1'b1);
    env.rd(env.regs.pd_addr(NUM_PD - 1, PD_DLY0));
    env.rd(sec_reg(SEC_LOCK));
    check_viol(when);
  endtask

  task sec_body();
    setup_default();
    req(NUM_PD - 1, 3);
    settle("last domain ON");
    set_attrs(32'h1 << (NUM_PD - 1), 32'h1, 32'h1);
    probe("unlocked");
    env.wr(sec_reg(SEC_LOCK), 32'h0);
    set_attrs(32'h0, 32'h0, 32'h0);
    probe("lock written 0");
    set_attrs(32'h1 << (NUM_PD - 1), 32'h1, 32'h1);
    // Lock, then at once (back to back) try to change every attribute
    env.wr(sec_reg(SEC_LOCK), 32'h1);
    set_attrs(32'h0, 32'h0, 32'h0);
    probe("locked: attributes not cleared");
    set_attrs('1, '1, '1);
    probe("locked: attributes not set");
    env.wr(sec_reg(SEC_LOCK), 32'h0);
    set_attrs(32'h0, 32'h0, 32'h0);
    probe("locked: lock written 0");
    err_en(1'b1);
    env.rd(sec_reg(SEC_CTRL));
    env.rd(REG_ACK_TIMEOUT, 1'b1);
    err_en(1'b0);
    env.wr(sec_reg(SEC_LOCK), 32'h0, 4'hF, 1'b1);
    env.wr(sec_reg(SEC_PD_NS), 32'h0, 4'hF, 1'b1);
    probe("locked: non-secure writes of the lock and the attributes");
    // Power-on reset: lock and attributes clear
    env.por(5);
    probe("after power-on reset");
    set_attrs(32'h1, 32'h1, 32'h1);
    probe("after power-on reset, attributes set");
    set_attrs(32'h0, 32'h0, 32'h0);
    probe("after power-on reset, attributes cleared");
  endtask
endclass
