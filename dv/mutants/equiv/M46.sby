# Equivalence of mutant M46 (a deliberate test bug of the mutant table) with the budget throttle:
# the window exponent's second pipeline stage loads the exponent register in place of the first
# stage (if (l1_q) w2_q <= w_win_q). In the cycle after a window's last cycle the register still
# holds that window's exponent: a window's first cycle loads a new one only at its end, and no
# cycle is both a window's first and its last, so the second stage takes the same value. The miter
# proves every output equal in every cycle, with every register equal and, in the gold unit, the
# first stage equal to the exponent register in the cycle after a window's last as strengthening
# invariants (k-induction)
# The unit and its mutated copy (module renamed arp_energy_thr_mut by the runner) run from a
# reset in the first cycle; the covers show decisions, a lowered cap and a window restart.
# {root} and {gate} are filled by the runner.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D MUT_M46 -I {root}/rtl/common {root}/rtl/pkg/arp_pkg.sv \
  {root}/rtl/energy/arp_energy_thr.sv {gate} {root}/dv/mutants/equiv/arp_energy_thr_miter.sv \
  --top arp_energy_thr_miter
prep -top arp_energy_thr_miter
