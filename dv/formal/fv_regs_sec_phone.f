-G NUM_PD=24 -G NUM_DVFS=4 -G NUM_PLL=8 -G NUM_WKUP_CMP=4
arp_pkg.sv arp_reg_pkg.sv arp_regs_sec.sv fv_regs_sec.sv
