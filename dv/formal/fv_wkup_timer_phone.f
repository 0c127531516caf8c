-G NUM_WKUP_CMP=4 -G NUM_PD=24
arp_pkg.sv arp_wkup_timer.sv fv_wkup_timer.sv
