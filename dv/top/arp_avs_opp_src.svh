// The OPP_i voltage codes of the DVFS register model (the values software wrote, or the reset
// codes) as the base of the AVS reference model's effective codes.
class arp_avs_opp_src extends arp_avs_base_src;
  arp_pdt_regs regs;

  function new(arp_pdt_regs regs);
    this.regs = regs;
  endfunction

  virtual function logic [7:0] base(int unsigned k, int unsigned i);
    return regs.get_rw(regs.opp_addr(k, i)) [7:0];
  endfunction
endclass
