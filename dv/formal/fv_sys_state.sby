# System power-state controller, 2 power domains and 2 rows, and at the Bring-up (prove_bringup)
# and Phone (prove_phone) sizes: every input free but the row index fields; the sleep handshake
# and the moves behind it proved unbounded by k-induction (smtbmc, depth below, with the
# wrapper's lemmas); covers reached by bounded search (smtbmc, depth below). The unit is read
# with FORMAL, so its own single-expression assertions and covers are part of the proof.
[tasks]
prove
prove_bringup
prove_phone
cover

[options]
prove: mode prove
prove: depth 2
prove_bringup: mode prove
prove_bringup: depth 2
prove_phone: mode prove
prove_phone: depth 2
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
prove_bringup: smtbmc yices
prove_phone: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL arp_pkg.sv arp_sync2.sv arp_sys_state.sv fv_sys_state.sv
cover: read_slang -D FORMAL arp_pkg.sv arp_sync2.sv arp_sys_state.sv fv_sys_state.sv
prove_bringup: read_slang -D FORMAL -f fv_sys_state_bringup.f
prove_phone: read_slang -D FORMAL -f fv_sys_state_phone.f
prep -top fv_sys_state

[files]
../../rtl/common/arp_assert.svh
../../rtl/pkg/arp_pkg.sv
../../rtl/common/arp_sync2.sv
../../rtl/sys/arp_sys_state.sv
fv_prop.svh
fv_sys_state.sv
fv_sys_state_bringup.f
fv_sys_state_phone.f
