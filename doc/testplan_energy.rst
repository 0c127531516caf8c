Test plan: energy counters and budget throttling
================================================

Top-level tests of the energy unit (:doc:`units_energy`): the per-domain energy counters with
their present weights, the shared multiplier's recompute, snapshots, clears and saturation, and the
per-DVFS-domain budget throttle with its windows, decisions, caps, events and interrupt. They run
on the top-level environment of the main test plan (:doc:`testplan`) with the PLL, DVFS and
thermal checker of :doc:`testplan_pll_dvfs_thermal`, in both configurations, with assertions on.
Expected values come from a cycle-exact reference model written from the energy section's rules,
not from the design.

The reference model
-------------------

``arp_en_model`` (with ``arp_en_thr``, one per DVFS domain, and the cover points of
``arp_en_cov``) follows the unit's rules cycle by cycle: rule 1 (input registers of the class and
operating point), rule 2 (change detection, including a write strobe to a weight register of the
domain or a power-factor register of its DVFS domain whatever its data), rules 3 and 4 (pending
flags, round-robin issue from the pointer), rules 5 and 6 (operands of the issue cycle, present
weight written three cycles after the issue), rule 7 (48-bit counter, saturation, clear; a
set-counter hook takes the saturation test's bench deposit of a counter value), rule 8 (reads and
snapshots, the EN_PW pending flag), and the throttle's rules 1 to 7 (windows,
window energy, EB_LAST from U + 3, the decision in U + 3 with R the requested index of that cycle,
events and interrupt pulse in U + 4, the cap output). Register writes take effect in the cycle
after their strobe, with byte enables.

Its inputs are the ones the rules are written on: the register strobes of both ranges (the
register block's execute stage), each policy unit's settled mode and clock-gated idle bit, each
DVFS controller's voltage, frequency and requested points and the thermal caps. None of them is
visible at the block's pins with its cycle (a strobe follows its APB transfer by a varying number
of cycles, and the clock-gated idle bit has no pin), so a probe (``arp_en_probe``, bound into
``arp_energy``) records them at every aon_clk edge into ``arp_en_probe_pkg``; the same probe
records the unit's outputs (read data, interrupt event bits, cap output), which the model only
compares, never uses.

Checked in every cycle of every top-level test (the model runs in all of them): the read data of
each read strobe of either range in the cycle after it, exactly; the interrupt event bits of both
ranges (bit k of the second range in cycle U + 4 of a decision with an event, nothing else); the
cap output of each DVFS domain against min(thermal cap, throttle cap). Every read of an energy
register completed on APB (``arp_env::read``) is compared with the value of its strobe. A test may
also check ``irq_s_o`` in the cycle after each event pulse (IRQ_EN with ENERGY only). The DVFS
reference model takes the model's throttle cap, so that it expects the lower of the two caps.

Tests
-----

Every test is listed in ``dv/tests/energy/tests.txt`` as ``energy_<test>_phone`` and
``energy_<test>_bringup``, but for the saturation test, listed as ``top_energy_sat_phone`` and
``top_energy_sat_bringup`` (the test ``energy_sat`` of each configuration).

===============  ===================================================================================
Test             What it covers
===============  ===================================================================================
energy_count     Distinct weights of every class on every domain and power factors below, at and
                 above 1.0 on every point; every DVFS domain walked over every point with its
                 domains ON (EN_PW and both counter words read at each); every domain through
                 ON_IDLE (every clock idle-gated), ON_RUN, MEM_RET, FULL_RET and OFF, with weight
                 and factor writes and a DVFS request while the transitions run; 60 snapshot reads
                 of two domains at a present weight of 0xFFFE00 (a carry of the low word every 256
                 cycles), with the high word read again without a new low-word read; clears, two in
                 a row and of every domain; every register read after each phase. An independent sum
                 (weight times the cycles between two read strobes) checks the model's rate for a
                 domain outside every DVFS domain and a scaled one.
energy_throttle  Every DVFS domain at its top point (the requested index never limits a lowering):
                 budget 1, floor 1: one lowering per 256-cycle window to the floor, then FLOOR
                 decisions (each decision of every domain checked by its number: the n-th lowers the
                 cap to NUM_OPP - 1 - n); EB_EVT LOWERED and FLOOR, IRQ_RAW bit 19 and ``irq_s_o``
                 in the cycle after each pulse; a clear of EB_EVT while decisions go on; release
                 level above the energy with two release windows: one raise every two windows to the
                 top, then under at the top; hold; the interrupt cleared with the throttle disabled;
                 a disable in the middle of a window (abandoned, cap back to the top); with a
                 thermal warm cap: the throttle floor at the warm cap, then one point lower, each
                 domain settled at min(requested, thermal cap, throttle cap); both caps released.
energy_first     DVFS domain 0 at point 2 (of 16 on Phone, of 4 on Bring-up), the cap at the top:
                 the first window over the budget takes the cap to max(floor, min(T, R) - 1) = 1 and
                 the domain steps to point 1; on Phone domains 1 to 3 at points 0, 5 and 15 (caps 0,
                 4 and 14). 512-cycle windows; the first decision of every domain is checked by its
                 number, the budgets raised once every domain has made it, and each domain settles
                 at its first cap. A second window over, then a release back to the requested
                 points.
energy_gov       GOV_CTRL select with the busy inputs tied low (every governor window below the down
                 threshold: requests R - 1 bounded by GOV_PTS's minimum; each change of the
                 requested index is checked against that rule): the governor takes each domain from
                 the top to the middle point; the first window over the budget gives the cap the
                 requested index minus one, the second one point lower; the governor's minimum at
                 the top puts the requested index above the cap, and lowerings go on to the floor;
                 the release brings the cap and the point back to the top.
energy_random    40 rounds: random power requests, DVFS requests, idle gating, weight and factor
                 writes with random byte enables, clears, group writes, throttle settings (window
                 2^4 to 2^10, floor, release windows 0 to 3, enable) with budget and release level
                 drawn around the group's present energy, EB_EVT and IRQ_RAW clears, random reads of
                 every register; every register read every ten rounds (seed 1).
mix_random       In ``dv/tests/mix/tests.txt`` (``top_mix_random_phone_s1``,
                 ``top_mix_random_bringup_s1``, ``top_mix_random_bringup_s2``): the energy unit
                 under the cluster tests' traffic (last-man-down entries, aborts, wakes past the
                 point of no return, member wakes and software requests; :doc:`testplan_cluster`,
                 "Clusters with the energy unit"), with power requests and idle gating on the other
                 domains: weights of every class at or above 0x100 and factors at or above 0x40
                 (random byte enables that keep them there), the OFF weight 1 to 255, counter
                 clears, EB_GROUP writes (never empty, often with cluster domains and members),
                 EB_EVT and IRQ_RAW clears, DVFS requests; every throttle moved by the model's
                 decision log through a phase at budget 0 (every window over) until a decision
                 leaves the cap at its floor (drawn below the top point), a phase at budget and
                 release level 0xFFFFFFFF (1 to 3 release windows) until the cap is back at the top
                 after a raise, and one to three rounds of budgets drawn around the group's energy;
                 the thermal warm cap in about one round of three. Reads at random times (counter
                 words with the snapshot rule, the high word alone, EN_PW, EB_CTRL to EB_LAST_HI,
                 DVFS_STATUS, IRQ_RAW) and every register at the end. The test fails unless every
                 DVFS domain's cap fell to its floor and rose back at least once; IRQ_RAW bit 19 and
                 ``irq_s_o`` (IRQ_EN with ENERGY only) are compared with the model's event pulses
                 since the last clear.
energy_sat       Counter saturation from a bench deposit of the counters (below): PD0 and PD1 of
                 DVFS domain 0 (power factor 0xFFFF on every point, present weights 0xFFFF and
                 0xFFFE00) and the first domain outside every DVFS domain (weight 29), all three in
                 the budget group. A sweep of 24 deposits of PD1 and that domain together, 2 to 25
                 cycles below the saturation (58 to 753 counts for the domain of weight 29), an
                 exact landing on 2^48 - 1 at every third: three LO / HI pairs of each domain right
                 after each deposit, their LO reads before the saturation, in the cycle at 2^48 - 1
                 before the flag, and after it, and pairs whose LO read is before the flag and HI
                 read after it (the HI word from the snapshot, flag 0); each pair checked against
                 the closed form E(t) = min(V + w (t - t_dep), 2^48 - 1), S(t) = V + w (t - t_dep) >
                 2^48 - 1 of the LO read's cycle, the test failing unless each kind of pair
                 occurred; the counters held saturated for 300 cycles; a clear of each (the HI word
                 read alone keeps the snapshot, counter and flag 0, the clear's cycle not counted,
                 counting again); a deposit after the clear. Throughout, 256-cycle windows with the
                 budget one below the group's weight per cycle: EB_LAST is 2^8 times that weight
                 before, during and after the saturations and clears, and every decision is over the
                 budget (the first lowering the cap to max(0, min(T, R) - 1) = 0 from requested
                 point 1, the others at the floor). Last, a deposit of 2^48 - 1 - 28 in the cycle in
                 which the present weight's write-back changes it from 29 to 0 (no saturation: the
                 cycle's weight is the new one, rule 7) and from 0 to 29 (saturated in that cycle).
===============  ===================================================================================

The throttles of the DVFS domains run side by side, each on its own windows from its EB_CTRL
enable. A test that checks a decision of several DVFS domains takes one mark of every domain's
decision count before the writes that start them (``dec_mark``), waits until every domain has
made the decisions it checks (``wait_dec_all``, bounded by that many windows plus two of the
longest window) and checks each domain's decision by its number since the mark (``check_dec``):
the cap of the first decision over the budget from the cap at the top is
``max(floor, min(T, R) - 1)``, the n-th of a run of windows over the budget one point lower each,
and so on. Waiting for one domain and then for the next from the end of the first wait counted
the later domains' decisions from a later window, so their checks saw a decision one or more
windows later than the one they named.

Cover points (``arp_en_cov``, checked by ``dv/cov_check.py`` over the passing top-level tests of
both configurations): each decision kind (lowered, over at the floor, raised, hold, under
counting, under at the top) and each state class a domain entered (OFF, MEM_RET, FULL_RET, ON_RUN,
ON_IDLE). Each test also prints them in a ``COVERAGE <test> energy`` line.

``energy_random_reqtop`` is the random test with every DVFS request at the top point (seed 2),
so that the requested index never limits a lowering.

Counter saturation is tested with a bench force. The fastest a counter can grow is 0xFFFE00 per
cycle (weight and factor 0xFFFF), so a saturation needs about 2^24 cycles (16.8 million) from a
clear, beyond a simulation. The test bench (``tb_arp_pmu``) therefore deposits a counter value: a
test sets the request of ``arp_en_probe_pkg`` (domains and values), and just after the next rising
aon_clk edge the bench forces the accumulator's state ``u_dut.u_top.u_energy.u_acc.cnt_q`` of those
domains (the high and low halves of the value, carry and saturation flag 0), so that the cycle that
edge starts shows the value, and releases it; the counters add on from there. This is a force of the
design's state by the bench, as the timestamp jump of the wake-up timer tests is, not a behaviour of
the unit: the path and the state's layout (``arp_pkg::arp_en_cnt_t``) are the only things taken from
the design, the expected values come from the model and the closed form. The accumulator's own
checks against the previous cycle are off over the edge after the force. The model takes the same
values for the same cycle through its set-counter hook (``set_cnt``, applied once it has taken the
cycle before the force). Not tested: a counter reaching 2^48 - 1 by counting from a clear or from
reset (every saturation of the test starts from a deposit at most about 4.2 x 10^8 counts below it,
25 cycles of PD1), and a counter read in the exact cycle of a present-weight write-back that
saturates it (the weight-change case is checked by the value and flag that follow it).

Planted faults
--------------

Each fault is one RTL line changed in a scratch copy of the worktree outside the repository (the
copy's line selects the faulty expression while a plusarg ``+EN_F<n>`` is given, so that one
build serves every fault; without the plusarg the copy behaves as the product), run on Bring-up.

====  =====================================================================  ======================
#     Fault (one line)                                                       Test that must fail
====  =====================================================================  ======================
F1    ``arp_energy_wupd``: the FULL_RET class selects the MEM_RET weight     energy_count
F2    ``arp_energy_wupd``: the round-robin pointer stays at the issued       energy_count,
      domain instead of moving past it                                       energy_random_reqtop
F3    ``arp_energy_regs``: the counter snapshot is loaded at the EN_CNT_HI   energy_count
      read instead of the EN_CNT_LO read
F4    ``arp_energy_thr``: NREL ignored (a raise after every window under     energy_throttle
      the release level)
F5    ``arp_energy_thr``: every window one cycle longer than 2^w             energy_first,
                                                                             energy_throttle,
                                                                             energy_gov
F6    ``arp_energy_thr``: EB_GROUP ignored (every domain's present weight    energy_random,
      in the window energy)                                                  energy_random_reqtop
F7    ``arp_energy_thr``: the raise needs one window under the release       mix_random (Bring-up,
      level more than NREL (``rcnt_q + 1 > nrel_eff``)                       seeds 1 and 2)
F8    ``arp_energy_acc``: the saturation branch of the next value never      energy_sat
      taken (the counter wraps past 2^48 - 1 instead of holding)
F9    ``arp_energy_acc``: the saturated next value keeps the flag 0 (the     energy_sat
      flag not set)
====  =====================================================================  ======================

What was run
------------

``mix_random`` (this plan's row and :doc:`testplan_cluster`, "Clusters with the energy unit"), on
the RTL of this line with Verilator 5.052, on the shared machine under load (about 12 on 8 cores):

- ``top_mix_random_phone_s1`` passed (105 s, 11,407 cycles): 220 energy reads compared at the
  unit and on APB, 387 recomputes, 461 issues (at most 4 domains pending); per DVFS domain 196 to
  240 windows, 1 or 2 abandoned, 3 floors reached and 2 or 3 rises back to the top; decisions
  lowered 65, over at the floor 308, raised 109, hold 125, under counting 169, under at the top
  94; classes entered OFF 13, MEM_RET 23, FULL_RET 30, ON_RUN 52, ON_IDLE 2; 3 rounds under the
  thermal warm cap, 10 DVFS-domain rounds with both caps below the top; 2 IRQ_RAW ENERGY and 8
  DVFS_STATUS comparisons (a read in a pulse's window, or with the DVFS model not settled, is not
  compared).
- ``top_mix_random_bringup_s2`` passed (19 s, 26,634 cycles): 307 reads, 772 windows (2
  abandoned), 2 floors reached, 1 rise back to the top; decisions lowered 2, over at the floor
  42, raised 2, hold 0, under counting 8, under at the top 718; classes OFF 38, FULL_RET 10,
  ON_RUN 48 (no MEM_RET, no ON_IDLE: Bring-up has no domain outside the cluster for idle gating);
  26 rounds under the warm cap; 30 IRQ_RAW ENERGY and 23 DVFS_STATUS comparisons.
- ``top_mix_random_bringup_s1`` failed, before the policy unit's fix, on the cluster finding of
  :doc:`testplan_cluster` (a scoreboard check at cycle 20,760; it passes with the fix); the
  energy model matched in every cycle and at all 320
  reads (790 windows, 3 floors reached, 2 rises).
- F7 (above), in a scratch copy with a plusarg-selected fault: seed 1 failed at the unit's cycle
  851 (DVFS 0 cap output 0, expected 1, and no RAISED event pulse), seed 2 at cycle 907 (cap 2,
  expected 3); the copy unchanged passed seed 2.
- No energy cover point was reached that the energy tests had not reached.


The saturation test (``energy_sat``, the bench deposit, the model's set-counter hook), with
Verilator 5.052 on the RTL of this line:

- ``top_energy_sat_bringup`` passed (4,881 cycles, 4 s; 9 s in the scratch copy's run) and
  ``top_energy_sat_phone`` passed (5,158 cycles, 68 s): 51 deposits, 50 saturations, 154 pairs
  (LO read before the saturation 33, in the cycle at 2^48 - 1 before the flag 1, after the
  flag 120, a LO read before the flag with its HI read after it 15), 348 energy reads compared at
  the unit and on APB, 15 budget decisions (one lowering, 14 at the floor) with no mismatch.
- With the bench's changes (the deposit block of ``tb_arp_pmu`` and the model's hook):
  ``energy_count_bringup``, ``energy_first_bringup``, ``energy_first_phone``,
  ``energy_random_bringup_s1``, ``top_wkup_carry_bringup`` and ``top_wkup_carry_phone`` passed;
  ``make lint`` and ``make elab`` passed.
- Planted faults F8 and F9 in a scratch copy outside the repository (one Bring-up build, the
  faulty line selected by ``+EN_F7`` (F8) or ``+EN_F8`` (F9); without either the copy passed
  ``top_energy_sat_bringup``): F8 failed (cycle 1,292 of the unit: the domain of weight 29 read
  0x00000039 where 0xffffffff was expected, its HI word 0 where 0x8000ffff was expected, from the
  model and the closed form alike) and F9 failed (cycle 1,300: HI word 0x0000ffff, expected
  0x8000ffff, the flag lost); on both the accumulator's own hold assertion fired too.
- Not run: the other energy tests on Phone, and the whole suite.

The Phone throttle mismatches of DVFS domains 1 to 3 (``energy_first_phone``: requested 5, cap 2
where the test expected 4; requested 15, cap 11 where it expected 14; ``energy_throttle_phone``
and ``energy_gov_phone`` alike), analysed on Phone with Verilator 5.052 on the RTL of this line:
the energy model reported no mismatch with the unit (cap output, event bits and every read in
every cycle), so the model and the RTL agree with each other and with the rule
``T' = max(floor, min(T, R) - 1)``; the caps named were the model's later decisions. Each test
waited for DVFS domain 0's decisions, read its registers, and only then started counting DVFS
domain 1's, and so on, while every throttle kept deciding on its own windows: DVFS domain 2 had
made three decisions and DVFS domain 3 four by the time their "first" decisions were checked
(15, 4, 3, 2 and 15, 14, 13, 12, 11). The per-DVFS-domain view of the model was checked against
the specification on Phone: group k's reset value is power domains 2k and 2k + 1 (the domains
whose clocks are in DVFS domain k), each throttle sums its own group's present weights (a domain
in two groups counts in both), and R is the requested index of DVFS domain k's controller in
cycle U + 3, from the same status port the unit reads. The tests now count and check every
domain's decisions from one mark (above). Results of this change's runs:

- Phone: ``energy_first_phone`` passed (42 s), ``energy_throttle_phone`` passed (259 s, 561 s
  before, its domains now waited for side by side), ``energy_gov_phone`` passed (210 s, 746 s
  before); ``energy_random_phone_s1`` failed on two scoreboard reports, not on the energy unit
  (a retention restore of PD6 and of PD2 with the domain's clocks in the Q-Channel's stopped
  state; the energy model matched every cycle and all 1,549 reads), listed in
  ``dv/known_failures.txt`` with that reason.
- Bring-up, the changed tests and the others: ``energy_count_bringup``,
  ``energy_throttle_bringup``, ``energy_first_bringup`` (4,512 cycles), ``energy_gov_bringup``,
  ``energy_random_bringup_s1`` and ``energy_random_reqtop_bringup_s2`` passed.
- Bring-up, in a scratch copy outside the repository with a plusarg-selected fault (the same
  build ran the tests unmutated): ``arp_energy_thr``'s lowering base taken as the cap alone
  (``cap_lo = cap_q``, the requested index ignored) made ``energy_first_bringup`` fail (cycle 951:
  DVFS 0 cap output 2, expected 1) and ``energy_gov_bringup`` fail (cycle 1,281, the same);
  ``energy_throttle_bringup`` passed with it, as it should (every domain at its top point, so the
  requested index never limits a lowering); unmutated, ``energy_first_bringup`` passed.

Earlier, at the commit that added the tests: Bring-up only, with Verilator 5.052. The Phone
top-level bench was not built: its build did not complete on the shared machine in the time
available, so none of the ``_phone`` tests had been run then.

- On a build of this line's test bench and RTL (the scratch copy above, run without any ``+EN_F``
  plusarg): ``energy_count_bringup`` passed (5,991 cycles, 542 energy reads compared at the unit
  and on APB, every class entered), ``energy_throttle_bringup`` passed (24 windows, decisions
  lowered 6, over at the floor 4, raised 4, hold 3, under counting 3, under at the top 4; two
  windows abandoned), ``energy_random_reqtop_bringup_s2`` passed (15,733 cycles, 642 reads, 377
  windows, every decision kind); ``top_reset_bringup``, ``top_random_bringup_s1`` and
  ``pdt_dvfs_updown_bringup`` passed.
- ``energy_first_bringup``, ``energy_gov_bringup`` and ``energy_random_bringup_s1`` fail, listed
  in ``dv/known_failures.txt``: the RTL lowers the cap to max(floor, T - 1), not to
  max(floor, min(T, R) - 1). First mismatch of ``energy_first_bringup``: cycle 556 after the
  unit's reset release (2,855 ns), DVFS 0 requesting point 2 with the throttle cap at 3, the
  first window's decision: cap output 2, expected 1. ``energy_gov_bringup``: cycle 1,291, the
  governor's requested index 2, cap output 2, expected 1. ``energy_random_bringup_s1``: cycle
  4,489, cap output 2, expected 1 (16 cycles, until the next decision). Every other comparison of
  these runs (740 reads of the random test among them) agreed with the model.
- Planted faults, each run failed: F1 ``energy_count`` (cycle 2,061: EN_CNT_LO of domain 0
  0x00051b41, expected 0x00051289); F2 ``energy_count`` (cycle 721: EN_CNT_LO of domain 1, and
  the unit's own issue-bound assertion) and ``energy_random_reqtop`` (cycle 666: EB_LAST_LO);
  F3 ``energy_count`` (cycle 2,838: EN_CNT_HI 0, expected 1); F4 ``energy_throttle`` (cycle
  1,745: a LOWERED event pulse where none was expected); F5 ``energy_throttle`` (cycle 721),
  ``energy_first`` (cycle 556) and ``energy_gov`` (cycle 1,291): the event pulse one cycle late;
  F6 ``energy_random`` (cycle 1,426: EB_LAST_LO 0x00006580, expected 0x000048f4) and
  ``energy_random_reqtop``; on ``energy_gov`` F6 is hidden behind the listed failure (the first
  100 messages are the cap mismatch), so that test's planted fault is F5.
- Not run: the ``_phone`` tests, ``pdt_therm_caps_phone``, the coverage check over the whole
  suite (``dv/cov_check.py``'s energy bins were checked on one test's data file: they are read
  and reported as holes while not hit).
