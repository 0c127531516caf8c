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
  arbiter request is a level until the grant, falls in the cycle after it, is not withdrawn, at
  most two grants are held (a request while two are held only in a cycle that releases one), each
  released by one rel pulse, oldest first; the RAM bit is stable while requesting; clock states are requested only after the previous one was reached (or denied) and
  only along STOP, OPEN, RUN, STOP; rst_req changes only after its acknowledge.
- Driver: four-phase requests (the acknowledge must stay high until the request falls, then
  fall) and fault-clear pulses.

Checks common to every sequencer test (specification statements covered):

- Step lists and control values of every pair (step table; Tables 1 to 3); same-mode requests
  complete at once with DONE and nothing else.
- Ordering going down: clocks STOP, wait for the state, isolation on, STEP_ISO delay, FULL_RET
  only the save strobe for the STEP_SAVE delay, reset request and its acknowledge, then the steps
  ("Ordering around the steps", going down).
- Ordering going up (the overlapped up path of the power sequences section): steps with their
  delays; CLKD_OPEN requested once every logic step has completed with its delay, not before the
  first RAM step starts and within the latency bound after it (the design requests it one cycle
  after that step's arbiter request), while the RAM steps run; FULL_RET only the restore strobe
  for the STEP_RESTORE delay; reset release once every step with its delay is done and the clocks
  report OPEN; CLKD_RUN in the cycle the reset acknowledge is seen low, the STEP_ISO delay from
  that cycle, then isolation off with the acknowledge DONE in the same cycle (the clocks may still
  be on their way to RUN); ``rsp.mode`` reads the old mode until the clocks report RUN and ON
  from then (the mode in the answer is not compared); the next request is made, as the policy
  unit makes it, only once ``rsp.mode`` reads ON, and within 200 cycles of the answer; it is taken
  only once the clocks report RUN (a down
  sequence's clock stop, and a same-mode answer in ON, wait for RUN); for a pair through ON the
  down half starts once the clocks report RUN and isolation is off.
- Lower pairs run only their switch steps (isolation, reset and clocks unchanged).
- Power switch on: the retention control unchanged, arbiter request, the first segment's enable
  in the cycle after the grant pulse together with pwrn falling; while a segment's acknowledge is
  awaited the next segment's arbiter request (from the cycle of the current enable on), the
  release in the cycle the synchronized acknowledge is seen, and the next enable only after both
  its grant and that acknowledge; segments in index order ("Kinds of step"; sequencer port
  behaviour in :doc:`units_power`). Every test but ``seq_grantwait_*`` (grants slower than the
  acknowledges) fails unless some grant was given while another was held.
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
  waits), raised between timeout - 1 and timeout + 6 cycles after the wait started (for the
  clock OPEN wait, requested during the RAM steps: at least timeout - 1 after the request and at
  most timeout + 6 plus the last RAM step's delay after the last RAM segment's release); the
  acknowledge with result FAULT; isolation turned on if it was off; a held weight released; no
  output change while in FAULT; after the fault-clear pulse: OFF values within 6 cycles of the
  first cycle from which the clock state STOP is both requested and reported (the clear stops the
  clocks before it drops the switches), and no switch or control change before it unless the
  clocks were already requested and reported STOP at the clear; no grant request, and the fault
  falls only after every segment acknowledge is low, with mode OFF. Fails unless every kind of
  wait was timed out at least once.
- ``seq_clrclk_*``: the requests of ``seq_timeout``, each with one wait withheld so that it ends
  in FAULT, and a clock responder that never reports STOP during the clear. A clear with the
  clocks already requested and reported STOP goes to OFF as above; any other keeps every enable
  and control (a switch or control change before STOP fails), and the acknowledge timeout after
  the clear (plus 4 cycles) it must still be in FAULT with step STEP_LGC_OFF and code FLT_CLK,
  isolation on, reset requested and the clocks requested STOP; the outputs then hold (any output
  event fails), also after the responder reports STOP, until a second clear, which must reach
  OFF. Fails unless at least 5 clears were abandoned and 3 went through at once. On the
  sequencer before this rule the abandoned clears dropped the switches after the timeout.
- ``seq_grantwait_*``: grant latency of 20 to 100 cycles with a 30-cycle acknowledge timeout: a
  grant wait is not an acknowledge wait, so no FAULT may occur.
- ``seq_reset_*``: 30 requests each cut by a reset at a random point (during waits, grants,
  delays and strobes) or just after completing, from every mode: the reset state after each
  reset, then a normal request to ON; a weight held across the reset counts as dropped by it.
  Fails unless at least 10 resets hit a running sequence.
- ``seq_notimeout_*``: ``ack_timeout_i`` = 0 (off): 16 requests, each with one wait withheld for
  400 to 600 cycles: no FAULT, result DONE once released (the acknowledge timeout is off at
  zero). Fails unless at least 4 requests were held up by the withheld wait.

Not covered: a timeout of the wait for RUN after the acknowledge of an up sequence (the FAULT
after the request completed); the RUN wait is never withheld.

Inrush arbiter (dv/unit/inrush)
-------------------------------

Configurations: 24 requesters (``tb_inr_pd24``) and 3 (``tb_inr_pd3``).

Environment: requesters (``inr_driver``) following the requester rules (req until the grant
pulse, low in the cycle after it, each weight held for a random time and released by one rel
pulse, oldest first, optionally with the next request in the same cycle; while one grant is held,
a second request at random, so that a domain holds up to two; no request while two are held
except with a release); weight register changes only while the domain's req is low; budget and
class changes where the test asks for them. In burst mode the first requests come only in
cycles in which every domain is idle, and then from every domain at once. Model (``inr_model``):
the weights held per domain (up to two, taken at the grant decision), in-use sum, each request's
waiting time, each class's last winner, and the grants the specification gives in each cycle.

Checks every cycle (specification statements of the arbiter in :doc:`units_power`):

- ``in_use_o`` equals the model: a weight counts from its grant cycle to its release cycle
  inclusive.
- ``in_use_o`` <= budget, except while a lone over-budget grant is held or after the budget was
  lowered below the weights held.
- Grants only to requesters whose req was high in the previous cycle, not in the cycle of their
  own grant pulse, and that held at most one weight after that cycle's release (at most one
  grant per domain and cycle); the weights granted in one cycle together within the slack
  (budget less the weight kept after that cycle's releases), except one grant with nothing kept.
  A request is a first request when nothing is held after the release, a second one otherwise.
- The grant vector equals the model's: candidates are the oldest aged first requests while any
  first request is aged (waited at least ``age_i`` cycles; second requests never age), otherwise
  every waiting request; their order is first requests before second ones, latency-critical
  before the others within each, then each class's round-robin order (indices above its last
  winner ascending, then the others; from index 0 before the class's first winner); every
  candidate whose weight summed with those of the candidates before it fits the slack is
  granted; when that grants nothing, one grant to the first candidate of the order whose own
  weight fits (or any, with nothing kept), among the first requests while any waits, and only
  the first of the order while a first request is aged; each class with a grant takes as its
  last winner its granted domain latest in its order. The specification leaves one point open,
  and the model accepts either reading: whether the first waiting cycle counts towards the age
  (aged at a wait of ``age_i`` or of ``age_i`` + 1).
- A weight above the budget is granted only by that single grant with nothing in use (after
  same-cycle releases), with a ``cfg_err_o`` pulse in its grant cycle; ``cfg_err_o`` never
  pulses otherwise.
- No starvation: every request is granted within A + 3 + NUM_PD x (longest hold + 4) cycles,
  A the largest ageing threshold used so far in the test (the threshold, then every other
  domain's aged request ahead of it, each granted once the holders have released); the NUM_PD
  term doubles in the tests that change the budget or use over-budget weights.
- The arbiter drains to zero in use once requests stop.

Where the rule of several grants per cycle changed the checks: the prefix rule above replaces
a check of at most one grant per cycle; round robin is checked with one last winner per class
only, which the specification now states (a single pointer for both classes is no longer
accepted); ``cfg_err_o`` must pulse in the grant cycle, which the specification now ties to the
grant pulse (one cycle later is no longer accepted). The tests below the new ones are unchanged
in their stimulus and end checks.

Tests: ``inr_rand_*`` (moderate random traffic), ``inr_heavy_*`` (saturation with a small budget:
ageing, oldest-first, class priority, starvation bound), ``inr_overbudget_*`` (weights above the
budget), ``inr_wchange_*`` (weight register changes while weights are held: the release must use
the weight taken at the grant), ``inr_budget_*`` (budget changes under traffic, including below the
weights held), ``inr_age_*`` (thresholds 1, 255 and 2 at run time, and a reset under traffic),
``inr_age0_*`` (threshold 0: every waiting request is aged at once, so only the oldest waiting
requests may be granted), ``inr_second_*`` (light first-request load from at most four domains,
frequent second requests: fails unless at least 50 second requests are granted). The other tests
make second requests too (10 % per held cycle) and report how many were granted.

Tests of several grants per cycle (each at 24 and 3 requesters, seeds 1 and 2; each fails
unless its case occurred, besides the checks above):

- ``inr_multi_*``: bursts of every domain, budget 1023, weights 1 to 8: a cycle granting every
  domain at once; at least 20 cycles of several grants; a second request granted in a cycle that
  also granted a first request.
- ``inr_prefix_*``: bursts, budget 20 to 40, weights 4 to 16: at least 10 cycles granting
  several requests and leaving others waiting; a fallback grant to a candidate after the first of
  the order; a cycle of several grants that fit only with the weights released in that cycle.
- ``inr_agedmulti_*``: threshold 0 with bursts (requests arriving together tied as the oldest
  aged ones), then a threshold of 2 to 6 under random first requests: a cycle granting two aged
  requests or more, at least 50 aged grants.
- ``inr_obmulti_*``: bursts with a quarter of the weight register changes above the budget: at
  least 3 over-budget grants (each alone, by the fallback, with nothing kept), a cycle of several
  grants.
- ``inr_critmulti_*``: bursts, half the domains latency-critical, class bits changing: at least
  5 cycles granting both classes; a cycle granting a latency-critical request and leaving a
  normal one waiting.
- ``inr_relmulti_*``: short holds, most releases with the next request in the same cycle: at
  least 10 cycles of several grants that fit only with the weights released in that cycle.

Results (``dv/run_tests.py`` with the arbiter of several grants per cycle): all 46 tests pass,
the 22 earlier ones and the 24 new ones, at 24 and 3 requesters. Figures of seed 1 at 24
requesters: ``inr_multi`` 4960 cycles of several grants, 24 in one cycle; ``inr_prefix`` 422
cycles granting several and leaving others, 674 fallback grants to a later candidate, 361 cycles
of several grants fitting only by a same-cycle release; ``inr_agedmulti`` 1640 cycles of several
aged grants; ``inr_obmulti`` 1670 grants above the budget, each alone; ``inr_critmulti`` 497
cycles granting both classes; ``inr_relmulti`` 1252 cycles of several grants fitting only by a
same-cycle release. Against the arbiter of one grant per cycle (main's RTL, compiled outside the
suite), every new test and ``inr_rand``, ``inr_heavy`` fail at their first cycle of several due
grants (the model's grant vector against a single grant).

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
