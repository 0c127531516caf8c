# Equivalence of mutant M17 (a deliberate test bug of the mutant table) with the DVFS controller:
# the miter runs the unit and its mutated copy (module renamed arp_dvfs_mut by the runner) from
# a reset in the first cycle and proves every output equal in every cycle, with every register
# equal and the regulator phase equal in the regulator state as strengthening invariants
# (k-induction); the covers show the regulator request and a FAULT are reached. {root} and
# {gate} are filled by the runner.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I {root}/rtl/common {root}/rtl/pkg/arp_pkg.sv \
  {root}/rtl/common/arp_sync2.sv {root}/rtl/dvfs/arp_dvfs.sv {gate} \
  {root}/dv/mutants/equiv/arp_dvfs_miter.sv --top arp_dvfs_miter
prep -top arp_dvfs_miter
