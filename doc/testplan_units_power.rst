Test plan: power-control unit benches
=====================================

Unit benches for the four hardest power-control units: the switch sequencer (``arp_pd_seq``),
the inrush arbiter (``arp_inrush_arb``), the dependency matrix (``arp_dep_matrix``) and the
Q-Channel combiner (``arp_qch_combiner``). Each bench is written from the specification
(:doc:`sequences`, :doc:`units_power`, :doc:`architecture`, :doc:`integration`) and from the
unit's port list in ``arp_pmu_top``; none uses the design's internals or the design's constant
tables as expected values. The sequencer's expected step lists are typed from the paper "Low
Power Design Using Arm Low Power IP Components", Section 6.2, Tables 1 to 3, and from the
specification's step table; ``arp_pkg`` is used only for types, encodings and widths.

Common structure
----------------

- One interface per unit with a clocking block (inputs sampled one step before the rising edge,
  outputs driven 1 ns after it); plain SystemVerilog classes, one per file, in one package per
  bench; a parameterized bench module and one thin top per configuration.
- Every test has a cycle watchdog (``$fatal`` with a message when it expires) and fixed seeds;
  several seeds are separate lines of the bench's ``tests.txt``. A failed check reports with
  ``$error`` (the simulation stops with a nonzero exit status); a test passes with exit status 0
  and a ``TEST PASSED`` line.
- Every test ends with checks on its own statistics (for example: writes refused, aged grants,
  deny fan-outs, timeouts at each kind of wait), so that a test whose stimulus stopped reaching
  the interesting cases fails instead of passing vacuously.
- ``+trace`` prints a per-cycle trace (diagnosis only).

Run with the project's Verilator command (``--binary --timing --assert``, x-assign and x-initial
unique, ``+verilator+rand+reset+2``), one build per top and file list.

Switch sequencer (dv/unit/seq)
------------------------------

Configurations: 4 logic / 2 RAM segments (``tb_seq_4x2``, Phone) and 2 / 1 (``tb_seq_2x1``,
Bring-up). ``+prescale=<n>`` sets the delay tick prescale.

Environment:

- Reference model (``seq_ref_model``): for a request from mode A to mode B, the ordered list of
  expected event groups. Step lists: Table 3 for the pairs it lists, the specification's direct
  lists for FULL_RET to MEM_RET, FULL_RET to OFF and MEM_RET to OFF, and the three pairs through
  ON as the full up sequence followed by the full down sequence. Controls after each step: Tables
  1 and 2. The model derives the kind of each step (power switch on, off, retention only) from
  the controls before and after it, and checks that the controls after the last step equal the
  specification's mode table. Events: clock requests (STOP, OPEN, RUN), isolation, save and
  restore strobes, reset request, each change of the four controls with its value, segment
  enables (one event per rising enable, one event for a chain's enables falling together), arbiter
  request (with its RAM bit), release pulse, acknowledge (result and mode), fault rise (code and
  step) and fall.
- Monitor (``seq_monitor``): turns every output change into events and records the responders'
  side (grant, segment acknowledge pins, clock state and deny, reset acknowledge, delay tick)
  in a history.
- Scoreboard (``seq_scoreboard``): compares the events with the expected groups cycle by cycle.
  Per expected event it checks: the value; group order (a group starts in a later cycle than the
  previous group's last event unless the model allows the same cycle); same-cycle groups; the
  minimum delay (at least the programmed number of delay ticks observed between the previous
  group and the event; one cycle of tolerance at the start); the wait the event depends on
  (grant pulse in the previous cycle, segment acknowledge high or chain acknowledges low for two
  cycles before the event, clock state reached and no deny, reset acknowledge level); and an
  upper bound on the latency (from the later of the previous group and the wait becoming true:
  the delay plus 4 cycles, 6 for synchronized acknowledges).
- Responders: switch segment models (acknowledge follows enable after a random charge or
  discharge time, can be withheld); an arbiter responder (random grant latency, at least one
  cycle); a clock controller responder (state match, random latency, can deny a RUN to STOP
  request, can withhold a state); a reset controller responder (four-phase, random latency, can
  withhold a level); the delay tick (a pulse every prescale + 1 cycles). Each responder checks the
  sequencer's side of its protocol: enables change only when the acknowledge equals them; the
  arbiter request is a level until the grant, falls in the cycle after it, is not withdrawn, and
  at most one grant is held, released by exactly one rel pulse; the RAM bit is stable while
  requesting; clock states are requested only after the previous one was reached (or denied) and
  only along STOP, OPEN, RUN, STOP; rst_req changes only after its acknowledge.
- Driver: four-phase requests (the acknowledge must stay high until the request falls, then
  fall) and fault-clear pulses.

Checks common to every sequencer test (specification statements covered):

- Step lists and control values of every pair (step table; Tables 1 to 3); same-mode requests
  complete at once with DONE and nothing else.
- Ordering going down: clocks STOP, wait for the state, isolation on, STEP_ISO delay, FULL_RET
  only the save strobe for the STEP_SAVE delay, reset request and its acknowledge, then the steps
  ("Ordering around the steps", going down).
- Ordering going up: steps with their delays, clocks OPEN and wait, FULL_RET only the restore
  strobe for the STEP_RESTORE delay, reset release and its acknowledge, then clock RUN in
  parallel with the STEP_ISO delay and isolation off, acknowledge when both are done (going up).
- Lower pairs run only their switch steps (isolation, reset and clocks unchanged).
- Power switch on: the retention control unchanged, arbiter request, segment enable in the cycle
  after the grant pulse together with the first segment's pwrn fall, release in the cycle the
  synchronized acknowledge is seen together with the next segment's request, segments in index
  order one at a time ("Kinds of step"; sequencer port behaviour in :doc:`units_power`).
- Power switch off: every enable of the chain falls in one cycle with pwrn, no grant, then the
  wait for every acknowledge low.
- Each step's delay of ``dly_i[step]`` ticks at the test's prescale; a delay of zero adds no
  cycle, so a group after a zero delay may start in the cycle of the previous event.
- The acknowledge only after every step and delay; ``rsp.mode`` holds the old mode until the
  acknowledge and the new one after it (a pair through ON may show ON while it passes through
  it).
- Reset state after ``aon_rst_ni`` (and after a reset from ON): every control high, enables low,
  isolation on, save and restore low, reset requested, clocks STOP, no arbiter request,
  acknowledge and fault low, mode OFF.

Tests:

- ``seq_pairs_*``: every ordered mode pair (an Euler walk over the 12) and a same-mode request in
  each mode, twice with new random delays; fails if a pair was not run.
- ``seq_rand_*``: 120 random requests over all pairs, random delays, zero-latency and random
  responders, a reset from ON in the middle.
- ``seq_deny_*``: random requests; from ON to a lower mode the clock controller denies the stop
  half of the time: the sequencer requests RUN back, waits for it (deny cleared), completes with
  DENIED, and nothing else changes (no isolation, reset or switch event).
- ``seq_timeout_*``: half of 60 requests have one wait withheld, chosen at random among segment
  acknowledge high, chain acknowledges low, clock state and reset acknowledge, at a timeout of 40
  to 120 cycles: FAULT with the fault code and step (the step, or STEP_ISO for clock and reset
  waits), raised between timeout - 1 and timeout + 6 cycles after the wait started; the
  acknowledge with result FAULT; isolation turned on if it was off; a held weight released; no
  output change while in FAULT; after the fault-clear pulse: OFF values within 6 cycles, no grant
  request, and the fault falls only after every segment acknowledge is low, with mode OFF. Fails
  unless every kind of wait was timed out at least once.
- ``seq_grantwait_*``: grant latency of 20 to 100 cycles with a 30-cycle acknowledge timeout: a
  grant wait is not an acknowledge wait, so no FAULT may occur.
- ``seq_reset_*``: 30 requests each cut by a reset at a random point (during waits, grants,
  delays and strobes) or just after completing, from every mode: the reset state after each
  reset, then a normal request to ON; a weight held across the reset counts as dropped by it.
  Fails unless at least 10 resets hit a running sequence.
- ``seq_notimeout_*``: ``ack_timeout_i`` = 0 (off): 16 requests, each with one wait withheld for
  400 to 600 cycles: no FAULT, result DONE once released (the acknowledge timeout is off at
  zero). Fails unless at least 4 requests were held up by the withheld wait.

Known issue (from the runs): ``seq_pairs_4x2_p3_s2``, ``seq_pairs_2x1_p2_s2``,
``seq_rand_2x1_p2_s2``, ``seq_deny_4x2_p3_s2``, ``seq_grantwait_4x2_p3_s2`` and
``seq_reset_4x2_p2_s2`` fail: with a
prescale above zero, the delay of a power-switch-on step that is followed by another power-switch
on step (LGC_ON before RAM_ON or RAM_RET_ONRET) counts delay ticks that arrive while the last
logic segment's acknowledge is still awaited, so the next step's arbiter request comes up to one
tick early (a one-tick delay can end with no tick after the acknowledge). The specification
runs the step's delay after the last segment. The same tests at prescale 0 pass, because a tick
comes every cycle.

Inrush arbiter (dv/unit/inrush)
-------------------------------

Configurations: 24 requesters (``tb_inr_pd24``) and 3 (``tb_inr_pd3``).

Environment: requesters (``inr_driver``) following the requester rules (req until the grant
pulse, low in the cycle after it, weight held for a random time, one rel pulse, optionally with
the next request in the same cycle); weight register changes only while the domain's req is
low; budget and class changes where the test asks for them. Model (``inr_model``): weights held
(taken at the grant decision), in-use sum, each request's waiting time, round-robin state, and
the set of grants the specification allows in each cycle.

Checks every cycle (specification statements of the arbiter in :doc:`units_power`):

- ``in_use_o`` equals the model: a weight counts from its grant cycle to its release cycle
  inclusive.
- ``in_use_o`` <= budget, except while a lone over-budget grant is held or after the budget was
  lowered below the weights held.
- At most one grant per cycle; a grant only to a requester whose req was high in the previous
  cycle and that held no weight (or released it in that cycle).
- The grant (or its absence) is one the model allows: requests that fit (in-use, after the
  releases of the same cycle, plus weight within the budget); latency-critical class first;
  round robin within a class; an aged request (waited at least ``age_i`` cycles) blocks every
  other grant and the oldest aged one is granted when it fits; no bubble (a due grant that does
  not come fails). The specification leaves two points open, and the model accepts either
  reading: whether the first waiting cycle counts towards the age (aged at a wait of ``age_i`` or
  of ``age_i`` + 1), and whether round robin keeps one last-winner pointer or one per class.
- A weight above the budget is granted only when nothing is in use (after same-cycle releases),
  alone, with a ``cfg_err_o`` pulse in the grant cycle or the next; ``cfg_err_o`` never pulses
  otherwise.
- No starvation: every request is granted within A + 3 + NUM_PD x (longest hold + 4) cycles,
  A the largest ageing threshold used so far in the test (the threshold, then every other
  domain's aged request ahead of it, each granted once the holders have released); the NUM_PD
  term doubles in the tests that change the budget or use over-budget weights.
- The arbiter drains to zero in use once requests stop.

Tests: ``inr_rand_*`` (moderate random traffic), ``inr_heavy_*`` (saturation with a small budget:
ageing, oldest-first, class priority, starvation bound), ``inr_overbudget_*`` (weights above the
budget), ``inr_wchange_*`` (weight register changes while weights are held: the release must use
the weight taken at the grant), ``inr_budget_*`` (budget changes under traffic, including below the
weights held), ``inr_age_*`` (thresholds 1, 255 and 2 at run time, and a reset under traffic),
``inr_age0_*`` (threshold 0: every waiting request is aged at once, so the oldest waiting request
must win).

Known issue (from the runs): ``inr_age0_pd24_s1`` and ``inr_age0_pd3_s1`` fail: with ``age_i`` =
0, the arbiter grants a newer request (by class and round robin) while an older waiting request
fits, as if ageing were off. The specification makes a request aged after waiting ``age_i``
cycles or more, with no exception for 0.

Dependency matrix (dv/unit/dep)
-------------------------------

Configurations: 24 domains (``tb_dep_pd24``) and 3 (``tb_dep_pd3``).

Environment: a driver of checked row writes (valid until ready, then wait for the response
pulse) and of random ``need_on`` / ``is_on`` levels every cycle; a model (``dep_model``) holding
the table, deciding refusal by a depth-first search for a cycle in the candidate table (its own
method, not the design's closure), and computing the three published functions.

Checks (dependency matrix in :doc:`units_power` and :doc:`architecture`):

- Every write's response carries ``error`` exactly when the model finds a cycle (self-dependency
  or a parent that has the child among its ancestors), within 8 cycles of the handshake; no
  response without a write; a refused write changes nothing.
- ``wr_ready`` is low while ``busy_o`` is high; every accepted write is followed by a recompute
  (``busy_o`` seen); ``busy_o`` lasts at most NUM_PD + 4 cycles; the next write is not taken
  earlier than NUM_PD + 1 cycles after an accepted one.
- ``raise_o``, ``parents_ready_o``, ``children_clear_o`` in cycle n + 1 equal the model functions
  of the table in force in cycle n and of the inputs driven in cycle n (registered outputs). The
  table in force is the old one before the handshake cycle and the new one from the response
  cycle on; in between either is accepted (the new table governs from the cycle after acceptance,
  and the internal check latency is not specified).
- ``row_o`` equals the table in force in the cycle or the cycle before.
- Reset: table empty, no response pulse.

Tests: ``dep_rand_*`` (300 random writes: sparse, empty and dense rows, natural cycles and
self-dependencies), ``dep_cycle_*`` (directed: self-dependencies, edges through a descendant with
other parents mixed in, row clears), ``dep_b2b_*`` (each write presented in the cycle after the
previous response: ready must stay low through the recompute, and a write that closes a cycle
made by the write just before it, directly or through a chain, must be refused),
``dep_reset_*`` (reset at random points, during a recompute and just after a response).

Q-Channel combiner (dv/unit/qch)
--------------------------------

Configurations: 4 ports with 2 present (``tb_qch_p4m2``, ports 0 and 2), 3 present
(``tb_qch_p4m3``, ports 0, 1 and 3), 4 present (``tb_qch_p4m4``), and 24 ports with 3 present
(``tb_qch_p24m3``, ports 2, 10 and 18 as a Phone bridge).

Environment: a controller agent per port (a Q-Channel controller with random request and hold
times; an absent port toggles QREQn at random) and a bridge agent (a Q-Channel device with random
accept or deny, random latency and random QACTIVE).

Checks (combiner in :doc:`units_power`; Q-Channel rules in :doc:`integration`):

- Protocol on the controller side (combiner as device): QACCEPTn and QDENY change only in answer
  to a QREQn change, never QDENY high with QACCEPTn low, an answer to every request within 200
  cycles; absent ports' outputs never change.
- Protocol on the bridge side (combiner as controller): QREQn falls only after the previous
  handshake completed, rises only after an accept or deny, never changes while an answer is
  pending.
- Quiescence: while a present controller holds (QREQn and QACCEPTn low) the bridge is held
  (bridge QREQn and QACCEPTn low).
- A request while another controller holds the bridge is accepted within two cycles, never
  denied.
- A bridge deny denies every controller waiting for entry at that moment, within 12 cycles,
  never an accept; a controller QDENY only after a bridge QDENY of the current entry; it falls
  only after the controller raised QREQn and the bridge QDENY has been low for two cycles.
- The bridge exits only when no present controller had QREQn low in the previous cycle (the
  raise that completes a bridge deny excepted); the last controller's QACCEPTn rises only after
  the bridge QACCEPTn rose; a request during a bridge exit waits and re-enters (liveness by the
  answer bound).
- QACTIVE of every present port is the bridge QACTIVE of two to four cycles before, the same on
  all ports.
- Reset: bridge QREQn low, every present controller QACCEPTn low; after all controllers exit,
  the bridge runs.

Tests: ``qch_rand_*`` (random traffic), ``qch_deny_*`` (mostly denies, frequent requests: fan-out
to several waiting controllers), ``qch_overlap_*`` (long holds, frequent requests, exit races and
a reset under traffic), in every configuration.

What was run
------------

Every line of the four ``tests.txt`` files (74 tests) was built and run with the project's
Verilator command: 66 passed; the 8 failures are the known issues listed above under the
sequencer (6) and the inrush arbiter (2), each with its diagnosis.

Not covered by these benches: coverage collection (covergroups); formal proofs of the arbiter
and combiner; the sequencer's reaction to a request while in FAULT (the policy unit never issues
one); a second timeout during a FAULT clear; a clock deny in the down half of a pair through ON
(the specification does not give the result for it).
