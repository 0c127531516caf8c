# System power-state controller, 2 power domains, 2 rows: every input free but the row index
# fields; the sleep handshake and the moves behind it proved unbounded by k-induction (smtbmc,
# depth below, with the wrapper's lemma); covers reached by bounded search (smtbmc, depth below).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FV_SYS_STATE arp_pkg.sv arp_sync2.sv arp_sys_state.sv fv_sys_state.sv
prep -top fv_sys_state

[files]
../../rtl/common/arp_assert.svh
../../rtl/pkg/arp_pkg.sv
../../rtl/common/arp_sync2.sv
../../rtl/sys/arp_sys_state.sv
fv_prop.svh
fv_sys_state.sv
