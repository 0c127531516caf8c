Test plan: mutants
==================

The mutation check asks whether the tests catch realistic faults: 30 one-line RTL faults on lines
drawn at random across the units, half in control logic and half in datapath or configuration,
each applied to a copy of the design and run against the test that must catch it. The faults are
deliberate test bugs: they live only in the table ``dv/mutants/mutants.tsv`` and in the copies
under ``build/mutants/``, never in the working files or behind a switch in the product.

Drawing the lines
-----------------

The candidate lines are the RTL statement lines under ``rtl/``: every line of a statement or a
condition, without comments, blank lines, declarations (signals, types, parameters,
localparams), port lists, instance connections, typedef bodies, assertion macros, preprocessor
lines, elaboration checks, lint sinks, process headers and lines of block structure only. At the
commit the table was drawn at there were 3130. The draw was made once, by the runner of that
time: ``--draw 120`` wrote them to ``build/mutants/candidates.txt``, wrote a fixed random source
(SHA-256 of ``arroyo-pmu mutants <i>`` for i = 0, 1, ...) and ran
``shuf -n 120 --random-source=build/mutants/draw.rnd build/mutants/candidates.txt``. The table's
header gives the commits and commands that repeat it (the RTL of the draw with the runner that
had the draw; the runner of today only runs the table). The drawn lines were taken in draw
order until 30 were usable, 15 of each class; a drawn line with no meaningful one-line fault, or
whose class was already full, is a skipped row with its reason (four rows; a removed row, below,
was replaced by the next usable line of the same draw).

Class: control is a state machine transition, a handshake signal, a condition or a flag that
decides one; datapath is a value, a register field, a read-back, a reset value of a
configuration register, a counter or a table entry.

The fault on each line is one realistic mistake: an inverted condition, an operator flip, a
dropped term, a wrong signal or index, a wrong constant or reset value, a missing register update.
The table keeps the old and new text of the line exactly.

Running
-------

``make mutants`` runs ``dv/mutants/run_mutants.py`` (``MUTANTS_ARGS=<ids>`` runs only those
mutants):

- it checks every row: a known status, a proof or reason where the status needs one, at most two
  waivers, a named test listed in a ``tests.txt``, and the row's old text in its file. The row
  applies on its line when that line reads the old text, else on the one line of the file that
  does (a note names the new line; RTL changes move lines, and the row's number is brought up to
  date). A row whose old text is on no line of the file, or on several lines none of which is
  the row's, is stale and fails the run;
- it runs every named test unmutated in the working tree with ``dv/run_tests.py``; each must pass
  (the mutants of a test that does not are not run, and the run fails). The test runner reuses
  the model that ``make test`` built: it re-verilates and recompiles only generated files whose
  contents changed, so after ``make test`` on the same tree nothing is recompiled;
- for each mutant it copies ``rtl/``, ``dv/``, ``lint/``, ``sw/`` and the named test's model
  folder (with its file times) to ``build/mutants/<id>/``, replaces the line there and runs
  ``python3 dv/run_tests.py <test>`` in the copy. The copy is re-verilated from the mutated RTL;
  make recompiles the generated files whose contents the fault changed (typically two or three
  of the model's C++ files) and relinks. Eight mutants run at a time; only the named test's
  bench is built;
- killed: the test fails by its own checks (an assertion, a checker or scoreboard error,
  ``TEST FAILED``, the cycle watchdog). A copy that does not build, a test that crashes without a
  check and the wall-clock time-out (an hour per mutant) are errors, never kills, and fail the
  run;
- a survivor fails the run unless its row is marked equivalent with a proof that passes, or
  waived with its reason (at most two waivers); a killed mutant recorded as equivalent or waived
  fails too (the table is then out of date).

The named test is in the smallest configuration that has the line: a unit bench where one covers
the line (sequencer, Q-Channel combiner, crossing cells), else Bring-up; no drawn line exists only
in Phone.

Equivalence proofs
------------------

A mutant whose fault cannot reach an output is proved equivalent, and the proof runs as part of
``make mutants`` (``dv/mutants/equiv/``):

- eqy, where the fault leaves every register's next-state function unchanged (M28): gold is the
  unit, gate the mutated copy, every partition proved by the SAT strategy. It fails on a
  non-equivalent variant of the same line (a hold default of ``'1``), checked by hand.
- A SymbiYosys miter, where the fault changes a register's reset value whose effect depends on
  which states are reachable from reset (M17): the unit and its mutated copy (module renamed
  ``<module>_mut`` by the runner) share every input, reset is assumed in the first cycle, every
  output is asserted equal in every later cycle, with the equality of every other register and
  of the changed register in the state that reads it as strengthening invariants, proved by
  k-induction (depth 4); cover statements show the regulator request and a FAULT are reached.
  It fails on a non-equivalent mutant of the same unit (M14), checked by hand. eqy was not used
  there: its partition of the changed register passed although the partition's two reset values
  differ, so its verdict on a reset-value change is not taken as a proof.

Results
-------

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

Not covered
-----------

- 30 lines out of 3130: the check samples the tests' strength, it does not measure it.
- Only the named test of each mutant counts; no other test is run on the mutants.
- Phone-only behaviour (more domains, slots, PLLs) is not sampled separately: no drawn line exists
  only in Phone.
- A row whose old text occurs on several lines of its file (six rows today: M03, M11, M14, M15,
  M22, M26) is found only on its own line number: when such a line moves, the row is stale until
  its line number is updated.
