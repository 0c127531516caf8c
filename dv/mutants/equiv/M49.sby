# Equivalence of mutant M49 (a deliberate test bug of the mutant table) with the cluster unit: the
# configuration error's previous-cycle flag resets to 1 instead of 0. The flag is read only by
# the error's edge detect (the CFG_ERR event), and in the first cycle after a reset no error is
# presented (the presented causes come from registers reset to zero, whatever the configuration),
# so the event is 0 either way and the flag is loaded with 0 at that cycle's end. The miter runs
# the unit and its mutated copy (module renamed arp_cluster_mut by the runner) from a reset in the
# first cycle and proves every output equal in every cycle, with every register equal (the flag
# from the second cycle after a reset) and the causes zero in the first cycle after a reset as
# strengthening invariants (k-induction); the covers show a CFG_ERR event, the hold and the
# cluster enabled in the first cycle after a reset. {root} and {gate} are filled by the runner.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I {root}/rtl/common {root}/rtl/pkg/arp_pkg.sv \
  {root}/rtl/cluster/arp_cluster.sv {gate} {root}/dv/mutants/equiv/arp_cluster_miter.sv --top \
  arp_cluster_miter
prep -top arp_cluster_miter
