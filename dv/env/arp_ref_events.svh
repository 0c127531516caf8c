// Reference model, event and interrupt registers: the per-domain event bits (PD_DONE, PD_DENY,
// PD_FAULT) and each domain's share of IRQ_RAW bits 0 to 2 live in the domain states; this class
// combines them over the states, holds the interrupt bits that do not come from domains (the
// refused dependency write, bit 3), keeps the event sources of the PLL, DVFS and thermal models
// (arp_irq_src, predicted by arp_ref_unit_irq), and applies write-one-to-clear writes to all
// of them (the wake bits to the wake part, the device channel timeout bits to arp_ref_devch_to,
// the fault clear outcome bits to arp_ref_fclr).
class arp_ref_events;

  arp_ref_model               m;

  // Interrupt bits that do not come from domains
  logic         [NUM_IRQ-1:0] irq_other;
  // Event sources of IRQ_RAW bits 6 to 11 (the PLL, DVFS and thermal models)
  arp_irq_src                 irq_srcs  [$];

  function new(arp_ref_model m);
    this.m = m;
  endfunction

  function void reset();
    irq_other = '0;
  endfunction

  function void add_irq_src(arp_irq_src src);
    irq_srcs.push_back(src);
  endfunction

  // Value of a per-domain event bit over the states: 0 or 1 when they agree, -1 when not.
  function int dom_bit(int unsigned d, int which);
    int v;
    v = -2;
    foreach (m.doms.hyp[d][j]) begin
      int b;
      b = hyp_bit(m.doms.hyp[d][j], which);
      if (v == -2) v = b;
      else if (v != b) v = -1;
    end
    return v;
  endfunction

  static function bit hyp_bit(arp_dom_hyp h, int which);
    case (which)
      0:       return h.ev_done;
      1:       return h.ev_deny;
      2:       return h.ev_fault;
      3:       return h.irq_done;
      4:       return h.irq_deny;
      default: return h.irq_fault;
    endcase
  endfunction

  // Keeps the states of d whose event bit `which` reads val; ok falls when none does.
  function void keep_bit(int unsigned d, int which, bit val, inout bit ok);
    arp_dom_hyp o[$];
    foreach (m.doms.hyp[d][j])
    if (hyp_bit(m.doms.hyp[d][j], which) == val) o.push_back(m.doms.hyp[d][j]);
    if (o.size() == 0) ok = 1'b0;
    else m.doms.hyp[d] = o;
  endfunction

  // Expected IRQ_RAW and the bits the states agree on. Bits 5 (wake), 6 to 11 (PLL, DVFS,
  // thermal, sensor; those of an added source) and 12 (device channel timeout) depend on when the
  // read samples and are predicted after it completes (read_post).
  function void irq_raw_exp(output logic [31:0] v, output logic [31:0] mask);
    v    = 32'(irq_other);
    mask = 32'h0000_001F;
    for (int b = 0; b < 3; b++) begin
      bit any1;
      bit all0;
      any1 = 1'b0;
      all0 = 1'b1;
      for (int d = 0; d < NUM_PD; d++) begin
        int x;
        x = dom_bit(d, 3 + b);
        if (x == 1) any1 = 1'b1;
        if (x != 0) all0 = 1'b0;
      end
      v[b] = any1;
      if (!any1 && !all0) mask[b] = 1'b0;
    end
  endfunction

  // A read of IRQ_RAW completed with data: a bit 0 to 2 read as zero means no domain's event set
  // it since the clear.
  function void irq_raw_read(logic [31:0] data, inout bit ok);
    for (int b = 0; b < 3; b++) begin
      if (!data[b]) for (int d = 0; d < NUM_PD; d++) keep_bit(d, 3 + b, 1'b0, ok);
    end
  endfunction

  // A write-one-to-clear register write (command n) of kind k and index i, data and strobes (bm:
  // the strobe mask by byte).
  function void w1c_written(arp_reg_model::kind_e k, int unsigned i, logic [31:0] data,
                            logic [3:0] strb, logic [31:0] bm, int n);
    if (k == arp_reg_model::K_PD_WAKE) begin
      for (int d = 0; d < NUM_PD; d++) if ((data & bm) >> d & 1) m.wake.cleared(d, n);
    end
    if (k == arp_reg_model::K_IRQ_RAW) begin
      if ((data & bm) >> IRQ_WAKE & 1) m.wake.cleared(NUM_PD, n);
      m.unit_irq.cleared(data & bm, n);
      if ((data & bm) >> IRQ_DEVCH_TO & 1) m.devto.irq_cleared(n);
    end
    if (k == arp_reg_model::K_IRQ_RAW) m.fclr.irq_cleared(data & bm, n);
    if (k == arp_reg_model::K_PD_FCLR_DONE) m.fclr.done_cleared(data & bm, n);
    if (k == arp_reg_model::K_PD_FCLR_FAIL) m.fclr.fail_cleared(data & bm, n);
    if (k == arp_reg_model::K_PD_DEVCH_TO) m.devto.dom_cleared(data & bm, n);
    if (k == arp_reg_model::K_PD_TO_SLOT) m.devto.slot_cleared(i, data & bm, n);
    for (int d = 0; d < NUM_PD; d++) begin
      foreach (m.doms.hyp[d][j]) begin
        case (k)
          arp_reg_model::K_IRQ_RAW: begin
            if (data[0] && strb[0]) m.doms.hyp[d][j].irq_done = 1'b0;
            if (data[1] && strb[0]) m.doms.hyp[d][j].irq_deny = 1'b0;
            if (data[2] && strb[0]) m.doms.hyp[d][j].irq_fault = 1'b0;
          end
          arp_reg_model::K_PD_DONE:  if ((data & bm) >> d & 1) m.doms.hyp[d][j].ev_done = 1'b0;
          arp_reg_model::K_PD_DENY:  if ((data & bm) >> d & 1) m.doms.hyp[d][j].ev_deny = 1'b0;
          arp_reg_model::K_PD_FAULT: if ((data & bm) >> d & 1) m.doms.hyp[d][j].ev_fault = 1'b0;
          default:                   ;
        endcase
      end
    end
    if (k == arp_reg_model::K_IRQ_RAW) irq_other = irq_other & ~(NUM_IRQ'(data & bm));
  endfunction
endclass
