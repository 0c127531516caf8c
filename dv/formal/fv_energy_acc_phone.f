-G NUM_PD=24
arp_pkg.sv arp_energy_acc.sv fv_energy_acc.sv
