// Reference model, event and interrupt registers: the per-domain event bits (PD_DONE, PD_DENY,
// PD_FAULT) and each domain's share of IRQ_RAW bits 0 to 2 live in the domain states; this class
// combines them over the states, holds the interrupt bits that do not come from domains (the
// refused dependency write, bit 3), hands IRQ_RAW bits 6 to 11 to the predictors of the PLL, DVFS
// and thermal models (arp_irq_src), and applies write-one-to-clear writes to all of them.
class arp_ref_events;

  arp_ref_model               m;

  // Interrupt bits that do not come from domains
  logic         [NUM_IRQ-1:0] irq_other;
  // DEVCH_TIMEOUT was written non-zero since reset: device channel timeouts may have been
  // reported (PD_DEVCH_TO, PD_TO_SLOT, IRQ_RAW bit 12 are then not predicted)
  bit                         devto_armed;
  // Predictors of IRQ_RAW bits 6 to 11 (the PLL, DVFS and thermal models)
  arp_irq_src                 irq_srcs    [$];

  function new(arp_ref_model m);
    this.m = m;
  endfunction

  function void reset();
    irq_other   = '0;
    devto_armed = 1'b0;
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

  // Expected IRQ_RAW and the bits the states agree on. Bit 5 (wake) is predicted after the read
  // completes (read_post); bits 6 to 11 (PLL, DVFS, thermal, sensor) come from the sources
  // added with add_irq_src(); bit 12 (device channel timeout) is zero while no timeout was ever
  // programmed.
  function void irq_raw_exp(output logic [31:0] v, output logic [31:0] mask);
    v    = 32'(irq_other);
    mask = 32'h0000_001F;
    if (!devto_armed) begin
      v[IRQ_DEVCH_TO]    = 1'b0;
      mask[IRQ_DEVCH_TO] = 1'b1;
    end
    foreach (irq_srcs[x]) begin
      logic [31:0] sv;
      logic [31:0] sm;
      irq_srcs[x].irq_exp(sv, sm);
      sm   = sm & 32'h0000_0FC0;
      v    = (v & ~sm) | (sv & sm);
      mask = mask | sm;
    end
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
  // it since the clear; the unit predictors see the value.
  function void irq_raw_read(logic [31:0] data, inout bit ok);
    for (int b = 0; b < 3; b++) begin
      if (!data[b]) for (int d = 0; d < NUM_PD; d++) keep_bit(d, 3 + b, 1'b0, ok);
    end
    foreach (irq_srcs[x]) irq_srcs[x].irq_read(data);
  endfunction

  // A write-one-to-clear register write (command n) of kind k, data and strobes (bm: the strobe
  // mask by byte).
  function void w1c_written(arp_reg_model::kind_e k, logic [31:0] data, logic [3:0] strb,
                            logic [31:0] bm, int n);
    if (k == arp_reg_model::K_PD_WAKE) begin
      for (int d = 0; d < NUM_PD; d++) if ((data & bm) >> d & 1) m.wake.cleared(d, n);
    end
    if (k == arp_reg_model::K_IRQ_RAW) begin
      if ((data & bm) >> IRQ_WAKE & 1) m.wake.cleared(NUM_PD, n);
      foreach (irq_srcs[x]) irq_srcs[x].irq_clear(data & bm);
    end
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
