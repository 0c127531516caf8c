# Interrupt block, 4 sources of 2 instances (an absent instance, a secure-only source and a source
# not served among them): the attribute inputs' rules assumed; pending bits, banks, enables and
# lines proved unbounded by k-induction (smtbmc, depth below, with the wrapper's lemma); covers
# reached by bounded search (smtbmc, depth below).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL arp_irq.sv fv_irq.sv
prep -top fv_irq

[files]
../../rtl/common/arp_assert.svh
../../rtl/regs/arp_irq.sv
fv_prop.svh
fv_irq.sv
