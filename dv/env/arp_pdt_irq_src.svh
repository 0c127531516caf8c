// The PLL manager, DVFS controller and thermal manager reference models as the power reference
// model's source of IRQ_RAW bits 6 to 11 (register section, interrupt sources: a PLL_EVT bit set
// by the hardware sets IRQ_PLL, a DVFS_EVT bit IRQ_DVFS, the thermal range's event bits 0 to 3
// IRQ_THERM_WARN, IRQ_THERM_HOT, IRQ_THERM_CRIT and IRQ_SENSOR_FAIL): it counts the events
// each model reports for those bits.
class arp_pdt_irq_src extends arp_irq_src;
  arp_pll_ref   pll;
  arp_dvfs_ref  dvfs;
  arp_therm_ref therm;

  function new(arp_pll_ref pll, arp_dvfs_ref dvfs, arp_therm_ref therm);
    this.pll   = pll;
    this.dvfs  = dvfs;
    this.therm = therm;
  endfunction

  virtual function logic [31:0] bits();
    return 32'h0000_0FC0;
  endfunction

  virtual function int unsigned count(int unsigned b);
    case (b)
      IRQ_PLL:         return pll.n_irq;
      IRQ_DVFS:        return dvfs.n_irq;
      IRQ_THERM_WARN:  return therm.n_irq[0];
      IRQ_THERM_HOT:   return therm.n_irq[1];
      IRQ_THERM_CRIT:  return therm.n_irq[2];
      IRQ_SENSOR_FAIL: return therm.n_irq[3];
      default:         return 0;
    endcase
  endfunction
endclass
