# Equivalence of mutant M57 (a deliberate test bug of the mutant table) with the system power-state
# controller: a release command keeps the hold flag set. The miter runs the unit and its mutated
# copy (module renamed arp_sys_state_mut by the runner) from a reset in the first cycle and proves
# every output equal in every cycle, with every other register equal and the hold flag equal
# whenever the controller is not idle as strengthening invariants (k-induction): the flag is read
# only at the end of a move, and every way out of the idle state sets it anew. The covers show a
# release during a move, a held idle state, a sleep entry and the two flags differing.
# {root} and {gate} are filled by the runner.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I {root}/rtl/common {root}/rtl/pkg/arp_pkg.sv \
  {root}/rtl/common/arp_sync2.sv {root}/rtl/sys/arp_sys_state.sv {gate} \
  {root}/dv/mutants/equiv/arp_sys_state_miter.sv --top arp_sys_state_miter
prep -top arp_sys_state_miter
