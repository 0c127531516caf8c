# Inrush arbiter: requester rules assumed, the arbiter's rules proved unbounded by k-induction
# (smtbmc with bitwuzla, depth below) at 3 domains (the Bring-up size) in nine parts (the
# wrapper's PART: the properties of one part asserted, the earlier parts assumed in every cycle,
# the later ones in the cycles before the current one, the unit's own assertions in part 9
# alone), and whole at 2 domains and 1 domain; covers reached by bounded search at 3 domains
# (smtbmc, depth below). The design is flattened and optimized before the solver sees it.
[tasks]
prove_lemma
prove_sum
prove_rule
prove_grant
prove_held
prove_in_use
prove_held_eq
prove_budget
prove_unit
prove_pd2
prove_pd1
cover

[options]
prove_lemma: mode prove
prove_lemma: depth 2
prove_sum: mode prove
prove_sum: depth 2
prove_rule: mode prove
prove_rule: depth 2
prove_grant: mode prove
prove_grant: depth 2
prove_held: mode prove
prove_held: depth 2
prove_in_use: mode prove
prove_in_use: depth 2
prove_held_eq: mode prove
prove_held_eq: depth 2
prove_budget: mode prove
prove_budget: depth 2
prove_unit: mode prove
prove_unit: depth 2
prove_pd2: mode prove
prove_pd2: depth 2
prove_pd1: mode prove
prove_pd1: depth 2
cover: mode cover
cover: depth 16

[engines]
prove_lemma: smtbmc bitwuzla
prove_sum: smtbmc bitwuzla
prove_rule: smtbmc bitwuzla
prove_grant: smtbmc bitwuzla
prove_held: smtbmc bitwuzla
prove_in_use: smtbmc bitwuzla
prove_held_eq: smtbmc bitwuzla
prove_budget: smtbmc bitwuzla
prove_unit: smtbmc bitwuzla
prove_pd2: smtbmc bitwuzla
prove_pd1: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove_lemma: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=3 -G PART=1
prove_sum: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=3 -G PART=2
prove_rule: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=3 -G PART=3
prove_grant: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=3 -G PART=4
prove_held: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=3 -G PART=5
prove_in_use: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=3 -G PART=6
prove_held_eq: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=3 -G PART=7
prove_budget: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=3 -G PART=8
prove_unit: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=3 -G PART=9
prove_pd2: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=2
prove_pd1: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=1
cover: read_slang -D FORMAL arp_pkg.sv arp_inrush_arb.sv fv_inrush.sv -G NUM_PD=3
prep -top fv_inrush
prove_lemma: chformal -remove fv_inrush/u_dut.*
prove_sum: chformal -remove fv_inrush/u_dut.*
prove_rule: chformal -remove fv_inrush/u_dut.*
prove_grant: chformal -remove fv_inrush/u_dut.*
prove_held: chformal -remove fv_inrush/u_dut.*
prove_in_use: chformal -remove fv_inrush/u_dut.*
prove_held_eq: chformal -remove fv_inrush/u_dut.*
prove_budget: chformal -remove fv_inrush/u_dut.*
flatten
opt -full
opt_clean

[files]
../../rtl/common/arp_assert.svh
../../rtl/pkg/arp_pkg.sv
../../rtl/inrush/arp_inrush_arb.sv
fv_prop.svh
fv_inrush.sv
