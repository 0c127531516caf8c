# Energy counters, 2 power domains, and 24 (the Phone size) as prove_phone: every input free; the
# split form against a 48-bit saturating reference counter proved unbounded by k-induction
# (smtbmc, depth below; bitwuzla at 24 domains, where it is three times faster than yices);
# covers reached by bounded search from reset, and from a deposit of the counter flops for
# saturation (cover_deep).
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
cover: depth 8
cover_deep: mode cover
cover_deep: depth 8

[engines]
prove: smtbmc yices
prove_phone: smtbmc bitwuzla
cover: smtbmc yices
cover_deep: smtbmc yices

[script]
prove: read_slang -D FORMAL arp_pkg.sv arp_energy_acc.sv fv_energy_acc.sv
prove_phone: read_slang -D FORMAL -f fv_energy_acc_phone.f
cover: read_slang -D FORMAL arp_pkg.sv arp_energy_acc.sv fv_energy_acc.sv
cover_deep: read_slang -D FORMAL -D FV_DEPOSIT arp_pkg.sv arp_energy_acc.sv fv_energy_acc.sv
prep -top fv_energy_acc
# The unit's saturation cover needs 2^24 cycles from reset: reached by cover_deep only
cover: chformal -cover -remove fv_energy_acc/u_dut.c_saturated

[files]
../../rtl/common/arp_assert.svh
../../rtl/pkg/arp_pkg.sv
../../rtl/energy/arp_energy_acc.sv
fv_prop.svh
fv_energy_acc.sv
fv_energy_acc_phone.f
