// The OPP_i voltage codes for the AVS reference model (the base of each effective code): an
// extension reads them from the DVFS register model of the test. The base returns the reset code
// 0x40 + 8 i.
class arp_avs_base_src;
  virtual function logic [7:0] base(int unsigned k, int unsigned i);
    return 8'(8'h40 + 8 * i);
  endfunction
endclass
