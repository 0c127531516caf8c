# Wake-up timer, 2 comparators and 3 power domains (the Bring-up size), and 4 and 24 (the Phone
# size) as prove_phone: every input free; the split timestamp against a 64-bit reference counter
# and the comparators' rules proved unbounded by k-induction (smtbmc with bitwuzla, depth below,
# with the wrapper's lemma; yices takes minutes at 3 and more comparators); covers reached by
# bounded search from reset, and from a deposit of the counter flops for the low half's carry
# (cover_deep).
[tasks]
prove
prove_phone
cover
cover_deep

[options]
prove: mode prove
prove: depth 2
prove_phone: mode prove
prove_phone: depth 2
cover: mode cover
cover: depth 12
cover_deep: mode cover
cover_deep: depth 8

[engines]
prove: smtbmc bitwuzla
prove_phone: smtbmc bitwuzla
cover: smtbmc yices
cover_deep: smtbmc yices

[script]
prove: read_slang -D FORMAL arp_pkg.sv arp_wkup_timer.sv fv_wkup_timer.sv
prove_phone: read_slang -D FORMAL -f fv_wkup_timer_phone.f
cover: read_slang -D FORMAL arp_pkg.sv arp_wkup_timer.sv fv_wkup_timer.sv
cover_deep: read_slang -D FORMAL -D FV_DEPOSIT arp_pkg.sv arp_wkup_timer.sv fv_wkup_timer.sv
prep -top fv_wkup_timer

[files]
../../rtl/common/arp_assert.svh
../../rtl/pkg/arp_pkg.sv
../../rtl/wkup/arp_wkup_timer.sv
fv_prop.svh
fv_wkup_timer.sv
fv_wkup_timer_phone.f
