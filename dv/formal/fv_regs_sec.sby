# Security range register file (default sizes, and the Phone sizes as prove_phone): the register
# block's rules at the range port assumed; the violation record, its reads and its lossless read
# and clear (SEC_VIOL_POP) proved unbounded by k-induction (smtbmc, depth below, with the
# wrapper's lemma), with one command per cycle (prove, prove_phone) and with a violation free to
# share a read's or a clear's cycle (prove_same); covers reached by bounded search (smtbmc, depth
# below) in both settings.
[tasks]
prove
prove_phone
prove_same
cover
cover_same

[options]
prove: mode prove
prove: depth 2
prove_phone: mode prove
prove_phone: depth 2
prove_same: mode prove
prove_same: depth 2
cover: mode cover
cover: depth 16
cover_same: mode cover
cover_same: depth 16

[engines]
prove: smtbmc yices
prove_phone: smtbmc yices
prove_same: smtbmc yices
cover: smtbmc yices
cover_same: smtbmc yices

[script]
prove: read_slang -D FORMAL arp_pkg.sv arp_reg_pkg.sv arp_regs_sec.sv fv_regs_sec.sv
prove_phone: read_slang -D FORMAL -f fv_regs_sec_phone.f
cover: read_slang -D FORMAL arp_pkg.sv arp_reg_pkg.sv arp_regs_sec.sv fv_regs_sec.sv
prove_same: read_slang -D FORMAL -D FV_SAME arp_pkg.sv arp_reg_pkg.sv arp_regs_sec.sv fv_regs_sec.sv
cover_same: read_slang -D FORMAL -D FV_SAME arp_pkg.sv arp_reg_pkg.sv arp_regs_sec.sv fv_regs_sec.sv
prep -top fv_regs_sec
# The unit's assertion that a violation never meets an access states the one command per cycle
prove_same: chformal -assert -remove fv_regs_sec/u_dut.a_viol_no_access
cover_same: chformal -assert -remove fv_regs_sec/u_dut.a_viol_no_access

[files]
../../rtl/common/arp_assert.svh
../../rtl/pkg/arp_pkg.sv
../../rtl/pkg/arp_reg_pkg.sv
../../rtl/regs/arp_regs_sec.sv
fv_prop.svh
fv_regs_sec.sv
fv_regs_sec_phone.f
