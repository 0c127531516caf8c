// Register access from either world, checked against the models (specification: register
// section, "Security split"). The register model gives the verdict of each access (decode error,
// violation, PSLVERR, the fields reached); a violation is recorded there; an access that reaches
// its register goes to the reference model as a first-release access with the fields of the
// other world's resources masked; the interrupt registers are predicted per bank by the interrupt
// model. The environment hands every non-secure access here, and every secure access to the
// security range or, once a non-secure access or attribute has occurred, to the interrupt
// registers.
class arp_sec_access;
  arp_env       env;
  arp_reg_model regs;
  arp_ref_model model;
  arp_sec_irq   irqm;
  arp_coverage  cov;
  // Statistics
  int unsigned  n_access[2];  // by world
  int unsigned  n_viol;

  function new(arp_env env);
    this.env   = env;
    this.regs  = env.regs;
    this.model = env.model;
    this.cov   = env.cov;
    irqm       = new(env.regs, env.model);
    n_access   = '{0, 0};
    n_viol     = 0;
  endfunction

  // The environment's secure accesses that need this path.
  function bit handles(logic [15:0] addr);
    arp_reg_model::cls_e  c;
    arp_reg_model::kind_e k;
    int unsigned          i;
    if (!regs.has_sec) return 1'b0;
    regs.decode(addr, c, k, i);
    if (k inside {arp_reg_model::K_SEC_CTRL, arp_reg_model::K_SEC_LOCK,
                  arp_reg_model::K_SEC_PD_NS, arp_reg_model::K_SEC_DVFS_NS,
                  arp_reg_model::K_SEC_PLL_NS, arp_reg_model::K_SEC_WKUP_NS,
                  arp_reg_model::K_SEC_VIOL_INFO,
                  arp_reg_model::K_SEC_VIOL_COUNT, arp_reg_model::K_SEC_VIOL_CLR,
                  arp_reg_model::K_SEC_VIOL_POP}) begin
      return 1'b1;
    end
    return regs.ns_seen && k inside {arp_reg_model::K_IRQ_RAW, arp_reg_model::K_IRQ_EN,
                                     arp_reg_model::K_IRQ_STATUS};
  endfunction

  function void note_access(logic [15:0] addr, bit write, bit nonsec, arp_reg_model::sec_pred_t p);
    arp_reg_model::cls_e  c;
    arp_reg_model::kind_e k;
    int unsigned          i;
    arp_reg_model::res_e  r;
    int unsigned          ri;
    regs.decode(addr, c, k, i);
    regs.resource(k, i, r, ri);
    n_access[nonsec]++;
    if (nonsec) regs.ns_seen = 1'b1;
    if (p.derr) return;
    cov.sample_sec_access(int'(c), sec_res_class(r, ri), nonsec);
    if (p.viol) begin
      n_viol++;
      cov.sample_sec_viol(viol_kind(c, k, write, p));
    end
  endfunction

  // Resource class for coverage: 0 public, 1 secure only, 2 a secure resource's register, 3 a
  // non-secure resource's register, 4 split, 5 banked.
  function int sec_res_class(arp_reg_model::res_e r, int unsigned ri);
    case (r)
      arp_reg_model::R_PUBLIC: return 0;
      arp_reg_model::R_SECURE: return 1;
      arp_reg_model::R_PD, arp_reg_model::R_DVFS, arp_reg_model::R_PLL, arp_reg_model::R_WKUP:
      return regs.res_ns(r, ri) ? 3 : 2;
      arp_reg_model::R_BANKED: return 5;
      default: return 4;
    endcase
  endfunction

  // Violation kind for coverage: 0 read (no PSLVERR), 1 read with PSLVERR, 2 posted write of a
  // secure register, 3 checked write (no PSLVERR), 4 checked write with PSLVERR, 5 a one in a
  // secure field of a split register, 6 a one in a secure-only source bit of IRQ_RAW.
  function int viol_kind(arp_reg_model::cls_e c, arp_reg_model::kind_e k, bit write,
                         arp_reg_model::sec_pred_t p);
    if (!write) return p.err ? 1 : 0;
    if (k == arp_reg_model::K_IRQ_RAW) return 6;
    if (!p.ignore) return 5;
    if (c == arp_reg_model::C_CHECKED) return p.err ? 4 : 3;
    return 2;
  endfunction

  // ---- Writes -------------------------------------------------------------------------------
  task write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, int unsigned idle, bit nonsec,
             output arp_apb_txn t);
    arp_reg_model::sec_pred_t        p;
    arp_reg_model::cls_e             c;
    arp_reg_model::kind_e            k;
    int unsigned                     i;
    logic                     [31:0] bm;
    bit                              posted;
    regs.decode(addr, c, k, i);
    p             = regs.predict(addr, 1'b1, data, strb, nonsec);
    bm            = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    t             = new(1'b1, addr, data, strb);
    t.idle_before = idle;
    t.nonsec      = nonsec;
    posted        = c inside {arp_reg_model::C_RW, arp_reg_model::C_W1C, arp_reg_model::C_CMD};
    note_access(addr, 1'b1, nonsec, p);
    if (p.derr) begin
      // Refused in apb_clk: nothing travels
      t.exp_err = 1'b1;
      env.apb.xfer(t, 1'b0);
      model.cmd_completed(t.waits, 1'b0, 1'b0);
      return;
    end
    t.exp_err = p.err;
    if (p.banked && k != arp_reg_model::K_IRQ_STATUS) begin
      // Interrupt registers: the bank of the access's world
      int n;
      n = model.new_cmd(-1);
      if (k == arp_reg_model::K_IRQ_RAW) begin
        irqm.clear(nonsec, data & bm);
        // The wake source's record of the reference model follows the secure bank's clears
        if (!nonsec && (data & bm) >> IRQ_WAKE & 1) model.wake.cleared(NUM_PD, n);
      end else if (nonsec) begin
        regs.irq_en_ns = ((regs.irq_en_ns & ~bm) | (data & bm)) & regs.irq_ns_bits();
      end else begin
        regs.put_rw(addr, data, strb);
      end
      if (p.viol) regs.violation(addr, 1'b1);
      env.apb.xfer(t, 1'b1);
      model.cmd_completed(t.waits, 1'b1, 1'b0);
      return;
    end
    if (p.ignore) begin
      // A violation (nothing happens; a checked write gets its response without the matrix) or
      // a locked attribute: the command travels and executes with no effect
      void'(model.new_cmd(-1));
      if (p.viol) regs.violation(addr, 1'b1);
      env.apb.xfer(t, posted);
      model.cmd_completed(t.waits, posted, !posted);
      return;
    end
    if (k == arp_reg_model::K_SEC_VIOL_CLR) begin
      void'(model.new_cmd(-1));
      if (data[0]) regs.violation_clear();
      env.apb.xfer(t, 1'b1);
      model.cmd_completed(t.waits, 1'b1, 1'b0);
      return;
    end
    // The register is reached: the fields of the other world's resources are masked (a
    // non-secure write of a split register clears its own ones only, and a one in a field of a
    // secure resource is a violation)
    if (c == arp_reg_model::C_W1C) data = data & p.vis;
    if (p.viol) regs.violation(addr, 1'b1);
    env.write_model(addr, data, strb, t);
  endtask

  // ---- Reads --------------------------------------------------------------------------------
  task read(logic [15:0] addr, output logic [31:0] data, input bit check, input bit nonsec);
    arp_reg_model::sec_pred_t        p;
    arp_reg_model::cls_e             c;
    arp_reg_model::kind_e            k;
    int unsigned                     i;
    arp_apb_txn                      t;
    logic                     [31:0] ev;
    logic                     [31:0] em;
    int                              n;
    regs.decode(addr, c, k, i);
    p        = regs.predict(addr, 1'b0, 32'h0, 4'h0, nonsec);
    t        = new(1'b0, addr);
    t.nonsec = nonsec;
    note_access(addr, 1'b0, nonsec, p);
    t.exp_err = p.err;
    if (p.derr) begin
      env.apb.xfer(t, 1'b0);
      model.cmd_completed(t.waits, 1'b0, 1'b1);
      data = t.rdata;
      return;
    end
    if (p.ignore || p.banked) begin
      // A violation reads zero; an interrupt register reads its bank
      n = model.new_cmd(-1);
      if (p.viol) regs.violation(addr, 1'b0);
      ev = '0;
      em = 32'hFFFF_FFFF;
      if (p.banked) bank_read(k, nonsec, ev, em);
      env.apb.xfer(t, 1'b0);
      model.cmd_completed(t.waits, 1'b0, 1'b1);
      data = t.rdata;
      if (check && ((t.rdata ^ ev) & em) != 0) begin
        env.n_read_mismatch++;
        $error("READ %s 0x%04h: 0x%08h, expected 0x%08h (compared bits 0x%08h)",
               nonsec ? "NS" : "S", addr, t.rdata, ev, em);
      end
      if (p.banked && k != arp_reg_model::K_IRQ_EN) sample_lines(t.rdata & em, nonsec);
      return;
    end
    if (k == arp_reg_model::K_SEC_VIOL_POP) begin
      // The record's read and clear (secure; a non-secure read is a violation, above): the value
      // of every violation before it, and the clear, in the read's execute cycle
      n  = model.new_cmd(-1);
      ev = regs.violation_pop();
      env.apb.xfer(t, 1'b0);
      model.cmd_completed(t.waits, 1'b0, 1'b1);
      data = t.rdata;
      if (check && t.rdata !== ev) begin
        env.n_read_mismatch++;
        $error("READ S 0x%04h (SEC_VIOL_POP): 0x%08h, expected 0x%08h", addr, t.rdata, ev);
      end
      return;
    end
    if (!nonsec || p.vis == 32'hFFFF_FFFF) begin
      env.read_model(addr, data, check, t);
      return;
    end
    // A split register read from the non-secure world: the fields of secure resources read zero,
    // the others as the model predicts; the model's states are not narrowed by this read
    begin
      logic [31:0] pv;
      logic [31:0] pm;
      bit          eerr;
      eerr = model.read(addr, ev, em);
      n    = model.new_cmd(-1);
      env.apb.xfer(t, 1'b0);
      model.cmd_completed(t.waits, 1'b0, 1'b1);
      data = t.rdata;
      pm   = '0;
      model.read_post(addr, n, pv, pm);
      ev = (ev & p.vis);
      em = (em & p.vis) | ~p.vis;
      pv = pv & p.vis;
      pm = pm & p.vis;
      if (check && ((t.rdata ^ ev) & em) != 0) begin
        env.n_read_mismatch++;
        $error("READ NS 0x%04h: 0x%08h, expected 0x%08h (compared bits 0x%08h)", addr, t.rdata, ev,
               em);
      end else if (check && ((t.rdata ^ pv) & pm) != 0) begin
        env.n_read_mismatch++;
        $error("READ NS 0x%04h: 0x%08h, expected 0x%08h in the wake event bits (bits 0x%08h)",
               addr, t.rdata, pv, pm);
      end
    end
  endtask

  // Expected value of an interrupt register of a bank and the bits compared.
  function void bank_read(arp_reg_model::kind_e k, bit nonsec, output logic [31:0] v,
                          output logic [31:0] m);
    case (k)
      arp_reg_model::K_IRQ_EN: begin
        v = irqm.enables(nonsec);
        m = 32'hFFFF_FFFF;
      end
      arp_reg_model::K_IRQ_STATUS: irqm.status(nonsec, v, m);
      default:                     irqm.raw(nonsec, v, m);
    endcase
  endfunction

  // Interrupt sources seen pending on a line's bank (coverage): bit k of IRQ_RAW or IRQ_STATUS
  // read as one in the bank of the line.
  function void sample_lines(logic [31:0] bits, bit nonsec);
    for (int k = 0; k < 32; k++) if (bits[k]) cov.sample_sec_irq(k, nonsec);
  endfunction

  // Checks the interrupt lines against the banks (where the model knows every bit they depend
  // on); returns the number of mismatches.
  function int unsigned check_lines(string when);
    int          e;
    int unsigned n;
    n = 0;
    for (int w = 0; w < 2; w++) begin
      logic l;
      e = irqm.line(w[0]);
      l = w ? env.pmu_vif.irq_ns : env.pmu_vif.irq;
      if (e >= 0 && l !== e[0]) begin
        n++;
        $error("IRQ %s: %s line %b, expected %0d", when, w ? "non-secure" : "secure", l, e);
      end
    end
    return n;
  endfunction
endclass
