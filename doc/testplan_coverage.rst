Test plan: code coverage and cover points
=========================================

``make coverage`` measures the line and branch coverage of the RTL over the passing tests of
``make test`` and checks the cover points that the test plans list as covered. The requirements'
target: 90 % of the RTL's lines and branches, every exclusion with a reason, and the test plan's
cover points.

How the data are collected
--------------------------

- ``dv/run_tests.py`` builds every bench (unit benches and the Bring-up top level) with
  Verilator's ``--coverage-line`` in addition to the project's simulation flags, and a control
  file (``dv/coverage/coverage.vlt``) keeps the points out of the testbench; the top-level benches
  also carry ``--coverage-user`` (covergroups). The Phone top-level build is not instrumented for
  lines and branches: it elaborates the same RTL as Bring-up at a larger size and is by far the
  largest build. There is no second build or run for coverage: ``make coverage`` depends on
  ``make test`` and reads the data files of that run, so one make invocation runs the suite once.
- Every test writes ``build/test/cov/<build>/<test>.dat``; the file of a failed test is removed
  (a known failure's data do not count), and a full run starts from an empty folder.
- ``make coverage`` fails when a test of ``dv/**/tests.txt`` that is not a listed known failure
  left no data file, when the tool fails, and when a line of its output is not understood: a
  figure that cannot be computed is a failure, never a smaller figure.

How lines and branches are counted
----------------------------------

Verilator's ``--coverage-line`` places two kinds of points, which its ``verilator_coverage``
tool reports apart:

- line points (type ``line``): one per statement block: the body of an ``always`` process, each
  ``case`` item (``default`` included), each ``else if`` arm;
- branch points (type ``branch``): one per arm of each ``if``: the ``if`` arm and the ``else``
  arm, including an ``else`` that is not written.

A point counts once per source position: ``dv/coverage/cov_report.py`` keeps the points of files
under ``rtl/`` (not ``dv/``), drops their instance path and lets ``verilator_coverage --write``
merge them, also over the parameter sets of a module, so a point is hit when any instance of it
was hit in any build: the Bring-up top-level bench and the unit benches. The figures are those of
``verilator_coverage --report summary`` on the merged data, per unit (``rtl/<unit>/``) and in
total. ``build/coverage/annotate`` holds the sources annotated by ``verilator_coverage
--annotate`` (uncovered lines marked) and ``build/coverage/holes.txt`` the list of uncovered
points.

Code that no instrumented build elaborates (a generate branch that neither Bring-up nor any unit
bench selects) has no points and is not counted at all; the figures are therefore those of the logic
that the shipped configurations and the benches build. Toggle, expression and FSM coverage are
not measured.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists the points that cannot be reached in any shipped
configuration or by construction, one entry per point with its reason. Reachable logic is never
excluded. The report fails on an entry whose point was hit (it is reachable), on an entry that
matches no point, and on an entry whose source text is no longer on its line.

Cover points of the test plans
------------------------------

``dv/cov_check.py`` (run by ``make test``, so also by ``make coverage``) reads the covergroup
bins of the merged top-level data and the ``COVERAGE`` lines that every passing top-level test
prints, and fails naming every point that was never hit:

- per configuration: every mode pair (twelve per domain) on every domain, and a deny at every
  chain position (each device slot and a bridge slot) in both distributor modes (the test plan's
  coverage check);
- over both configurations: each of the requirements' six corner cases (a wake in the cycle
  QACCEPTn falls, a deny after other devices accepted, parent OFF and child ON requests together,
  a critical thermal trip during a voltage raise, a PLL lock loss during a clock mux switch,
  dependency reprogramming with transitions in flight); dependency rows with 0, 1, 2 and 3 or more
  parents; every inrush contention level (no charging weight, up to 25, 50, 75 and 100 % of the
  budget);
- over both configurations, from the ``COVERAGE`` lines: a deny after partial acceptance in each
  distributor mode, dependency chains of depth 1, 2, 3 and 4 or more, a dependency row refused as
  a self dependency (the row names its own domain) and one refused as a cycle (another parent of
  the row has the domain as an ancestor), each its own point; the environment classifies a refused
  row from the row written, so a row that does both counts for both.
- a mode pair to ON counts only when it happened: a record from below ON that closes at ON in a
  domain with idle auto-gated clocks may also be a pair through ON denied in its down half (the
  pins do not show that deny); it is counted once the reference model's states all take it as a
  pair to ON (a status read or a later record decides), never when they take it as a denied pair,
  and not at all when the domain's next record closes with it undecided (each test's
  ``COVERAGE`` line gives the number left undecided).

Exclusions in the list
----------------------

- The bodies of five constant functions (``f_pd_mask`` and ``f_dvfs_mask`` of the clock
  controller, ``f_pd_mask`` of the reset controller, ``brg_mask_of`` of the top level and
  ``f_bridge_pd`` of the Bring-up wrapper; the Phone wrapper's copy has no points, as its build is
  not instrumented): each is called only to set a ``localparam``, so it runs
  during elaboration and never in simulation.
- The ``default`` arm of the state case of the device channel controller, of the switch
  sequencer's phase case and of the APB slave's state case: each enum names every encoding of its
  width and each value has its own item, so no value of the register reaches the default.

Results
-------

``make coverage`` in the test command's run of commit f3aaf0e (``.ci/run``): the data files of
the 561 passing tests (unit benches, formal benches and the Bring-up top level; the Phone
top-level build is not instrumented), per unit:

=========  ======================  ======================
Unit       Lines (hit / points)    Branches (hit / points)
=========  ======================  ======================
clk        113 / 113 (100.0 %)     147 / 150 (98.0 %)
clkmon     40 / 40 (100.0 %)       35 / 36 (97.2 %)
cluster    56 / 57 (98.2 %)        44 / 46 (95.7 %)
common     37 / 37 (100.0 %)       46 / 46 (100.0 %)
dbg        12 / 12 (100.0 %)       6 / 6 (100.0 %)
dep        23 / 23 (100.0 %)       14 / 14 (100.0 %)
devch      40 / 40 (100.0 %)       78 / 78 (100.0 %)
dvfs       196 / 200 (98.0 %)      248 / 254 (97.6 %)
energy     100 / 104 (96.2 %)      108 / 112 (96.4 %)
inrush     65 / 65 (100.0 %)       60 / 60 (100.0 %)
pll        68 / 69 (98.6 %)        70 / 74 (94.6 %)
policy     67 / 67 (100.0 %)       95 / 96 (99.0 %)
qch        10 / 10 (100.0 %)       26 / 26 (100.0 %)
regs       201 / 201 (100.0 %)     232 / 234 (99.1 %)
rst        17 / 17 (100.0 %)       12 / 12 (100.0 %)
seq        102 / 103 (99.0 %)      197 / 198 (99.5 %)
stats      74 / 75 (98.7 %)        88 / 90 (97.8 %)
sys        67 / 68 (98.5 %)        65 / 66 (98.5 %)
thermal    100 / 103 (97.1 %)      73 / 76 (96.1 %)
top        13 / 13 (100.0 %)       3 / 4 (75.0 %)
trace      82 / 82 (100.0 %)       77 / 78 (98.7 %)
wkup       37 / 37 (100.0 %)       34 / 34 (100.0 %)
total      1520 / 1536 (99.0 %)    1758 / 1790 (98.2 %)
=========  ======================  ======================

Excluded: 16 points in the list's 8 entries. The cover points of the test plans passed
``dv/cov_check.py`` in the same run on both configurations (every mode pair and deny position,
the six corner cases, dependency rows with 0 to 3 or more parents, every inrush level, every
trace record type).

Holes left
----------

The run above left 48 points uncovered (``build/coverage/holes.txt``); they have not been
analysed one by one for this revision. The list below was written from an earlier revision's
holes; each item names reachable logic that no test provoked then:

- saturation of a counter held at its maximum: the clock channel's idle counter and its
  source-switch wait counter, the device channel's handshake timeout counter, the sequencer's
  acknowledge timeout counter, the DVFS controller's settle counter, the thermal sampler's period
  and wait counters and the emergency sequence's step counter (each needs a wait of 2^width
  cycles with the timeout or check off);
- timeouts in states no test times out: the DVFS regulator acknowledge timeout while waiting for
  the acknowledge low and in the recovery after a fault clear, the emergency timeout during the
  DVFS step;
- corner combinations: a PLL loss-count clear in the cycle of a loss, a PLL minimum off time of
  zero, a DVFS request for the PLL setting in use, a DVFS step whose target voltage code is the one
  applied, an emergency retry interval of zero, an APB command push while the command FIFO is full
  in the push state, the end of an up sequence at isolation off with the clocks already running
  outside a pair through ON, a device slot started while its kind is absent;
- partial byte strobes on PLL_CTRL (byte 0 or byte 1 alone);
- the write case default of the thermal register file for TS_STATUS (a read-only register: the
  APB slave refuses the write, so it is reachable only if that decode changes; not excluded, as
  the exclusion rule asks for unreachability in the unit itself or by a construction this list
  can state without reading another unit);
- the threshold comparisons of the thermal filter's flag function at one of its call sites
  (Verilator places a function's points once per call).

Cost
----

Same sources, Bring-up top-level build with and without line coverage: 10.5 MB and 14.2 MB of
generated C++ (+35 %); the Phone build would grow from about 67 MB to 83 MB (+25 %). Simulation
time (process CPU, best of two runs): ``pdt_therm_avg_bringup`` 1.03 x, ``pdt_therm_levels_bringup``
1.08 x, ``pdt_random_bringup`` 1.04 x, ``top_deny_bringup`` 1.09 x, ``top_rststage_pd_bringup``
1.24 x; unit benches 1.07 x to 1.45 x on runs of under a second. Build times on the shared machine
were not comparable and are not given.
