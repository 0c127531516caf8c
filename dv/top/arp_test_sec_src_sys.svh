// Interrupt sources SYS, WKUP and DBG on both lines (specification: register section, "Interrupt
// lines and banks"; the system power-state controller's, wake-up timer's and debug requests'
// events): each made to fire for a known instance; IRQ_RAW and IRQ_STATUS of both banks compared
// with the interrupt model and with the rule for the instance (the bank and line of its
// attribute; SYS secure only); both lines at the pins; the unit's own event register read.
// - SYS: a software move of one domain (MOVE_DONE); a non-secure clear of its bit is a violation
//   and clears nothing, the secure clear removes it;
// - WKUP: comparator 0 secure, comparator 1 non-secure (SEC_WKUP_NS), each programmed by its own
//   world, no domain in the mask; a clear from the other world clears nothing (no violation);
// - DBG: debug power requests on a secure and a non-secure domain (the request's sticky event);
//   a non-secure DBG_EVT clear with a one in the secure field is a violation and still clears
//   the non-secure field.
// Comparator 1's and the non-secure domain's pending bits are moved by back-to-back writes of
// their attribute bits, alone among the enabled sources (both banks enable SYS, WKUP and DBG
// only): in every aon_clk cycle exactly one line is high, the one of the attribute in effect in
// that cycle, and the banks' reads show the bit in one bank only. Cycle budget: a move of one
// domain 10,000 cycles, a match 300 cycles past its value, a debug power-up 4,000 cycles, 40
// cycles per register access.
class arp_test_sec_src_sys extends arp_test_sec_base;
  localparam int unsigned MoveMax = 10000;
  localparam int unsigned MatchMax = 300;
  localparam int unsigned NearCycles = 200;
  localparam int unsigned AckMax = 4000;
  localparam int unsigned NMoves = 16;  // attribute writes per moved pending bit
  localparam logic [31:0] SrcBits = (32'h1 << IRQ_SYS) | (32'h1 << IRQ_WKUP) | (32'h1 << IRQ_DBG);

  int unsigned d_s;  // the secure domain of the move and the debug request
  int unsigned d_n;  // the non-secure domain of the debug request
  // Line watch while a pending bit is moved by its attribute: the source, its instance, and the
  // cycles seen
  bit          watching;
  int unsigned w_src;
  int unsigned w_inst;
  int unsigned n_watched;
  int unsigned n_bad;
  int unsigned n_moves;

  function new(arp_env env);
    super.new(env, "sec_src_sys");
  endfunction

  // ---- Line watch -------------------------------------------------------------------------
  // The attribute in effect for the watched instance in this cycle (the attribute registers as
  // the design holds them)
  function bit watched_ns();
    if (w_src == IRQ_WKUP) return env.pmu_vif.wk_cmp_ns[w_inst] === 1'b1;
    return env.pmu_vif.pd_ns[w_inst] === 1'b1;
  endfunction

  task watch_lines();
    bit p_ns;
    bit first;
    first = 1'b1;
    forever begin
      @(negedge env.pmu_vif.aon_clk);
      if (!watching) begin
        first = 1'b1;
        continue;
      end
      n_watched++;
      if (!first && watched_ns() != p_ns) n_moves++;
      p_ns  = watched_ns();
      first = 1'b0;
      if (env.pmu_vif.irq !== !p_ns || env.pmu_vif.irq_ns !== p_ns) begin
        n_bad++;
        if (n_bad <= 10) begin
          $error("%s: source %0d instance %0d attribute %s: irq_s_o %b irq_ns_o %b", name, w_src,
                 w_inst, p_ns ? "non-secure" : "secure", env.pmu_vif.irq, env.pmu_vif.irq_ns);
        end
      end
    end
  endtask

  // ---- Checks -------------------------------------------------------------------------------
  // IRQ_RAW and IRQ_STATUS of both banks (each read compared with the interrupt model, and bit k
  // with the section's rule: es in the secure bank, ens in the non-secure one; the source is
  // enabled in both), then both lines (the model, and the rule: only source k is pending among
  // the enabled sources, so each line is its bank's bit k).
  task check_src(int unsigned k, bit es, bit ens, string what);
    logic [31:0] v;
    phase({"the banks and lines: ", what}, acc_cycles(6));
    for (int w = 0; w < 2; w++) begin
      bit e;
      e = w ? ens : es;
      env.read(REG_IRQ_RAW, v, 1'b1, w[0]);
      check(v[k] == e, $sformatf(
            "%s: %s IRQ_RAW 0x%08h, bit %0d expected %b", what, w ? "non-secure" : "secure", v, k, e
            ));
      env.read(REG_IRQ_STATUS, v, 1'b1, w[0]);
      check(v[k] == e, $sformatf(
            "%s: %s IRQ_STATUS 0x%08h, bit %0d expected %b",
            what,
            w ? "non-secure" : "secure",
            v,
            k,
            e
            ));
    end
    lines(what);
    check(env.pmu_vif.irq === es && env.pmu_vif.irq_ns === ens, $sformatf(
          "%s: irq_s_o %b irq_ns_o %b, expected %b %b",
          what,
          env.pmu_vif.irq,
          env.pmu_vif.irq_ns,
          es,
          ens
          ));
  endtask

  // SEC_VIOL_COUNT (compared with the register model's count too)
  task viol_count(output int unsigned n);
    logic [31:0] v;
    phase("SEC_VIOL_COUNT", acc_cycles(1));
    env.read(sec_reg(SEC_VIOL_COUNT), v);
    n = v[7:0];
  endtask

  // A write of ones to IRQ_RAW bit k from a world; viol: the register model must predict a
  // violation (a secure-only source's bit from the non-secure world), which the count shows.
  task clear_src(int unsigned k, bit nonsec, bit viol, string what);
    int unsigned n0;
    int unsigned n1;
    viol_count(n0);
    env.wr(REG_IRQ_RAW, 32'h1 << k, 4'hF, nonsec);
    viol_count(n1);
    check(n1 == n0 + int'(viol), $sformatf(
          "%s: SEC_VIOL_COUNT %0d after %0d, expected %0d more", what, n1, n0, int'(viol)));
  endtask

  // Back-to-back writes of the attribute that holds source k's instance i (SEC_WKUP_NS bit i or
  // SEC_PD_NS bit i), starting from the other value of attr and ending at attr; the lines watched
  // every cycle, both banks read every four writes.
  task move_by_attr(int unsigned k, int unsigned i, logic [15:0] reg_a, logic [31:0] attr,
                    string what);
    logic [31:0] a;
    phase({"attribute writes moving a pending bit: ", what}, acc_cycles(NMoves + 8 * 4 + 16));
    w_src     = k;
    w_inst    = i;
    n_watched = 0;
    n_bad     = 0;
    n_moves   = 0;
    watching  = 1'b1;
    for (int n = 0; n < NMoves; n++) begin
      a    = attr;
      a[i] = (n % 2 == 0) ? !attr[i] : attr[i];
      env.wr(reg_a, a);
      if (n % 4 == 3) begin
        env.rd(REG_IRQ_RAW, 1'b0);
        env.rd(REG_IRQ_RAW, 1'b1);
      end
    end
    env.rd(reg_a);
    env.wait_cycles(10);
    watching = 1'b0;
    check(n_bad == 0, $sformatf(
          "%s: %0d of %0d cycles with the wrong line or both or none", what, n_bad, n_watched));
    check(n_moves == NMoves, $sformatf(
          "%s: %0d attribute changes seen in %0d cycles (%0d written)",
          what,
          n_moves,
          n_watched,
          NMoves
          ));
    $display("SEC %s: %s: %0d attribute changes in %0d cycles, %0d cycles with the wrong line",
             name, what, n_moves, n_watched, n_bad);
  endtask

  // ---- Sources ------------------------------------------------------------------------------
  // SYS: row 1 takes domain d_s ON (every other domain outside it); a software move to it; its
  // MOVE_DONE sets SYS_EVT [0] and the SYS pending bit (one instance, secure only).
  task src_sys();
    logic [31:0] v;
    logic [31:0] m0;
    logic [31:0] m1;
    m0 = '0;
    m1 = '0;
    if (d_s < 16) m0[2*d_s+:2] = 2'd3;
    else m1[2*(d_s-16)+:2] = 2'd3;
    phase("the state table's row 1", acc_cycles(6));
    env.wr(sys_row_reg(1, SYS_ROW_MASK), 32'h1 << d_s);
    env.wr(sys_row_reg(1, SYS_ROW_CFG), 32'h0);
    env.wr(sys_row_reg(1, SYS_ROW_OPP), 32'h0);
    env.wr(sys_row_reg(1, SYS_ROW_MODE0), m0);
    if (NUM_PD > 16) env.wr(sys_row_reg(1, SYS_ROW_MODE1), m1);
    // From the non-secure world the command is a violation with no effect
    env.wr(sys_reg(SYS_CMD), 32'h1, 4'hF, 1'b1);
    env.wr(sys_reg(SYS_CMD), 32'h1);
    env.read(REG_ID, v);
    phase("the move to row 1 (one domain ON)", longint'(MoveMax) + 2000);
    `ARP_WAIT_UNTIL(env.model.sys.st == arp_ref_sys::ST_IDLE && env.model.sys.quiet(), MoveMax,
                    "the move to row 1 complete and the controller's registers out of flux")
    check(env.mon.rec[d_s] == null && env.mon.settled[d_s] == 3, $sformatf(
          "PD%0d not ON at the pins after the move", d_s));
    env.sec.irqm.event_inst(IRQ_SYS, 0);
    phase("SYS_EVT", acc_cycles(2));
    env.read(sys_reg(SYS_EVT), v);
    check(v[SYS_EVT_MOVE_DONE] == 1'b1, $sformatf("SYS_EVT 0x%08h: MOVE_DONE not set", v));
    env.rd(sys_reg(SYS_EVT), 1'b1);
    check_src(IRQ_SYS, 1'b1, 1'b0, "SYS after the move");
    clear_src(IRQ_SYS, 1'b1, 1'b1, "SYS: non-secure clear");
    check_src(IRQ_SYS, 1'b1, 1'b0, "SYS after a non-secure clear");
    clear_src(IRQ_SYS, 1'b0, 1'b0, "SYS: secure clear");
    check_src(IRQ_SYS, 1'b0, 1'b0, "SYS after the secure clear");
    // The unit's event bit is separate from the pending bit: still set, then cleared (the
    // non-secure clear is a violation with no effect)
    env.wr(sys_reg(SYS_EVT), 32'hF, 4'hF, 1'b1);
    env.read(sys_reg(SYS_EVT), v);
    check(v[SYS_EVT_MOVE_DONE] == 1'b1, $sformatf(
          "SYS_EVT 0x%08h after the IRQ_RAW clear and a non-secure clear: MOVE_DONE not set", v));
    env.wr(sys_reg(SYS_EVT), 32'hF);
    env.rd(sys_reg(SYS_EVT));
    check_src(IRQ_SYS, 1'b0, 1'b0, "SYS after SYS_EVT cleared");
    req(d_s, 0);
    settle("the moved domain OFF by software");
  endtask

  // Waits for match n of comparator j (the timer model's count, compared with the design's pulses
  // every cycle), then for the pending bit (a few cycles after the pulse).
  task wait_match(int unsigned j, int unsigned n, int unsigned max, string what);
    phase({"a comparator match: ", what}, longint'(max) + 20);
    `ARP_WAIT_UNTIL(env.model.wk.n_match[j] >= n, max, what)
    env.wait_cycles(8);
    env.sec.irqm.event_inst(IRQ_WKUP, j);
  endtask

  // Comparator j programmed from world ns: one-shot, value v, no domain in its mask.
  task program_cmp(int unsigned j, logic [63:0] v, bit ns);
    phase($sformatf("programming comparator %0d", j), acc_cycles(6));
    env.wr(wk_cmp_reg(j, WK_CTRL), 32'h0, 4'hF, ns);
    env.wr(wk_cmp_reg(j, WK_VAL_LO), v[31:0], 4'hF, ns);
    env.wr(wk_cmp_reg(j, WK_VAL_HI), v[63:32], 4'hF, ns);
    env.wr(wk_cmp_reg(j, WK_IVAL), 32'h0, 4'hF, ns);
    env.wr(wk_cmp_reg(j, WK_MASK), 32'h0, 4'hF, ns);
    env.wr(wk_cmp_reg(j, WK_CTRL), 32'h1, 4'hF, ns);
  endtask

  // WK_EVT_j read from world ns (compared by the timer model with its read strobe); exp: bit 0
  task check_wk_evt(int unsigned j, bit ns, bit exp, string what);
    logic [31:0] v;
    phase({"WK_EVT: ", what}, acc_cycles(1));
    env.read(wk_cmp_reg(j, WK_EVT), v, 1'b0, ns);
    check(v[0] == exp, $sformatf(
          "%s: WK_EVT_%0d read %s 0x%08h, match bit expected %b",
          what,
          j,
          ns ? "non-secure" : "secure",
          v,
          exp
          ));
  endtask

  // WKUP: comparator 0 secure, comparator 1 non-secure.
  task src_wkup();
    logic [63:0] v;
    phase("SEC_WKUP_NS", acc_cycles(2));
    env.wr(sec_reg(SEC_WKUP_NS), 32'h2);
    env.rd(sec_reg(SEC_WKUP_NS));
    // Comparator 0, secure, a value in the past: the match two cycles after the enable executes
    program_cmp(0, 64'h0, 1'b0);
    wait_match(0, 1, MatchMax, "secure comparator 0 (a value in the past)");
    check_wk_evt(0, 1'b0, 1'b1, "secure comparator 0 matched");
    check_wk_evt(0, 1'b1, 1'b0, "secure comparator 0 matched, read by the non-secure world");
    check_src(IRQ_WKUP, 1'b1, 1'b0, "WKUP of secure comparator 0");
    clear_src(IRQ_WKUP, 1'b1, 1'b0, "WKUP: non-secure clear of a secure comparator's bit");
    check_src(IRQ_WKUP, 1'b1, 1'b0, "WKUP of comparator 0 after a non-secure clear");
    // Comparator 1, non-secure, programmed by the non-secure world a few hundred cycles ahead
    v = env.model.wk.T + 64'(NearCycles);
    program_cmp(1, v, 1'b1);
    wait_match(1, 1, NearCycles + MatchMax, "non-secure comparator 1 (a value ahead)");
    check_wk_evt(1, 1'b1, 1'b1, "non-secure comparator 1 matched");
    // Both pending, one in each bank; the secure clear takes comparator 0 only
    phase("both comparators pending", acc_cycles(4));
    env.rd(REG_IRQ_RAW, 1'b0);
    env.rd(REG_IRQ_RAW, 1'b1);
    lines("WKUP pending in both banks");
    check(env.pmu_vif.irq === 1'b1 && env.pmu_vif.irq_ns === 1'b1, $sformatf(
          "WKUP pending in both banks: irq_s_o %b irq_ns_o %b", env.pmu_vif.irq, env.pmu_vif.irq_ns
          ));
    clear_src(IRQ_WKUP, 1'b0, 1'b0, "WKUP: secure clear with both comparators pending");
    check_src(IRQ_WKUP, 1'b0, 1'b1, "WKUP of non-secure comparator 1 after the secure clear");
    // Comparator 1's pending bit moved by its attribute, ending non-secure
    move_by_attr(IRQ_WKUP, 1, sec_reg(SEC_WKUP_NS), 32'h2, "WKUP of comparator 1");
    check_src(IRQ_WKUP, 1'b0, 1'b1, "WKUP of comparator 1 after the attribute writes");
    env.wr(sec_reg(SEC_WKUP_NS), 32'h0);
    check_src(IRQ_WKUP, 1'b1, 1'b0, "WKUP of comparator 1 made secure");
    clear_src(IRQ_WKUP, 1'b1, 1'b0, "WKUP: non-secure clear of the moved bit");
    check_src(IRQ_WKUP, 1'b1, 1'b0, "WKUP of comparator 1 after a non-secure clear");
    env.wr(sec_reg(SEC_WKUP_NS), 32'h2);
    check_src(IRQ_WKUP, 1'b0, 1'b1, "WKUP of comparator 1 non-secure again");
    clear_src(IRQ_WKUP, 1'b1, 1'b0, "WKUP: non-secure clear of comparator 1");
    check_src(IRQ_WKUP, 1'b0, 1'b0, "WKUP after the non-secure clear");
    // The one-shot matches cleared the enables: written 0 so that the register model agrees;
    // the event registers cleared by their own worlds
    phase("the comparators' clean-up", acc_cycles(6));
    env.wr(wk_cmp_reg(0, WK_CTRL), 32'h0);
    env.wr(wk_cmp_reg(1, WK_CTRL), 32'h0, 4'hF, 1'b1);
    env.wr(wk_cmp_reg(0, WK_EVT), 32'h3);
    env.wr(wk_cmp_reg(1, WK_EVT), 32'h3, 4'hF, 1'b1);
    check_wk_evt(0, 1'b0, 1'b0, "comparator 0's event cleared");
    check_wk_evt(1, 1'b1, 1'b0, "comparator 1's event cleared");
    check_src(IRQ_WKUP, 1'b0, 1'b0, "WKUP after the event registers' clears");
  endtask

  // Sets the debug request pin of d to v at a random point of an aon_clk cycle (asynchronous)
  task dbg_set(int unsigned d, bit v);
    #($urandom_range(1, AON_PERIOD_PS - 1) * 1ps);
    env.pmu_vif.dbg_req[d] = v;
    env.wait_cycles(1);
  endtask

  // A debug power request on d (the hold raises it ON): the acknowledge, then its event's
  // pending bit (set in the cycle after the request's synchronized rise)
  task dbg_up(int unsigned d, string what);
    dbg_set(d, 1'b1);
    phase({"the debug acknowledge: ", what}, longint'(AckMax) + 20);
    `ARP_WAIT_UNTIL(env.pmu_vif.dbg_ack[d] === 1'b1, AckMax, what)
    env.sec.irqm.event_inst(IRQ_DBG, d);
  endtask

  task dbg_down(int unsigned d, string what);
    dbg_set(d, 1'b0);
    phase({"the debug acknowledge's fall: ", what}, 40);
    `ARP_WAIT_UNTIL(env.pmu_vif.dbg_ack[d] === 1'b0, 10, what)
  endtask

  // DBG_EVT read from world ns (compared by the debug model with its read strobe); exp: the
  // expected bits of domains d_s and d_n
  task check_dbg_evt(bit ns, logic [31:0] exp, string what);
    logic [31:0] v;
    logic [31:0] m;
    m = (32'h1 << d_s) | (32'h1 << d_n);
    phase({"DBG_EVT: ", what}, acc_cycles(1));
    env.read(16'(DBG_BASE + DBG_EVT), v, 1'b0, ns);
    check((v & m) == exp, $sformatf(
          "%s: DBG_EVT read %s 0x%08h, expected 0x%08h in bits 0x%08h",
          what,
          ns ? "non-secure" : "secure",
          v,
          exp,
          m
          ));
  endtask

  // DBG: domain d_s secure, d_n non-secure.
  task src_dbg();
    int unsigned n0;
    int unsigned n1;
    phase("SEC_PD_NS", acc_cycles(2));
    env.wr(sec_reg(SEC_PD_NS), 32'h1 << d_n);
    env.rd(sec_reg(SEC_PD_NS));
    dbg_up(d_s, $sformatf("secure PD%0d", d_s));
    check_dbg_evt(1'b0, 32'h1 << d_s, "secure domain's request");
    check_dbg_evt(1'b1, 32'h0, "secure domain's request, read by the non-secure world");
    check_src(IRQ_DBG, 1'b1, 1'b0, "DBG of the secure domain");
    clear_src(IRQ_DBG, 1'b1, 1'b0, "DBG: non-secure clear of a secure domain's bit");
    check_src(IRQ_DBG, 1'b1, 1'b0, "DBG of the secure domain after a non-secure clear");
    dbg_up(d_n, $sformatf("non-secure PD%0d", d_n));
    check_dbg_evt(1'b1, 32'h1 << d_n, "non-secure domain's request");
    check_dbg_evt(1'b0, (32'h1 << d_s) | (32'h1 << d_n), "both requests, secure read");
    clear_src(IRQ_DBG, 1'b0, 1'b0, "DBG: secure clear with both domains pending");
    check_src(IRQ_DBG, 1'b0, 1'b1, "DBG of the non-secure domain after the secure clear");
    // The non-secure domain's pending bit moved by its attribute, ending non-secure
    move_by_attr(IRQ_DBG, d_n, sec_reg(SEC_PD_NS), 32'h1 << d_n, $sformatf("DBG of PD%0d", d_n));
    check_src(IRQ_DBG, 1'b0, 1'b1, "DBG of the non-secure domain after the attribute writes");
    env.wr(sec_reg(SEC_PD_NS), 32'h0);
    check_src(IRQ_DBG, 1'b1, 1'b0, "DBG of the domain made secure");
    clear_src(IRQ_DBG, 1'b1, 1'b0, "DBG: non-secure clear of the moved bit");
    check_src(IRQ_DBG, 1'b1, 1'b0, "DBG of the domain made secure after a non-secure clear");
    env.wr(sec_reg(SEC_PD_NS), 32'h1 << d_n);
    check_src(IRQ_DBG, 1'b0, 1'b1, "DBG of the domain non-secure again");
    clear_src(IRQ_DBG, 1'b1, 1'b0, "DBG: non-secure clear");
    check_src(IRQ_DBG, 1'b0, 1'b0, "DBG after the non-secure clear");
    // DBG_EVT from the non-secure world with ones in both fields: a violation (the secure
    // domain's field), the non-secure field still cleared
    viol_count(n0);
    env.wr(16'(DBG_BASE + DBG_EVT), (32'h1 << d_s) | (32'h1 << d_n), 4'hF, 1'b1);
    viol_count(n1);
    check(n1 == n0 + 1, $sformatf(
          "non-secure DBG_EVT clear with a secure field's one: SEC_VIOL_COUNT %0d after %0d", n1, n0
          ));
    check_dbg_evt(1'b0, 32'h1 << d_s, "after a non-secure clear of both fields");
    env.wr(16'(DBG_BASE + DBG_EVT), 32'h1 << d_s);
    check_dbg_evt(1'b0, 32'h0, "after the secure clear");
    check_src(IRQ_DBG, 1'b0, 1'b0, "DBG after the event register's clears");
    dbg_down(d_n, $sformatf("non-secure PD%0d released", d_n));
    dbg_down(d_s, $sformatf("secure PD%0d released", d_s));
    settle("debug requests released");
    check(env.mon.settled[d_s] == 0 && env.mon.settled[d_n] == 0,
          "domains not back at OFF after the debug requests fell");
  endtask

  task sec_body();
    d_s = 1;
    d_n = NUM_PD - 1;
    fork
      watch_lines();
    join_none
    // The PLL bring-up's events cleared; the three sources alone enabled in both banks (the
    // non-secure write first: every interrupt register access takes the banked path from then on)
    setup_default();
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_EN, SrcBits, 4'hF, 1'b1);
    env.wr(REG_IRQ_EN, SrcBits);
    irq_regs();
    lines("after the set-up");
    src_sys();
    src_wkup();
    src_dbg();
    env.model.dbg.final_check();
    irq_regs();
    check_viol("end of the sources");
    env.check_status();
  endtask
endclass
