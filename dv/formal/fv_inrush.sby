# Inrush arbiter: requester rules assumed, the arbiter's rules proved unbounded by k-induction
# (smtbmc, depth below, with the wrapper's lemmas) at 3 domains (the Bring-up size) and at 1
# domain; covers reached by bounded search at 3 domains (smtbmc, depth below).
[tasks]
prove
prove_pd1
cover

[options]
prove: mode prove
prove: depth 2
prove_pd1: mode prove
prove_pd1: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
prove_pd1: smtbmc yices
cover: smtbmc yices

[script]
prove_pd1: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=1
~prove_pd1: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=3
prep -top fv_inrush

[files]
../../rtl/common/arp_assert.svh
../../rtl/pkg/arp_pkg.sv
../../rtl/inrush/arp_inrush_arb.sv
fv_prop.svh
fv_inrush.sv
