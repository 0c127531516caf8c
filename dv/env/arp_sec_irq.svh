// Interrupt model of the security split (specification: register section, "Interrupt lines and
// banks"): one pending bit per source and instance; a pending bit counts in the bank, and on the
// line, of its instance's attribute in effect (secure-only sources have one instance, always
// secure); IRQ_RAW of a bank is the OR of its pending bits, a write of one in a bank clears the
// pending bits of that bank's world only; IRQ_STATUS of a bank is its IRQ_RAW AND its IRQ_EN, and
// irq_s_o / irq_ns_o are high while their bank's IRQ_STATUS is non-zero. An attribute change moves
// a pending bit with it (the banks are computed from the attributes, so a bit is never in both
// and never in neither).
//
// Where the pending bits come from: DONE, DENIED and FAULT of domain d are the reference model's
// shares of domain d (known when every allowed state agrees); DEP_ERR its other interrupt bit;
// SEC_VIOL the register model's violations. Every other source is kept here per
// instance as 0, 1 or unknown: a test that makes such a source fire for an instance says so
// (event), one that lets a source run unpredicted marks it active (a clear then leaves it
// unknown); a source not marked active stays as the test set it.
class arp_sec_irq;
  localparam int NUM_SRC = 32;
  localparam int MAX_INST = 32;
  localparam int P_0 = 0;
  localparam int P_1 = 1;
  localparam int P_X = 2;

  arp_reg_model regs;
  arp_ref_model model;
  int pend[NUM_SRC][MAX_INST];  // sources kept here: P_0, P_1 or P_X
  bit active[NUM_SRC];  // the source may fire for any instance without the model knowing when

  function new(arp_reg_model regs, arp_ref_model model);
    this.regs  = regs;
    this.model = model;
    reset();
  endfunction

  function void reset();
    foreach (pend[k, i]) pend[k][i] = P_0;
    foreach (active[k]) active[k] = 1'b0;
  endfunction

  // Sources whose pending bits come from the reference or register model.
  static function bit from_model(int k);
    return k inside {IRQ_DONE, IRQ_DENIED, IRQ_FAULT, IRQ_DEP_ERR, IRQ_SEC_VIOL};
  endfunction

  // Number of instances of source k and the attribute of instance i (1 non-secure).
  function int n_inst(int k);
    if (regs.irq_secure_only() [k]) return 1;
    case (k)
      IRQ_PLL:                                return NUM_PLL;
      IRQ_DVFS, IRQ_AVS, IRQ_GOV, IRQ_ENERGY: return NUM_DVFS;
      IRQ_CLUSTER:                            return NUM_CLUSTER;
      IRQ_WKUP:                               return NUM_WKUP_CMP;
      IRQ_CLKMON:                             return NUM_PLL + 1;
      default:                                return NUM_PD;
    endcase
  endfunction

  function bit inst_ns(int k, int i);
    if (regs.irq_secure_only() [k]) return 1'b0;
    case (k)
      IRQ_PLL: return regs.pll_ns(i);
      IRQ_DVFS, IRQ_AVS, IRQ_GOV, IRQ_ENERGY: return regs.dvfs_ns(i);
      // A cluster's source follows the power domain that is its cluster domain
      IRQ_CLUSTER: return regs.pd_ns(regs.get_rw(16'(CLUSTER_BASE + 32 * i + CL_CTRL)) [12:8]);
      // Comparator j of the wake-up timer follows its own attribute (SEC_WKUP_NS bit j); DBG
      // instance d follows PD d (default); SYS is secure only (above)
      IRQ_WKUP: return regs.wkup_ns(i);
      // Clock monitor instance p follows PLL p; the reference clock's (NUM_PLL) is secure
      IRQ_CLKMON: return (i < NUM_PLL) ? regs.pll_ns(i) : 1'b0;
      default: return regs.pd_ns(i);
    endcase
  endfunction

  // Pending bit of source k, instance i: P_0, P_1 or P_X.
  function int pending(int k, int i);
    int v;
    if (!regs.irq_mask() [k]) return P_0;
    case (k)
      IRQ_DONE, IRQ_DENIED, IRQ_FAULT: begin
        v = -1;
        foreach (model.doms.hyp[i][j]) begin
          bit b;
          b = (k == IRQ_DONE) ? model.doms.hyp[i][j].irq_done :
              ((k == IRQ_DENIED) ? model.doms.hyp[i][j].irq_deny : model.doms.hyp[i][j].irq_fault);
          if (v < 0) v = b;
          else if (v != int'(b)) v = P_X;
        end
        return (v < 0) ? P_X : v;
      end
      IRQ_DEP_ERR:  return model.evts.irq_other[k] ? P_1 : P_0;
      IRQ_SEC_VIOL: return regs.viol_pend ? P_1 : P_0;
      default:      return pend[k][i];
    endcase
  endfunction

  // IRQ_RAW of a bank (nonsec: the non-secure bank): value and the bits known.
  function void raw(bit nonsec, output logic [31:0] v, output logic [31:0] known);
    v     = '0;
    known = 32'hFFFF_FFFF;
    for (int k = 0; k < NUM_SRC; k++) begin
      bit any1;
      bit anyx;
      any1 = 1'b0;
      anyx = 1'b0;
      if (!regs.irq_mask() [k]) continue;
      for (int i = 0; i < n_inst(k); i++) begin
        int p;
        if (inst_ns(k, i) != nonsec) continue;
        p = pending(k, i);
        if (p == P_1) any1 = 1'b1;
        if (p == P_X) anyx = 1'b1;
      end
      v[k] = any1;
      if (!any1 && anyx) known[k] = 1'b0;
    end
  endfunction

  function logic [31:0] enables(bit nonsec);
    return nonsec ? regs.irq_en_ns : regs.get_rw(REG_IRQ_EN);
  endfunction

  // IRQ_STATUS of a bank: value and the bits known.
  function void status(bit nonsec, output logic [31:0] v, output logic [31:0] known);
    logic [31:0] en;
    raw(nonsec, v, known);
    en    = enables(nonsec);
    v     = v & en;
    known = known | ~en;
  endfunction

  // Expected level of a line: 0 or 1, or -1 when a bit it depends on is not known.
  function int line(bit nonsec);
    logic [31:0] v;
    logic [31:0] known;
    status(nonsec, v, known);
    if ((v & known) != 0) return 1;
    if (known == 32'hFFFF_FFFF) return 0;
    return -1;
  endfunction

  // A write of ones to IRQ_RAW in a bank: the pending bits of that world's instances clear.
  // (The reference model's shares of the domains of that world; its other bits for the secure
  // bank; the SEC_VIOL bit for the secure bank.)
  function void clear(bit nonsec, logic [31:0] bits);
    clear_kept(nonsec, bits);
    bits = bits & regs.irq_mask() & (nonsec ? regs.irq_ns_bits() : 32'hFFFF_FFFF);
    for (int k = 0; k < NUM_SRC; k++) begin
      if (!bits[k]) continue;
      case (k)
        IRQ_DONE, IRQ_DENIED, IRQ_FAULT: begin
          for (int d = 0; d < NUM_PD; d++) begin
            if (regs.pd_ns(d) != nonsec) continue;
            foreach (model.doms.hyp[d][j]) begin
              if (k == IRQ_DONE) model.doms.hyp[d][j].irq_done = 1'b0;
              else if (k == IRQ_DENIED) model.doms.hyp[d][j].irq_deny = 1'b0;
              else model.doms.hyp[d][j].irq_fault = 1'b0;
            end
          end
        end
        IRQ_DEP_ERR: model.evts.irq_other[k] = 1'b0;
        default:     ;
      endcase
    end
  endfunction

  // The part of a clear that concerns the pending bits kept here and SEC_VIOL (also called for
  // the secure clears that the reference model takes as first-release clears).
  function void clear_kept(bit nonsec, logic [31:0] bits);
    bits = bits & regs.irq_mask() & (nonsec ? regs.irq_ns_bits() : 32'hFFFF_FFFF);
    for (int k = 0; k < NUM_SRC; k++) begin
      if (!bits[k] || from_model(k) && k != IRQ_SEC_VIOL) continue;
      if (k == IRQ_SEC_VIOL) begin
        regs.viol_pend = 1'b0;
        continue;
      end
      for (int i = 0; i < n_inst(k); i++) begin
        if (inst_ns(k, i) == nonsec) pend[k][i] = active[k] ? P_X : P_0;
      end
    end
  endfunction

  // A test made source k fire for instance i (its pending bit is set from now on).
  function void event_inst(int k, int i);
    pend[k][i] = P_1;
  endfunction

  // Source k fires without the model knowing when (from now on), or no longer.
  function void set_active(int k, bit a);
    active[k] = a;
    if (a) for (int i = 0; i < MAX_INST; i++) pend[k][i] = P_X;
  endfunction
endclass
