# Switch sequencer timers (delay and acknowledge timeout counters), full widths: every input free,
# properties proved unbounded by k-induction (smtbmc, depth below, with the wrapper's lemmas);
# covers reached by bounded search (smtbmc, depth below).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL arp_pkg.sv arp_seq_timer.sv fv_seq_timer.sv --top fv_seq_timer
prep -top fv_seq_timer

[files]
../../rtl/common/arp_assert.svh
../../rtl/pkg/arp_pkg.sv
../../rtl/seq/arp_seq_timer.sv
fv_prop.svh
fv_seq_timer.sv
