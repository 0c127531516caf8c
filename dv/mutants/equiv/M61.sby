# Equivalence of mutant M61 (a deliberate test bug of the mutant table) with the budget throttle:
# the window energy accumulator runs while the throttle is disabled (end else begin in place of
# end else if (en) begin). Its value while disabled is never read: the windows restart when the
# throttle is enabled, the first window's third cycle restarts the sum, and no window ends before
# it. The miter proves every output equal in every cycle, with every register equal but the
# accumulator, which is equal from the first window restart after the last disabled cycle (a
# register of the miter tracks it), and no window end while they may differ, as strengthening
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
read_slang -D SYNTHESIS -D MUT_M61 -I {root}/rtl/common {root}/rtl/pkg/arp_pkg.sv \
  {root}/rtl/energy/arp_energy_thr.sv {gate} {root}/dv/mutants/equiv/arp_energy_thr_miter.sv \
  --top arp_energy_thr_miter
prep -top arp_energy_thr_miter
