# Inrush arbiter, 3 domains (the Bring-up size): requester rules assumed, the arbiter's rules
# proved unbounded by k-induction (smtbmc, depth below, with the wrapper's lemmas); covers
# reached by bounded search (smtbmc, depth below).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv --top fv_inrush -G NUM_PD=3
prep -top fv_inrush

[files]
../../rtl/common/arp_assert.svh
../../rtl/pkg/arp_pkg.sv
../../rtl/inrush/arp_inrush_arb.sv
fv_prop.svh
fv_inrush.sv
