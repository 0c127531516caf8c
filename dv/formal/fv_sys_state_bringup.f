-G NUM_PD=3 -G NUM_DVFS=1 -G NUM_OPP=4 -G NUM_WAKE=4 -G NUM_WKUP_CMP=2 -G NUM_SYS_ROW=4
arp_pkg.sv arp_sync2.sv arp_sys_state.sv fv_sys_state.sv
