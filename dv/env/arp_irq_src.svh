// A source of IRQ_RAW events for the reference model: the models of the PLL manager, the DVFS
// controllers and the thermal manager are given to the model through an extension of this class
// (added with arp_ref_model::add_irq_src()), which names the IRQ_RAW bits (6 to 11, and 20 to 22
// for the system state controller, the wake-up timer and the debug requests) it predicts and
// counts the events that set each of them. The base predicts nothing.
class arp_irq_src;
  // IRQ_RAW bits this source predicts (bits outside 6 to 11 and 20 to 22 are ignored)
  virtual function logic [31:0] bits();
    return '0;
  endfunction

  // Events that set IRQ_RAW bit b since the source's models were reset
  virtual function int unsigned count(int unsigned b);
    return 0;
  endfunction
endclass
