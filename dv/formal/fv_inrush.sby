# Inrush arbiter: requester rules assumed, the arbiter's rules proved unbounded by k-induction
# (smtbmc with bitwuzla, depth below, with the wrapper's lemmas) at 3 domains (the Bring-up
# size), 2 domains and 1 domain; covers reached by bounded search at 3 domains (smtbmc, depth
# below). The design is flattened and optimized before the solver sees it.
[tasks]
prove
prove_pd2
prove_pd1
cover

[options]
prove: mode prove
prove: depth 2
prove_pd2: mode prove
prove_pd2: depth 2
prove_pd1: mode prove
prove_pd1: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
prove_pd2: smtbmc bitwuzla
prove_pd1: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove_pd1: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=1
prove_pd2: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=2
prove: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=3
cover: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=3
prep -top fv_inrush
flatten
opt -full
opt_clean

[files]
../../rtl/common/arp_assert.svh
../../rtl/pkg/arp_pkg.sv
../../rtl/inrush/arp_inrush_arb.sv
fv_prop.svh
fv_inrush.sv
