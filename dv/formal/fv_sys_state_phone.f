-G NUM_PD=24 -G NUM_DVFS=4 -G NUM_OPP=16 -G NUM_WAKE=32 -G NUM_WKUP_CMP=4 -G NUM_SYS_ROW=8
arp_pkg.sv arp_sync2.sv arp_sys_state.sv fv_sys_state.sv
