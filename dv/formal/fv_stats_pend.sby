# Statistics unit: pending counters and flush schedule, every input free but the register block's
# read spacing: no pending counter passes its maximum or the bound 6 NUM_PD, proved unbounded by
# k-induction (smtbmc, depth below, with the wrapper's lemmas) at 3 domains (the Bring-up size),
# 1 domain and 24 domains (the Phone size); covers reached by bounded search at 3 domains (smtbmc,
# depth below), among them a pending counter at the bound.
[tasks]
prove
prove_pd1
prove_pd24
cover

[options]
prove: mode prove
prove: depth 4
prove_pd1: mode prove
prove_pd1: depth 4
prove_pd24: mode prove
prove_pd24: depth 4
cover: mode cover
cover: depth 32

[engines]
prove: smtbmc yices
prove_pd1: smtbmc yices
prove_pd24: smtbmc yices
cover: smtbmc yices

[script]
prove_pd1: read_slang -D FORMAL arp_pkg.sv arp_stats_pkg.sv arp_stats_pend.sv \
prove_pd1:   arp_stats_sched.sv fv_stats_pend.sv --top fv_stats_pend -G NUM_PD=1
prove_pd24: read_slang -D FORMAL arp_pkg.sv arp_stats_pkg.sv arp_stats_pend.sv \
prove_pd24:   arp_stats_sched.sv fv_stats_pend.sv --top fv_stats_pend -G NUM_PD=24
prove: read_slang -D FORMAL arp_pkg.sv arp_stats_pkg.sv arp_stats_pend.sv \
prove:   arp_stats_sched.sv fv_stats_pend.sv --top fv_stats_pend -G NUM_PD=3
cover: read_slang -D FORMAL arp_pkg.sv arp_stats_pkg.sv arp_stats_pend.sv \
cover:   arp_stats_sched.sv fv_stats_pend.sv --top fv_stats_pend -G NUM_PD=3
prep -top fv_stats_pend

[files]
../../rtl/common/arp_assert.svh
../../rtl/pkg/arp_pkg.sv
../../rtl/stats/arp_stats_pkg.sv
../../rtl/stats/arp_stats_pend.sv
../../rtl/stats/arp_stats_sched.sv
fv_prop.svh
fv_stats_pend.sv
