// Base of the security split tests (specification: register section, "Security split"): the
// register map as a list of addresses, attribute settings, accesses from either world checked
// against the register model, the violation record and the two interrupt lines. A test fails at
// once if the design does not serve the security range (it answers PSLVERR there).
class arp_test_sec_base extends arp_test_base;
  logic        [15:0] map_addr [$];  // every mapped register, and each block's first hole
  int unsigned        blk_start[$];  // the map's blocks: first index in map_addr, length
  int unsigned        blk_len  [$];
  bit                 sec_ok;
  // Cycle watchdog of the test's phases: what the test waits for now and the aon_clk cycles it
  // may take, sized from the phase's stimulus
  string              wd_what;
  longint             wd_left;

  function new(arp_env env, string name);
    super.new(env, name);
    sec_ok  = 1'b0;
    wd_what = "the test's start";
    wd_left = 0;
  endfunction

  // The phase starting now waits for what, and must end within cycles aon_clk cycles.
  function void phase(string what, longint cycles);
    wd_what = what;
    wd_left = cycles;
  endfunction

  // Ends a hang at the phase's bound, naming what the test waited for.
  task phase_watchdog();
    fork
      forever begin
        env.wait_cycles(1);
        if (wd_left > 0) begin
          wd_left--;
          if (wd_left == 0) begin
            $error("WATCHDOG: %s: no progress within the bound of the phase waiting for %s", name,
                   wd_what);
            $fatal(1, "watchdog expired");
          end
        end
      end
    join_none
  endtask

  // Cycles allowed for n register accesses: a read takes about 10 aon_clk cycles of APB and
  // execution, a posted write one; four times a read each
  function longint acc_cycles(int unsigned n);
    return 40 * longint'(n) + 1000;
  endfunction

  virtual task sec_body();
  endtask

  task body();
    arp_apb_txn t;
    // The security range must answer: a design without the split returns PSLVERR there
    t         = new(1'b0, sec_reg(SEC_CTRL));
    t.chk_err = 1'b0;
    env.apb.xfer(t, 1'b0);
    check(!t.err, "the security range answers PSLVERR: the security split is not integrated");
    sec_ok = !t.err;
    if (!sec_ok) return;
    env.regs.has_sec    = 1'b1;
    env.watchdog_cycles = 2000000;
    build_map();
    phase_watchdog();
    sec_body();
    phase("the end of the test", acc_cycles(16));
    env.wait_cycles(20);
    lines("end of test");
    $display("SEC %s: %0d secure and %0d non-secure accesses, %0d violations predicted", name,
             env.sec.n_access[0], env.sec.n_access[1], env.regs.n_viol);
  endtask

  // ---- The map ------------------------------------------------------------------------------
  function void add_block(logic [15:0] base, int unsigned n);
    bit hole_added;
    hole_added = 1'b0;
    blk_start.push_back(map_addr.size());
    for (int unsigned i = 0; i < n; i++) begin
      logic                 [15:0] a;
      arp_reg_model::cls_e         c;
      arp_reg_model::kind_e        k;
      int unsigned                 x;
      a = 16'(base + 4 * i);
      env.regs.decode(a, c, k, x);
      if (c != arp_reg_model::C_UNMAPPED) map_addr.push_back(a);
      else if (!hole_added) begin
        map_addr.push_back(a);
        hole_added = 1'b1;
      end
    end
    blk_len.push_back(map_addr.size() - blk_start[$]);
  endfunction

  // A random sample of the map: from each block a quarter of its words, at least three (every
  // word of a smaller block), in map order.
  function void sample_map(ref logic [15:0] q[$]);
    q.delete();
    foreach (blk_start[b]) begin
      int unsigned idx[$];
      int unsigned k;
      for (int unsigned i = 0; i < blk_len[b]; i++) idx.push_back(blk_start[b] + i);
      k = blk_len[b] / 4;
      if (k < 3) k = 3;
      idx.shuffle();
      while (idx.size() > k) void'(idx.pop_back());
      idx.sort();
      foreach (idx[i]) q.push_back(map_addr[idx[i]]);
    end
  endfunction

  function void build_map();
    map_addr.delete();
    blk_start.delete();
    blk_len.delete();
    add_block(16'h0000, 64);
    for (int d = 0; d < NUM_PD + 1 && d < 32; d++) add_block(env.regs.pd_addr(d, 6'h00), 16);
    for (int c = 0; c < NUM_CLK + 1 && c < 64; c++) add_block(env.regs.clk_addr(c, 3'h0), 2);
    for (int r = 0; r < NUM_RST + 1 && r < 32; r++) add_block(env.regs.rst_addr(r), 1);
    add_block(PLL_BASE, 32);
    for (int p = 0; p < NUM_PLL + 1 && p < 8; p++) add_block(env.regs.pll_addr(p, 4'h0), 4);
    for (int k = 0; k < NUM_DVFS + 1 && k < 4; k++) add_block(env.regs.dvfs_addr(k, 8'h00), 64);
    add_block(THERMAL_BASE, 32);
    for (int s = 0; s < NUM_SENSOR + 1 && s < 8; s++) add_block(env.regs.ts_addr(s, 4'h0), 4);
    add_block(SEC_BASE, 16);
    for (int k = 0; k < NUM_DVFS + 1 && k < 4; k++) begin
      add_block(16'(AVS_BASE + 16'h100 * k), 64);
      add_block(16'(GOV_BASE + 16'h100 * k), 16);
      add_block(16'(ENERGY2_BASE + 16'h80 * k), 32);
    end
    for (int c = 0; c < NUM_CLUSTER + 1 && c < 32; c++)
    add_block(16'(CLUSTER_BASE + 16'h20 * c), 8);
    for (int d = 0; d < NUM_PD + 1 && d < 32; d++) add_block(16'(ENERGY_BASE + 16'h20 * d), 8);
    add_block(SYS_BASE, 16);
    for (int r = 0; r < NUM_SYS_ROW + 1 && r < 8; r++) add_block(sys_row_reg(r, 5'h00), 8);
    add_block(WKUP_BASE, 16);
    for (int j = 0; j < NUM_WKUP_CMP + 1 && j < 8; j++) add_block(wk_cmp_reg(j, 5'h00), 8);
    add_block(DBG_BASE, 4);
  endfunction

  function arp_reg_model::kind_e kind_of(logic [15:0] a, output int unsigned idx);
    arp_reg_model::cls_e  c;
    arp_reg_model::kind_e k;
    env.regs.decode(a, c, k, idx);
    return k;
  endfunction

  function arp_reg_model::cls_e cls_of(logic [15:0] a);
    arp_reg_model::cls_e  c;
    arp_reg_model::kind_e k;
    int unsigned          idx;
    env.regs.decode(a, c, k, idx);
    return c;
  endfunction

  // The default setup: CLK_CFG writes and the PLL bring-up's status polls (at most 200 a PLL)
  task setup_default();
    phase("the default setup and the PLL bring-up", acc_cycles(NUM_CLK + NUM_PLL * 201 + 8));
    super.setup_default();
  endtask

  // A settled state (the environment's own bound, timeout, fails first with the domains that
  // did not get there)
  task settle(string what, int unsigned timeout = 20000);
    phase({"a settled state: ", what}, longint'(timeout) + 2000);
    super.settle(what, timeout);
  endtask

  // ---- Attributes and control ---------------------------------------------------------------
  task set_attrs(logic [31:0] pd, logic [31:0] dvfs, logic [31:0] pll);
    env.wr(sec_reg(SEC_PD_NS), pd);
    env.wr(sec_reg(SEC_DVFS_NS), dvfs);
    env.wr(sec_reg(SEC_PLL_NS), pll);
  endtask

  task random_attrs();
    set_attrs($urandom(), $urandom(), $urandom());
    env.rd(sec_reg(SEC_PD_NS));
    env.rd(sec_reg(SEC_DVFS_NS));
    env.rd(sec_reg(SEC_PLL_NS));
  endtask

  task err_en(bit en);
    env.wr(sec_reg(SEC_CTRL), 32'(en));
  endtask

  // The violation record as the model holds it: SEC_VIOL_INFO and SEC_VIOL_COUNT read from the
  // secure world.
  task check_viol(string when);
    phase({"the violation record's reads: ", when}, acc_cycles(2));
    env.rd(sec_reg(SEC_VIOL_INFO));
    env.rd(sec_reg(SEC_VIOL_COUNT));
  endtask

  task clear_viol();
    env.wr(sec_reg(SEC_VIOL_CLR), 32'h1);
  endtask

  // Both interrupt lines against the banks, after the commands issued so far have executed.
  task lines(string when);
    logic [31:0] v;
    phase({"the interrupt lines: ", when}, acc_cycles(1));
    env.read(REG_ID, v);
    env.wait_cycles(4);
    n_local_errors += env.sec.check_lines(when);
  endtask

  // Every interrupt register of both banks.
  task irq_regs();
    phase("the interrupt registers of both banks", acc_cycles(6));
    for (int w = 0; w < 2; w++) begin
      env.rd(REG_IRQ_RAW, w[0]);
      env.rd(REG_IRQ_EN, w[0]);
      env.rd(REG_IRQ_STATUS, w[0]);
    end
  endtask

  // ---- Write values -------------------------------------------------------------------------
  // A value for a write of register a from the given world that leaves the power traffic as the
  // test set it up (the register's current value, with random bits only in fields that no
  // decision uses while the test runs), or, where the model predicts that the write is ignored,
  // a value that would act if it were taken (keys included).
  function logic [31:0] probe_value(logic [15:0] a, bit nonsec);
    arp_reg_model::sec_pred_t        p;
    arp_reg_model::kind_e            k;
    int unsigned                     i;
    logic                     [31:0] cur;
    logic                     [31:0] r;
    k   = kind_of(a, i);
    cur = env.regs.get_rw(a);
    r   = $urandom();
    p   = env.regs.predict(a, 1'b1, r, 4'hF, nonsec);
    if (p.ignore && !p.derr) begin
      case (k)
        arp_reg_model::K_SYS_RST:  return SYS_RST_KEY;
        arp_reg_model::K_TH_TRIG:  return TH_TRIG_KEY;
        arp_reg_model::K_PD_REQ:   return 32'(3 - env.model.last_target(i));
        arp_reg_model::K_PD_DEP:   return 32'h0;
        arp_reg_model::K_DVFS_REQ: return 32'(NUM_OPP - 1);
        default:                   return r;
      endcase
    end
    case (k)
      arp_reg_model::K_PD_REQ: return 32'(env.model.last_target(i));
      arp_reg_model::K_PD_CTRL: return {r[31:16], cur[15:0]};
      arp_reg_model::K_PD_DLY: return r & 32'h0F0F_0F0F;
      arp_reg_model::K_PD_WAKE_MASK, arp_reg_model::K_DVFS_TIMING, arp_reg_model::K_DVFS_OPP,
      arp_reg_model::K_IRQ_EN:
      return r;
      arp_reg_model::K_CLK_CFG: return {cur[31:24], r[23:16], cur[15:0]};
      arp_reg_model::K_PLL_CMD: return 32'h1;
      arp_reg_model::K_SEC_VIOL_CLR: return 32'h0;
      arp_reg_model::K_DVFS_REQ: return 32'h0;
      arp_reg_model::K_PD_DEP: return env.model.deps.parents[i];
      arp_reg_model::K_PD_FAULT_CLR, arp_reg_model::K_DVFS_CMD: return 32'h0;
      arp_reg_model::K_SYS_RST, arp_reg_model::K_TH_TRIG: return 32'h0;
      // RELEASE: no move and no event (a move would change the domains' targets)
      arp_reg_model::K_SYS_CMD: return 32'h8000_0000;
      default: begin
        // W1C: every one (clears what the world may clear); RW: the value held
        if (cls_of(a) == arp_reg_model::C_W1C) return 32'hFFFF_FFFF;
        return cur;
      end
    endcase
  endfunction

  // Every register of the map (or a random pct percent of them) read from both worlds, each read
  // checked against the model.
  task read_map(string when, int unsigned pct = 100);
    read_list(map_addr, when, pct);
  endtask

  task read_list(ref logic [15:0] q[$], input string when, input int unsigned pct = 100);
    int unsigned n;
    n = 0;
    phase($sformatf("%s: reads of %0d addresses from both worlds", when, q.size()), acc_cycles(
          2 * q.size()));
    foreach (q[i]) begin
      if ($urandom_range(99, 0) >= pct) continue;
      env.rd(q[i], 1'b0);
      env.rd(q[i], 1'b1);
      n++;
    end
    $display("%t %s: %0d addresses read from both worlds", $realtime, when, n);
  endtask

  // Every register of the map (or a random pct percent) written from the world given (value:
  // probe_value), then read back from both worlds.
  task write_map(bit nonsec, string when, int unsigned pct = 100);
    write_list(map_addr, nonsec, when, pct);
  endtask

  task write_list(ref logic [15:0] q[$], input bit nonsec, input string when,
                  input int unsigned pct = 100);
    logic [15:0] done[$];
    phase($sformatf("%s: writes of %0d addresses", when, q.size()), acc_cycles(q.size()));
    foreach (q[i]) begin
      arp_reg_model::kind_e k;
      int unsigned          x;
      if ($urandom_range(99, 0) >= pct) continue;
      k = kind_of(q[i], x);
      // The secure world keeps its own control: no lock, no attribute change here
      if (!nonsec && k inside {arp_reg_model::K_SEC_LOCK, arp_reg_model::K_SEC_PD_NS,
                               arp_reg_model::K_SEC_DVFS_NS, arp_reg_model::K_SEC_PLL_NS,
                               arp_reg_model::K_SEC_CTRL}) begin
        continue;
      end
      env.wr(q[i], probe_value(q[i], nonsec), 4'hF, nonsec);
      done.push_back(q[i]);
    end
    read_list(done, when);
  endtask
endclass
