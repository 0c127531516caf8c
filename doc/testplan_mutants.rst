Test plan: mutants
==================

The mutation check asks whether the tests catch realistic faults: 30 one-line RTL faults on lines
drawn at random across the units, half in control logic and half in datapath or configuration,
each applied to a copy of the design and run against the test that must catch it. The faults are
deliberate test bugs: they live only in the table ``dv/mutants/mutants.tsv`` and in the copies
under ``build/mutants/``, never in the working files or behind a switch in the product.

Drawing the lines
-----------------

The candidate lines are the RTL statement lines under ``rtl/``, listed by
``python3 dv/mutants/run_mutants.py --candidates``: every line of a statement or a condition,
without comments, blank lines, declarations (signals, types, parameters, localparams), port lists,
instance connections, typedef bodies, assertion macros, preprocessor lines, elaboration checks,
lint sinks, process headers and lines of block structure only. At the commit the table was drawn
at there were 3130. ``--draw 120`` writes them to ``build/mutants/candidates.txt``, writes a fixed
random source (SHA-256 of ``arroyo-pmu mutants <i>`` for i = 0, 1, ...) and runs
``shuf -n 120 --random-source=build/mutants/draw.rnd build/mutants/candidates.txt``; the command is
recorded in the table's header, so the draw can be repeated. The drawn lines were taken in draw
order until 30 were usable, 15 of each class; a drawn line with no meaningful one-line fault, or
whose class was already full, is a skipped row with its reason (two rows).

Class: control is a state machine transition, a handshake signal, a condition or a flag that
decides one; datapath is a value, a register field, a read-back, a reset value of a
configuration register, a counter or a table entry.

The fault on each line is one realistic mistake: an inverted condition, an operator flip, a
dropped term, a wrong signal or index, a wrong constant or reset value, a missing register update.
The table keeps the old and new text of the line exactly.

Running
-------

``make mutants`` runs ``dv/mutants/run_mutants.py``:

- it checks every row's old text is still on that line of the file (else the table is stale and
  the run fails, naming the line the text moved to);
- it copies ``rtl/``, ``dv/``, ``lint/`` and ``sw/`` to ``build/mutants/base/`` and runs every
  named test there unmutated; each must pass;
- for each mutant it copies the same folders to ``build/mutants/<id>/``, replaces the line and
  runs ``python3 dv/run_tests.py <test>`` in the copy (which builds into the copy's ``build/``),
  four mutants at a time;
- killed: the test fails by its own checks (an assertion, a checker or scoreboard error,
  ``TEST FAILED``, the cycle watchdog). A copy that does not build, a test that crashes without a
  check and the wall-clock time-out are errors, never kills, and fail the run;
- a survivor fails the run unless its row is marked equivalent with a proof that passes, or
  waived with its reason (at most two waivers);
- ``MUTANTS_ARGS=--all-tests`` also runs every other test of the named test's bench on each
  mutant and lists those that fail (used to choose the named test; not needed for the verdict).

The named test is in the smallest configuration that has the line: a unit bench where one covers
the line (sequencer, Q-Channel combiner, crossing cells), else Bring-up; no drawn line exists only
in Phone.

Equivalence proofs
------------------

A mutant whose fault cannot reach an output is proved equivalent with SymbiYosys: a miter
(``dv/mutants/equiv/``) instantiates the unit and its mutated copy (the runner renames the copy's
module to ``<module>_mut``) with the same inputs, assumes reset in the first cycle, and asserts in
every later cycle that every output is equal, with register equalities as strengthening
invariants, proved by k-induction; cover statements show the miter reaches the unit's main
handshakes. A partition-wise check (eqy) does not apply to these mutants: their difference is a
reset value whose effect depends on which states are reachable from reset, which a partition with
free register inputs cannot see. The proof's run is part of ``make mutants``.

Results
-------

See the table: each killed row names its test; the rows below needed more than the existing
tests.

=====  ==========================================  ============================================
Row    Fault                                       Resolution
=====  ==========================================  ============================================
M01    RW byte-lane merge without the lane mask    No test wrote an RW register with a partial
       (``arp_wmerge``)                            PSTRB. New test ``top_mut_strb_*``: partial
                                                   writes under every lane pattern to every RW
                                                   register without side effects, each read
                                                   back against the register model ("byte
                                                   enables honoured").
M17    Reset value of the DVFS regulator phase     Equivalent: the phase is loaded whenever the
                                                   controller enters the regulator state and is
                                                   read only there (``M17.sby``).
=====  ==========================================  ============================================

Not covered
-----------

- 30 lines out of 3130: the check samples the tests' strength, it does not measure it.
- Only the named test of each mutant counts; ``--all-tests`` shows which other tests of the same
  bench also catch it.
- Phone-only behaviour (more domains, slots, PLLs) is not sampled separately: no drawn line exists
  only in Phone.
- The table goes stale when a drawn line moves; the runner then fails and names the new line.
