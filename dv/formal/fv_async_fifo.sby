# Asynchronous FIFO, DEPTH 4, WIDTH 3, two free-running clocks of any ratio and phase
# (multiclock): properties proved unbounded by k-induction (smtbmc, depth below, with the
# wrapper's lemmas); covers reached by bounded search (smtbmc, depth below). Depths count steps
# of the model's global clock (any set of clock edges per step).
[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL arp_sync2.sv arp_async_fifo.sv fv_async_fifo.sv --top fv_async_fifo
prep -top fv_async_fifo

[files]
../../rtl/common/arp_assert.svh
../../rtl/common/arp_sync2.sv
../../rtl/common/arp_async_fifo.sv
fv_prop.svh
fv_async_fifo.sv
