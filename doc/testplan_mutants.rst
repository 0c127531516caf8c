Test plan: mutants
==================

The mutation check asks whether the tests catch realistic faults: one-line RTL faults on lines
drawn at random, half in control logic and half in datapath or configuration, each applied to a
copy of the design and run against the test that must catch it. There are two draws of 30: the
first over the whole RTL (release 1.0), the second over the units added since release 1.0
(release 2.0). The faults are deliberate test bugs: they live only in the table
``dv/mutants/mutants.tsv`` and in the copies under ``build/mutants/``, never in the working files
or behind a switch in the product. Each row of the table names one fault (the line, its old and
new text) and one test, the test that must fail on it.

Drawing the lines
-----------------

The candidate lines are RTL statement lines: every line of a statement or a condition, without
comments, blank lines, declarations (signals, types, parameters, localparams), port lists,
instance connections, typedef bodies, assertion macros, preprocessor lines, elaboration checks,
lint sinks, process headers and lines of block structure only. In draw order the lines were
taken until 30 were usable, 15 of each class; a drawn line with no meaningful one-line fault, or
whose class was already full, is a skipped row with its reason. The table's header gives the
commits and commands that repeat each draw.

First draw (rows M01 to M31, S01 to S04): over every file under ``rtl/``, 3130 candidate lines
at the commit of the draw. The draw was made once, by the runner of that time: ``--draw 120``
wrote them to ``build/mutants/candidates.txt``, wrote a fixed random source (SHA-256 of
``arroyo-pmu mutants <i>`` for i = 0, 1, ...) and ran
``shuf -n 120 --random-source=build/mutants/draw.rnd build/mutants/candidates.txt``. Four rows
are skipped; a removed row, below, was replaced by the next usable line of the same draw.
``python3 dv/mutants/draw_mutants.py --draw 1 -n 120``, run on the RTL of that commit
(b418abd), lists the same 3130 lines and draws, at each of the 35 draw numbers of the first
draw's rows, the row's old text.

Second draw (rows M32 to M61, S05 to S27), on commit 124a37b: over the units added since
release 1.0, the files listed in ``dv/mutants/draw_mutants.py`` (the security range
``arp_regs_sec``, the attribute check ``arp_reg_access``, the interrupt banks and lines
``arp_irq``, ``arp_avs`` and ``arp_avs_regs``, ``arp_dvfs_gov`` and its registers,
``arp_cluster`` and its registers, ``arp_energy`` with ``arp_energy_acc``, ``_thr``, ``_wupd``
and ``_regs``, ``arp_sys_state`` and ``arp_sys_regs``, ``arp_wkup_timer`` and
``arp_wkup_regs``, ``arp_dbg``, and the policy unit's system, cluster and debug holds in
``arp_pd_tgt``, whose two lines of release 1.0's own base target are left out): 1750 candidate
lines, by the first draw's rule (the script carries that rule unchanged).
``python3 dv/mutants/draw_mutants.py --draw 2 -n 90`` writes
``build/mutants/draw2/candidates.txt`` and the random source ``build/mutants/draw2/draw.rnd``
(SHA-256 of ``arroyo-pmu mutants draw 2 <i>``) and runs ``shuf -n 90`` with it. Draws 2.1 to
2.53 are in the table: 30 mutants and 23 skipped rows (16 whose half was full, seven with no
meaningful one-line fault: two reset branch conditions, two case headers, a generate loop
header, a generate condition and a signal read only by a checker's assertion).

Class: control is a state machine transition, a handshake signal, a condition or a flag that
decides one; datapath is a value, a register field, a read-back, a reset value of a
configuration register, a counter or a table entry.

The fault on each line is one realistic mistake: an inverted condition, an operator flip, a
dropped term, a wrong signal or index, a wrong constant or reset value, a missing register update.
The table keeps the old and new text of the line exactly.

Running
-------

``make mutants`` runs ``dv/mutants/run_mutants.py`` (``MUTANTS_ARGS=<ids>`` runs only those
mutants; ``--no-schema`` among them runs every mutant in a copy of its own):

- it checks every row: a known status, a proof or reason where the status needs one, at most two
  waivers, a named test listed in a ``tests.txt``, and the row's old text in its file. The row
  applies on its line when that line reads the old text, else on the one line of the file that
  does (a note names the new line; RTL changes move lines, and the row's number is brought up to
  date). A row whose old text is on no line of the file, or on several lines none of which is
  the row's, is stale and fails the run;
- it runs every named test unmutated in the working tree with ``dv/run_tests.py``; each must pass
  (the mutants of a test that does not are not counted, and the run fails). The test runner
  reuses the model that ``make test`` built: it re-verilates and recompiles only generated files
  whose contents changed, so after ``make test`` on the same tree nothing is recompiled. In the
  test command, where ``make test`` runs in the same make run, every named test already ran
  unmutated there: its verdict from that run is taken (make's ``ARP_TEST_RUN`` names the run;
  ``dv/run_tests.py`` records each verdict in ``build/test/results.txt``) and the test is not run
  a second time, so ``make mutants`` leaves the coverage data of ``make test`` alone and runs
  beside ``make coverage``;
- mutant schema (the method of mcy): the mutants whose named tests share a bench are built into
  one copy, ``build/mutants/schema_<bench>/`` (``rtl/``, ``dv/``, ``lint/``, ``sw/`` and the
  bench's model folder with its file times). In the copy each mutated line holds its old and its
  new text, the new selected when the module's selector equals the row's number (``M38``: 38);
  the selector is a variable of the module, set at time 0 from the plusarg ``+ARP_MUT=<n>`` and 0
  without it. The line's form decides the rewrite: a condition of an ``if`` line is
  ``(sel == n) ? (new) : (old)``, an ``assign`` takes the selection on its right-hand side (a
  line continued after ``&&`` or ``||`` on its left operand), a one-line statement is
  ``if (sel == n) begin new end else begin old end``, and otherwise the innermost parenthesized
  group that holds every changed character is selected. One ``dv/run_tests.py`` run in the copy
  builds the bench once and runs each named test with no fault selected (each must pass, else
  the mutants on it are not counted and the run fails) and each mutant's test with its plusarg
  (listed in the copy's ``dv/mutants/schema/tests.txt``, named ``<test>__<id>``). The copy is
  the design when no fault is selected; it is never the product;
- a row whose line has no schema form (a package line, whose functions give elaboration
  constants, a line inside a function, or a line no rewrite above fits: today M01, M19 and M29)
  runs in a copy of its own, ``build/mutants/<id>/``, with the line replaced; make recompiles the
  generated files whose contents the fault changed;
- the copies run in parallel: as many workers as half the CPUs the process may run on
  (``os.sched_getaffinity``, at least two), each schema copy's test run with ``ARP_JOBS`` half
  those CPUs, each own copy's with one;
- killed: the test fails by its own checks (an assertion, a checker or scoreboard error,
  ``TEST FAILED``, the cycle watchdog). A copy that does not build, a test that crashes without a
  check and the wall-clock time-out (15 minutes a test, an hour for a mutant's own copy, two
  hours for a schema copy) are errors, never kills, and fail the run;
- a survivor fails the run unless its row is marked equivalent with a proof that passes, or
  waived with its reason (at most two waivers); a killed mutant recorded as equivalent or waived
  fails too (the table is then out of date).

The named test is in the smallest configuration that has the line: a unit bench where one covers
the line (sequencer, Q-Channel combiner, crossing cells, the system state controller), else
Bring-up; no drawn line exists only in Phone.

Equivalence proofs
------------------

A mutant whose fault cannot reach an output is proved equivalent, and the proof runs as part of
``make mutants`` (``dv/mutants/equiv/``), on the mutated file alone (written to
``build/mutants/<id>/equiv/``):

- eqy, where the fault leaves every register's next-state function unchanged (M28): gold is the
  unit, gate the mutated copy, every partition proved by the SAT strategy. It fails on a
  non-equivalent variant of the same line (a hold default of ``'1``), checked by hand.
- A SymbiYosys miter, where the fault changes a register's reset value or next-state function
  and its effect depends on which states are reachable from reset: the unit and its mutated copy
  (module renamed ``<module>_mut`` by the runner) share every input, reset is assumed in the
  first cycle, every output is asserted equal in every later cycle, with the equality of every
  other register and the condition under which the changed register agrees (or is not read) as
  strengthening invariants, proved by k-induction; cover statements show that the miter reaches
  the behaviour around the fault. eqy was not used there: its partition of a changed register
  passed although the partition's two reset values differ, so its verdict on such a change is
  not taken as a proof.

  ========  ===================  ==========================================================
  Row       Miter                Invariant beyond the equal registers
  ========  ===================  ==========================================================
  M17       ``arp_dvfs``         the regulator phase in the regulator state (depth 4, yices)
  M46       ``arp_energy_thr``   in the gold unit, the exponent's first stage equals the
                                 exponent register in the cycle after a window's last (depth
                                 4, bitwuzla)
  M49       ``arp_cluster``      the previous-cycle error flag from the second cycle after a
                                 reset; the causes zero in the first (depth 4, yices)
  M57       ``arp_sys_state``    the hold flag whenever the controller is not idle; the row
                                 indices in range and the state one of the five (depth 4,
                                 yices)
  M61       ``arp_energy_thr``   the window accumulator from the first window restart after
                                 the last disabled cycle (a register of the miter tracks
                                 it), no window end before it (depth 4, bitwuzla)
  ========  ===================  ==========================================================

  M57's miter assumes the sleep row and every row's wake row below NUM_SYS_ROW, as the register
  file keeps them (a row field written at or above NUM_SYS_ROW keeps its old value): an index out
  of range would read an undefined row, free in each instance. The miters have the Bring-up
  configuration's parameters. Each proof was run by hand on a non-equivalent fault of its unit
  and did not pass: M57's on M47 and M58, M49's on M40 and M60, M46's on M61 and on
  ``if (last) w2_q <= w1_q;``, M61's on ``end else if (!en) begin``. M46 and M61 take
  bitwuzla: yices had not finished their induction step after five minutes.

Results
-------

First draw
~~~~~~~~~~

``make mutants`` at the commit of the draw (24 killed, 6 survived, 40 minutes on the shared
8-core machine, four mutants at a time; the unmutated run of every named test passed). The
survivors were then resolved and run again alone:

=====  ==========================================  ============================================
Row    Fault                                       Resolution
=====  ==========================================  ============================================
M01    RW byte-lane merge without the lane mask    No test wrote an RW register with a partial
       (``arp_wmerge``)                            PSTRB. New test ``top_mut_strb_*``: every RW
                                                   register without side effects read (reset
                                                   value), then written under every lane
                                                   pattern, each read back against the
                                                   register model ("byte enables honoured").
M12    DEVCH_TIMEOUT reset value all ones          The reset test predates the register; killed
                                                   by ``top_mut_strb_bringup``'s first read.
M13    TH_STATUS "started by TH_TRIG" shows the    The named emergency test starts by a
       timeout flag                                critical sensor, where both flags are 0;
                                                   killed by ``pdt_emerg_vraise_bringup``
                                                   (started by TH_TRIG).
M17    Reset value of the DVFS regulator phase     Equivalent (SymbiYosys miter): the phase is
                                                   loaded whenever the controller enters the
                                                   regulator state and is read only there.
M18    TH_STATUS "tripped by timeout" shows the    As M13: killed by
       TH_TRIG flag                                ``pdt_emerg_vraise_bringup``.
M23    Averaging count not restarted on a change   The averaging test changes k only with an
       of k                                        empty accumulation. New test
                                                   ``top_mut_avgk_*``: k changed with samples
                                                   held (3 to 1, 1 to 0), TS_STATUS against
                                                   the thermal reference model (both
                                                   configurations pass in the last full
                                                   ``make test``).
M28    Reset hold count default '0 instead of      Equivalent (eqy): the default applies only
       hold_q                                      with no cause and a zero count.
=====  ==========================================  ============================================

``make mutants`` with the runner described above, on the RTL of the main line after the fault
clear interrupts: every named test passed unmutated, 30 mutants run, 28 killed by their named
tests, 2 survived with their proofs passing (M17 SymbiYosys prove and cover PASS, M28 eqy PASS),
none waived, no error, in 819 s (14 minutes) on the 8-core machine while a layout run and other
builds shared it (load average 16 to 18). Most mutants recompiled two or three of the model's C++
files (9 to 150 s each); four (M01, M04, M27, M30) change the model's variable set, so its header
and every file recompile (about 570 s each under that load).

Row M27 was removed after that run: the register block's unit ranges became an array, and the
drawn statement (``assign pll_req_o = sub_req[RANGE_PLL];``) left ``rtl/regs/arp_regs.sv``; each
range's request is now one element of a loop over every range, so the one-line fault has no
equivalent. The draw went on in order for the datapath half: draws 33 and 34 are control lines
(skipped rows S03 and S04, that half being full) and draw 35, ``assign cap_o = cap_q;`` in the
thermal manager, is M31 (the caps output tied to its reset value), named test
``pdt_therm_caps_bringup``. ``make mutants`` on M31 alone (``MUTANTS_ARGS=M31``), on the main
line with the energy unit: the named test passed unmutated and killed the mutant (the DVFS
reference model's check: a cap that should start a step down started none).

The test command's run from a fresh clone (``.ci/run``) on commit f7e3b77, with ``make synth``
of Phone sharing the machine: every named test passed unmutated; 30 mutants run in 781 s (13
minutes), 28 killed (M31 included), M28 survived with its eqy proof passing, and M17 an error:
its SymbiYosys miter did not yet connect the DVFS controller's new AVS request input, so the two
instances saw different inputs and the prove task failed in its base case (the cover task
passed). The miter was brought up to date after that run. The four mutants that change the
model's variable set (M01, M04, M30, M31) each rebuilt the whole Bring-up model (543 to 690 s)
and set the length of the run; the others took 8 to 167 s each.

Kills by a design assertion (M05, M10, M15, M21) count: the design's assertions run in every test
(``--assert``) and are part of its checks; each of these tests also has checks of its own.

Second draw
~~~~~~~~~~~

Each of the 30 was first run on a screening copy of the schema (every Bring-up mutant in one
model, tests run with each selected, outside the table's runner) against a test that exercises
its unit, then the survivors against every test of their unit on Bring-up (and the unit bench's
tests for the system state controller): 17 killed at once, and of the 13 survivors 4 were
killed by other existing tests, 4 are equivalent and 5 needed new tests (M38, M42 with M44, M50
and M56: four new tests). The resolutions:

=====  ==========================================  ============================================
Row    Fault                                       Resolution
=====  ==========================================  ============================================
M36    The cluster's next-cycle attribute ignores  Killed by ``top_sec_irq_bringup`` (the
       a CL_CTRL write of its domain               cluster register file's assertion
                                                   ``a_ns_next``).
M38    Reset value of every effective AVS code     Every test writes the OPP_i table before
       without its step                            its first DVFS request, which reloads the
                                                   codes. New test ``top_mut2_opprst_*``:
                                                   every point requested at its reset values,
                                                   the regulator codes against the DVFS
                                                   reference model.
M39    The cluster hold's drop after a deny never  Killed by ``top_cluster_idle_bringup`` (a
       set                                         denied entry retried at once).
M40    The configuration error's event in every    Killed by ``top_cluster_restart_bringup``
       cycle of the error                          (the unit's checker ``a_err_evt_judged``).
M42    SEC_PLL_NS merged over the DVFS attributes  No test wrote an attribute register with a
                                                   partial PSTRB. New test
                                                   ``top_mut2_strb_*``: the attribute
                                                   registers and every system table row under
                                                   every lane pattern, each read back against
                                                   the register model.
M44    The system table's rows read as zero        No test read back a written row: killed by
                                                   ``top_mut2_strb_bringup``.
M46    The window exponent skips a pipeline stage  Equivalent (miter, above).
M47    A partial entry never reported              The unit bench's partial-entry test passes
                                                   on it: killed by ``sys_rand_pd3_s1``.
M49    Reset value 1 of the error's previous-      Equivalent (miter).
       cycle flag
M50    The round's point index loaded when no      Differs only when the DVFS target changes
       round starts                                in the cycle after the round's last capture
                                                   (the decision's first cycle). New test
                                                   ``top_mut2_avsent_*``: a DVFS request at
                                                   each of 64 delays into a round, then
                                                   requests aimed at that cycle and one cycle
                                                   either side (from the time the monitor
                                                   models took the round's request and the
                                                   distance the attempt before measured: the
                                                   capture's cycle differs from round to round
                                                   and the write's latency with the register
                                                   block's timing), AVS_STATUS against the AVS
                                                   reference model.
M56    A zero AVS timeout times out at once        Every test programs a non-zero timeout.
                                                   New test ``top_mut2_avstmo_*``: timeout 0
                                                   with a monitor answering 600 cycles late.
M57    A release command keeps the hold flag       Equivalent (miter).
M61    The window accumulator runs while the       Equivalent (miter).
       throttle is disabled
=====  ==========================================  ============================================

``make mutants`` with the schema runner on the 60 rows (the first draw's 30 and this draw's 30),
run as ``time taskset -c 0-2 make mutants`` (3 CPUs for the process, so half of them, at least
two, are its workers; each schema copy's tests on 2 slots) on the shared 8-core machine, twice:

- on the tree of commit f08e577, with the second draw's tests as first written: 59
  counted, 53 killed by their named tests, 6 survived with their proofs passing (M17, M28, M46,
  M49, M57 and M61), no error, in 1220 s. The row M50 was not counted: its new test failed
  unmutated, in the working tree and in the schema copy with no fault selected (it read the AVS
  registers during back-to-back rounds; the test was changed to a longer period). 574 s of the
  run were the unmutated run, which first built the named tests' five benches (absent from this
  worktree; after ``make test`` it rebuilds nothing); the Bring-up schema copy took 612 s (its
  one build 446 s, then 77 test runs: its 30 named tests with no fault selected and 47 mutants),
  the four unit-bench schema copies 8 to 29 s, M01, M19 and M29 in their own copies 231, 192 and
  24 s beside it;
- on commit c4b15bb: every named test passed unmutated in the working tree and with no fault
  selected in each schema copy; 60 run, 54 killed (M50 by ``top_mut2_avsent_bringup`` at its
  attempt 37, the AVS_STATUS entry against the model), 6 survived with their proofs passing,
  none waived, no error: the run passed, in 1974 s. The four Phone tests of this draw were built
  and run in the same worktree beside it (a Phone build of 1406 s), with the machine's load
  average at 22 to 28: the Bring-up schema copy's one build took 1581 s of the run, M01's and
  M19's own copies 585 and 808 s, the unmutated run 146 s.

With the register block's read hold (its microarchitecture, "Read hold"), M50 survived
``top_mut2_avsent_bringup``: no attempt of the sweep changed the DVFS target in the cycle after
the round's last capture. The capture comes 1 or 2 cycles after the acknowledge at the pin, at
the phase of the monitor models' clocks that the round meets, and which phase an attempt meets
depends on how long the attempts before it took, their reads among them; so the distances of a
sweep with one attempt per delay step over that cycle. The test then aims twelve attempts at
that cycle and one cycle either side, from the time the monitor models took the round's request
and the distance the attempt before measured, and fails when no attempt reaches the cycle.
``run_mutants.py M50`` on that tree: the test passed unmutated and with no fault selected, M50
killed at attempt 64 (the first aimed one: the AVS_STATUS entry against the model); unmutated,
the calibration was the same in all 64 attempts of the sweep and every aimed attempt landed at
its offset, four of them in the cycle after the last capture. The re-aimed test was not run on
Phone.

Before the schema, the first draw's 30 took 857 s on the 8-core machine (each mutant in its own
copy, eight at a time, four of them a full Bring-up rebuild). With the schema each bench is
built once for all its mutants, and only the rows with no schema form (M01, M19, M29) rebuild a
model of their own; the run's length is about one Bring-up build plus its tests. The figure on
8 CPUs with the schema was not measured.

The new tests pass on both configurations, run by ``dv/run_tests.py`` (Bring-up: 3 to 20 s;
Phone: ``top_mut2_strb_phone`` 155 s, ``top_mut2_avstmo_phone`` 140 s,
``top_mut2_opprst_phone`` 155 s, ``top_mut2_avsent_phone`` 720 s, on the loaded machine). The
suite lists every one but ``top_mut2_avsent_phone``: M50's line is killed by the Bring-up run,
and the Phone run, passed once by hand, would cost the test command twelve minutes.

Kills by a design assertion (first draw M05, M10, M15, M21, and M22 in the schema runs; second
draw M36, M40, M41, M58, M59) count: the design's assertions run in every test (``--assert``)
and are part of its checks; each of these tests also has checks of its own.

Not covered
-----------

- 60 lines out of 3130 and 1750: the check samples the tests' strength, it does not measure it.
- Only the named test of each mutant counts; no other test is run on the mutants in
  ``make mutants`` (the second draw's screening ran others once, by hand).
- Phone-only behaviour (more domains, slots, PLLs, monitors, clusters) is not sampled
  separately: no drawn line exists only in Phone.
- A row whose old text occurs on several lines of its file (six rows of the first draw: M03,
  M11, M14, M15, M22, M26) is found only on its own line number: when such a line moves, the row
  is stale until its line number is updated.
- A schema copy runs the design with an added selector per mutated module; a fault that only
  shows with the selector's evaluation order or in its absence would differ from the plain
  mutant. Each row's plain mutant is still what ``--no-schema`` runs.
