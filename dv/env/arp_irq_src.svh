// A source of expected IRQ_RAW bits for the reference model: the models of the PLL manager, the
// DVFS controllers and the thermal manager extend it for their interrupt bits (6 to 11) and are
// added with arp_ref_model::add_irq_src(). The base predicts nothing.
class arp_irq_src;
  // Expected IRQ_RAW value and the bits predicted (bits outside 6 to 11 are ignored)
  virtual function void irq_exp(output logic [31:0] v, output logic [31:0] mask);
    v    = '0;
    mask = '0;
  endfunction

  // A read of IRQ_RAW completed with this value
  virtual function void irq_read(logic [31:0] data);
  endfunction

  // A write of one to these IRQ_RAW bits was issued
  virtual function void irq_clear(logic [31:0] bits);
  endfunction
endclass
