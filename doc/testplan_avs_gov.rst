Test plan: adaptive voltage scaling and the DVFS governor at the top level
==========================================================================

Top-level tests of the AVS units (``arp_avs``) and the hardware DVFS governors
(``arp_dvfs_gov``), seen at the pins of ``arp_pmu_phone`` and ``arp_pmu_bringup``. They are
written from the specification (:doc:`units_pll_dvfs_thermal`, sections "Adaptive voltage
scaling", "DVFS governor" and the AVS and governor ranges; :doc:`integration`, the
ring-oscillator monitor and busy-input pins; :doc:`uarch_avs`, ports and timing;
:doc:`uarch_dvfs`, the AVS step and effective codes; :doc:`registers`, interrupt sources 16 and
17); expected values come from reference models written from the specification and from the
tests' own calculations, never from the design. Each test runs in the top-level environment of
the PLL, DVFS and thermal tests (see :doc:`testplan_pll_dvfs_thermal`) with the models below, and
ends with ``TEST PASSED`` or ``$fatal``. Tests are listed in ``dv/tests/avs/tests.txt`` as
``avs_<test>_<configuration>`` and ``gov_<test>_<configuration>`` with fixed seeds.

Environment
-----------

Pin models (``dv/env``), which replace the test bench's former tie-offs of the monitor and busy
pins in every top-level test (the units are disabled at reset, so no other test starts a
measurement; the test bench asserts in every test that no monitor request rises with AVS
disabled):

- ``arp_rosc_model``, one per monitor (Phone 2, Bring-up 1 per DVFS domain): the four-phase
  request / acknowledge with a count on the model's own clock (3.1 ns and up, a different period
  and phase per monitor, asynchronous to aon_clk). A request seen high starts a measurement;
  after a latency drawn from a programmable range the count is driven, one model cycle later the
  acknowledge rises; the count holds while the acknowledge is high and takes a random value after
  it falls. The count is ``gain x rail + skew`` (saturated to 16 bits), where ``rail`` is the code
  the regulator model of the monitor's DVFS domain last acknowledged, so raising the code raises
  the count, and ``skew`` is the test's slow (negative) or fast (positive) silicon. Fault knobs:
  never answer (while set) and answer a programmable time after the request (past the AVS
  timeout).
- ``arp_busy_model``, one per DVFS domain (Phone 4, Bring-up 2 inputs): asynchronous levels on
  the model's own clock (7.3 ns and up), each high for a programmable duty of every 20 model
  cycles, inputs staggered by a quarter period; the tests change the duty just after a window's
  end, so that a window sees one duty (up to the synchronizer's cycles).
- The test bench also drives, from the design's hierarchy, the signals of the interface table
  between units that the AVS units and governors take as inputs: ``settled``, the AVS step
  request and acknowledge, the request path into each DVFS controller, the controller's
  effective target, requested index and FAULT, the AVS_CTRL enable, monitor enables and failed
  clear pulse and the GOV_CTRL restart as they reach the units. The reference models take them
  as stimulus (the time a posted register write reaches a unit is not known to the cycle at the
  APB side), compare the enables with the values software wrote (16 cycles allowed for the
  write's arrival), and predict and check everything else.

Reference models (``dv/env``), advanced once per aon_clk cycle 1 ns after the rising edge, and
from the register writes of the tests:

- ``arp_avs_ref`` (AVS units): the registers software wrote (AVS_CTRL, AVS_TIMING, AVS_TGT_i,
  AVS_VLIM_i, AVS_OFS_i), the effective codes ``max(vmin, min(vmax, OPP code + offset))``, and
  the loop state cycle by cycle (OFF, STOPPED, SUSPENDED, WAIT, MEASURE, the two DECIDE cycles,
  the table write and the AVS step request). Checks at the pins: a round starts with the request
  of every ready monitor (taking part: AVS_CTRL monitor enable set at the unit and not failed;
  ready: its handshake ended, request and synchronized acknowledge low, which the acknowledge
  synchronizer makes known to one of two cycles) in the cycle after the period's
  16 x max(period, 1) WAIT cycles, and at no other time; a monitor whose handshake is pending
  (a late acknowledge, or a handshake left by an abandoned round) is left out and never holds
  the round; with the period counted and no monitor ready the loop stays in WAIT with the count
  held and the round starts at the edge after the first cycle in which one is ready; each
  capture (the request's fall) 1 or 2 cycles after the acknowledge was first seen high at the
  pin; a request never withdrawn (a timed-out request held until its late acknowledge); the AVS
  step request high in exactly the cycles the specification gives (from edge 4 after the last
  capture to the edge after the acknowledge). Predicts each monitor's timeout (in the cycle of its
  round equal to the timeout, counted from the round's start whether or not the round was
  abandoned), the failed monitors (cleared by the failed clear as it reaches the unit, a timeout
  in that cycle winning), STOPPED and the event none (from the rest states at the edge after
  the first cycle with no monitor taking part, from MEASURE at the edge that ends the last
  monitor's timeout cycle), the abandoned rounds (the domain not settled or AVS disabled before
  the last capture), and each decision: the lowest count, below the target (step
  up by the up step, 1, 2 or 4 codes, never past vmax; event bound onto vmax; event limit at
  vmax), above target plus band (step down one code, event bound onto vmin, nothing at vmin),
  inside the band; the offset written; AVS_STATUS, AVS_EVT, AVS_CNT_m, AVS_OFS_i and IRQ_AVS.
- ``arp_gov_ref`` (governors): the registers software wrote, the windows of 2^w cycles from the
  cycle after each GOV_CTRL restart, the busy count of each window as bounds (each cycle counts
  one of the pin's two previous samples, the synchronizer's 2 or 3 cycles), the utilization
  shift, the up and down runs with their hysteresis counts (0 counting as 1), the point (R + 1,
  the up point in jump mode when above R, R - 1, bounded by the minimum and maximum with fields
  at or above NUM_OPP counting as NUM_OPP - 1, the maximum winning over a higher minimum), the
  hold in FAULT and with select low. Checks on the request path into the controller: each
  request of the predicted point in the second cycle after its window's last cycle, one cycle
  long, and no other request while the governor is selected (so an ignored DVFS_REQ write that
  leaks is caught). A window whose count bounds straddle a threshold is an error (the stimulus is
  too close). Predicts GOV_STATUS (utilization, valid, hold, last point, both runs), GOV_DECS
  (saturating, cleared by GOV_CMD), GOV_EVT and IRQ_GOV.
- ``arp_dvfs_ref`` (the DVFS controllers, :doc:`testplan_pll_dvfs_thermal`), with the AVS model
  attached by these tests: every voltage code is the point's effective code (voltage before
  frequency, the unchanged-code rule, the code of each regulator handshake), and a regulator
  handshake at the target with the AVS step request pending is the AVS step (the target's
  effective code, the voltage point unchanged, no done event). Each governor request seen on the
  path is a request of the domain for it. The clock checker compares every clock of a DVFS domain
  with the rail, a point's frequency allowed from the lower of its effective code and its vmin
  when software programmed one (a point's frequency is allowed at every code from its vmin; a
  vmin of 0, the reset value, keeps the effective code as the floor). Without the AVS model
  (every other test) both are as before.

Register reads are made only while the model predicts no change from before the transfer to its
end (repeated otherwise), so every compared bit is exact; a timed-out monitor's pending late
handshake changes no register and does not hold a read. Every wait of these tests (decisions,
states, a stretch to read in, windows, requested indices) is bounded by cycles sized from the
test's own period, timeout and window and ends the test when it runs out, naming what it waited
for and what the models showed.

Cover points (``arp_avs_cov``, sampled by the reference models, checked by ``dv/cov_check.py``
over the passing top-level tests): each AVS decision (step up, step down, inside the band,
limit, at vmin, a round with a timeout, an abandoned round, a step up onto vmax, a step down onto
vmin), the AVS events limit, timeout and bound, and each governor decision (up by step, up by
jump, down, an up decision at the maximum and a down decision at the minimum with no request, a
window end in FAULT, an up run and a down run growing, a DVFS_REQ write dropped while selected).
The event none and the up steps of 2 and 4 codes are sampled and reported by the check but not
checked while their tests fail (the feature is not in the RTL yet).

Tests
-----

Every test runs on both configurations (DVFS domain 0, points at the table's reset codes
``0x40 + 8 i`` with the PLL setting 0x10), monitors at 16 counts per code, every point's target
16 times its OPP code and band 24 counts (1.5 codes), vmin and vmax 16 codes from the OPP code
unless stated, AVS period 4 x 16 cycles. The last column is to give the one-line RTL change, made in a
scratch copy of the worktree outside the repository, on which the test was seen to fail. No
planted fault has been run yet (the machine's build times did not allow it in this change): the
column names the fault prepared for each test, and no test counts as checked against a fault until
its run is recorded here.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Stimulus and checks
     - Planted fault (fails)
   * - ``avs_conv_slow``
     - Slow silicon (4.7 codes below nominal): the loop steps up one code per round; the band is
       reached after exactly the number of stepping rounds the test calculates (5) plus the
       in-band round, the rail carries the final code, the offset is the difference, no event,
       no DVFS done event; registers and IRQ_RAW.
     - Not run yet; planned: the AVS up step of 2 codes (``e_q + 1`` as ``e_q + 2``).
   * - ``avs_conv_fast``
     - Fast silicon (5 codes above): 4 steps down, as above.
     - Not run yet; planned: the AVS down step of 2 codes.
   * - ``avs_bound``
     - vmax 3 codes above: three steps, bound once, then limit in every round; vmin 2 codes
       below: two steps down, bound, then rounds at vmin with no event.
     - Not run yet; planned: the AVS up step of 2 codes (past vmax).
   * - ``avs_timeout``
     - A monitor answers twice the timeout late: event timeout, AVS_CNT_m timed out with its
       count kept, the request held until the late acknowledge whose count is dropped, no
       decision; Phone: the next round one period later decides with both monitors.
     - Not run yet; planned: the late count kept (capture without the late check); the timeout one cycle late (Phone).
   * - ``avs_fail``
     - Monitor enables, failed monitors left out (Phone: the loop goes on with monitor 0),
       STOPPED with the event none when none is left; then the re-enable while every monitor's
       late handshake is still pending: failed cleared, no monitor ready, the loop waits in WAIT
       with the period counted and starts no round (no request rises); the last monitor answers
       and the round starts with it alone at the edge after its first ready cycle (the model
       times it); Phone: monitor 0, still pending, is left out of the rounds (it does not hold
       them), then answers and joins them; registers and IRQ_RAW.
     - ``arp_avs``: the failed clear ignored (``failed_d = tmo | failed_q``), Bring-up: see
       "What was run". Phone failed on the RTL of the earlier text (it held the round for the
       pending monitor) and passes on the RTL of this line.
   * - ``avs_abandon``
     - The last monitor stops answering in a round that a DVFS request (point t to t + 1) then
       abandons, the monitor timeout (1,500 cycles) longer than the step and a period (period
       1,024 cycles on Phone, 64 on Bring-up): no decision, the monitor not failed before its
       timeout; it fails at the round's cycle 1,500 (event timeout, AVS_CNT_m timed out and
       failed, valid clear, counted by the model as a timeout outside a round in progress) with
       its request still high. The failure's cycle, counted by the test from the round's first
       cycle (failed from the round's cycle 1,501): the model fails the monitor in that cycle; a
       read of AVS_CNT_m that ends before it shows it neither timed out nor failed; AVS_CNT_m,
       AVS_EVT, AVS_STATUS and IRQ_RAW read at once after it show the failure, the loop in WAIT
       at the failure and no monitor request rising until the reads end (so the values are of
       the stretch in which the timeout fell, not of a later round). Phone: the round of monitor
       0 after the step starts without the pending monitor (at least one left it out), the
       timeout lands in the WAIT after it and the rounds go on after it failed. Bring-up: no
       monitor is ready after the step, so the loop waits in WAIT with the count held until the
       failure, then STOPPED with the event none. The monitor then answers (the late count
       discarded), the enable write clears failed, rounds with every monitor; registers and
       IRQ_RAW.
     - ``arp_avs``: a monitor times out only in MEASURE (``tmo`` and ``st_q == S_MEASURE``):
       fails on Phone and on Bring-up (see "What was run"); the unmutated RTL passes on both.
   * - ``avs_upstep``
     - Up steps of 2 and 4 codes (fields 1, 2 and 3) clamped onto vmax with bound, the down step
       staying one code.
     - Fails on the RTL (the feature is not in it); fault to plant once it is.
   * - ``avs_susp``
     - A DVFS request during a round: the round abandoned, SUSPENDED during the step, the step
       applies the new point's effective code, the first round one period after settling;
       convergence at both points, each keeping its offset.
     - Not run yet; planned: no abandon when the domain stops being settled (only on disable).
   * - ``avs_opp``
     - A learned offset at point t, then point t + 1 seeded above, equal to and below the rail:
       the step order and each handshake's code from the effective codes (no handshake when equal),
       the rail check of the clock checker throughout; then the loop at t + 1.
     - Not run yet; planned: the controller's table taking the OPP_i codes in place of the effective codes.
   * - ``gov_up``
     - Step mode one point per full-busy window to the top (no request at the top); jump mode to
       the up point, then R + 1.
     - Not run yet; planned: jump taken when the up point equals R (``>`` as ``>=``).
   * - ``gov_hyst``
     - Down hysteresis 2, up 3: runs counted in GOV_STATUS, decisions only when the run reaches
       its count, a run broken by a window between the thresholds, a utilization equal to the down
       threshold not below it, GOV_DECS counted and cleared.
     - Not run yet; planned: the up hysteresis one window late (``up_run + 1 >=`` as ``up_run >=``).
   * - ``gov_minmax``
     - Bounds 1 and 2: requests up to 2, no request above, down to 1, none below; fields at 15
       and 0: the maximum (0) wins.
     - Not run yet; planned: the maximum bound one point too high.
   * - ``gov_sw``
     - DVFS_REQ ignored while selected, measured but no decision while deselected, DVFS_REQ
       working again, select leaving the requested index; hold in FAULT (no decision, runs
       cleared, GOV_STATUS hold), recovery after the fault clear.
     - Not run yet; planned: DVFS_REQ passing the mux while selected.
   * - ``gov_therm``
     - Requests above the warm cap (requested index to the top, target at the cap), down below
       it; the emergency by TH_TRIG: point 0 while the governor's requests go on, the trip.
     - Not run yet; planned: the up hysteresis one window late.
   * - ``avs_random_s1``, ``_s2``
     - 14 random phases: DVFS_REQ writes, governor select and jump, busy duty, monitor skews, warm
       caps, AVS enabled throughout.
     - Not run yet; planned: the AVS down step of 2 codes, the up hysteresis one window late.
   * - ``pdt_dvfs_meas_avs_gov_phone``
     - The DVFS frequency-change figure (:doc:`testplan_pll_dvfs_thermal`) with AVS running
       rounds inside the band and every request the governor's (GOV_PTS minimum, maximum and up
       point the target, every input busy). All 240 ordered pairs are measured, in the order of
       an Eulerian circuit of the complete directed graph on the 16 points (each pair starts at
       the previous pair's target), so each pair takes one governor request (one 256-cycle
       window) instead of two; the domain is settled at the start point for 20 cycles or more
       before each measured request, as before. The order is checked to hold every pair once.
       The figure (worst of the pairs, limit 16 cycles) is measured and checked as before.
     - Not run yet; planned: the up hysteresis one window late (the request of each pair late).

Known failures
--------------

``dv/known_failures.txt`` lists none of these tests on this line: the RTL now takes the rest
states from this cycle's taking-part flags (:doc:`uarch_avs`, monitor handshakes), and
``avs_abandon_bringup`` passes on it (run with the failure-cycle checks, "What was run"). The
record below is of the RTL before that change.

The AVS RTL on this line follows the ready-monitor text (rounds start with the ready monitors, a
monitor's timeout runs on after an abandoned round): ``avs_fail_phone`` and ``avs_abandon_phone``
pass on it and are no longer listed. ``avs_abandon_bringup`` fails, listed in
``dv/known_failures.txt``, on one cycle of the loop state, found with a probe of the unit's state,
period count, failed, taking-part and ready flags, request and synchronized acknowledge in a
scratch copy:

- The monitor times out at the end of cycle 2186 (the abandoned round's cycle 1,500), in WAIT
  with the count held. The RTL is in STOPPED from cycle 2187; the model, from 2188.
- The AVS_CTRL write's failed clear is at the unit in cycle 2300. Both sides clear failed from
  2301. The RTL is in WAIT from 2301 (count 1) and raises the request in 2365; the model is in
  STOPPED in 2301, in WAIT from 2302, and expects the request in 2366. So the model reports the
  request outside a round start (2365). The monitor's handshake then keeps it from being ready
  for 12 cycles, so the model holds WAIT and reports at 2378 the round it expected ("no round
  started after 76 cycles of WAIT"). The errors after that one follow from it.

Cause: ``arp_avs`` takes the rest state (OFF, STOPPED, SUSPENDED, WAIT) from ``part_d``, the
taking-part flags of the next cycle with this cycle's timeout and clear in them, so it enters and
leaves STOPPED at the edge at which the failed bit changes. Its microarchitecture note says so
("from OFF, SUSP or WAIT at once"). The specification has the loop entering STOPPED "from OFF,
SUSPENDED or WAIT at the edge after the cycle in which no monitor takes part", and a monitor is
failed "from the end of that cycle". That makes the RTL's entry one edge early (cycle 2187, not
2188). The test sees no register at that cycle, so nothing reports it.

On leaving, the specification says only "the loop leaves it ... once a monitor takes part
again", which can be read two ways. (a) The loop leaves at the edge after the first cycle in which
a monitor takes part, the same rule as on entry and as for every other rest-state change, each
following the cycle before the edge: WAIT from 2302. (b) The loop leaves at the edge at which the
monitor starts to take part: WAIT from 2301, as the RTL does. The model follows (a), the reading
that matches the entry sentence.

In a scratch copy, only the rest states of OFF, SUSPENDED, STOPPED and WAIT were taken from this
cycle's taking-part flags (``part``; the ends of a round, a decision and an adjustment kept
``part_d``, as the specification's MEASURE sentence asks). With that change
``avs_abandon_bringup`` and ``avs_fail_bringup`` raised no model or test error and printed TEST
PASSED. The run still counted both as failed, on the RTL's own assertion ``a_stop_none``, which
is written for ``part_d``.

What was run
------------

Failure-cycle checks of ``avs_abandon`` (Verilator 5.052, on the RTL of this line, fixed seed
39):

- ``avs_abandon_bringup`` passed (2,965 cycles): the read of AVS_CNT_0 before the timeout in
  cycles 2,167 to 2,175 (a read takes 8 cycles), monitor 0 failed from cycle 2,187 (the model's
  cycle and the test's count agree; WAIT with 64 of 64 period cycles counted, the count held),
  the four reads at the failure done by cycle 2,246 with no request rising. 1 to 2 s.
- ``avs_abandon_phone`` passed (9,385 cycles): the read of AVS_CNT_1 in cycles 4,961 to 4,969,
  monitor 1 failed from cycle 4,981 in WAIT with 405 of 1,024 period cycles counted (619 left),
  after one round of monitor 0 that left it out, the reads at the failure done by cycle 5,039.
  76 s with the machine loaded (38 s for the earlier 4,248-cycle version).
- Planted fault in a scratch copy outside the repository (one build per configuration, deleted
  after): ``arp_avs`` ``tmo`` taken only in MEASURE (``&& (st_q == S_MEASURE)`` added to the
  timeout term). ``avs_abandon_bringup`` failed: at the failure AVS_CNT_0 0x00010480 (valid)
  where the model predicts 0x00060480 (timed out and failed), AVS_EVT 0 where it predicts
  timeout and none, AVS_STATUS WAIT where it predicts STOPPED, IRQ_RAW[16] 0; the model's pin
  errors follow. ``avs_abandon_phone`` failed: at the failure AVS_CNT_1 0x00010780 where the
  model predicts 0x00060780, AVS_EVT 0 where it predicts timeout, IRQ_RAW[16] 0; later
  IRQ_RAW[16] set with no AVS event predicted since its clear (the fault's late timeout): 4
  errors, all of the test's checks, none of the model or of the RTL's assertions.
- ``make lint`` (the Verible format check of the changed test among its files) and ``make elab``:
  clean.
- Not run: the other AVS and governor tests (no file they use changed), ``dv/cov_check.py``.

On the RTL of the ready-monitor text (Verilator 5.052):

- ``avs_fail_bringup`` passed (1,743 cycles, WAIT held 136 cycles after the re-enable),
  ``avs_fail_phone`` passed (4,235 cycles), ``avs_abandon_phone`` passed (4,248 cycles, 19 rounds
  leaving the pending monitor 1 out, its timeout after the abandoned round, rounds with both
  after the clear), ``avs_timeout_bringup`` passed (1,621 cycles), ``avs_random_s1_bringup``
  passed (14,862 cycles). ``avs_abandon_bringup`` failed (2,985 cycles, 4 errors of the AVS
  reference model, the cause in "Known failures"): 5 passed, 1 failed.
- Scratch copy outside the repository, Bring-up, with the probe, then with the rest-state change
  of "Known failures" and a planted fault, each selected by a plusarg in one build. The
  rest-state change alone: ``avs_abandon_bringup`` and ``avs_fail_bringup`` raised no test or
  model error (only the RTL's assertion ``a_stop_none`` failed, as expected), and
  ``avs_timeout_bringup`` passed. Planted fault ``arp_avs`` ``tmo`` only in MEASURE (no timeout
  after an abandoned round), on top of the rest-state change: ``avs_abandon_bringup`` failed. It
  reported AVS_STATUS WAIT where the model predicts STOPPED, AVS_EVT 0 where it predicts timeout
  and none, and AVS_CNT_0 valid where it predicts timed out and failed, with no interrupt.
  The same fault on Phone (a second scratch build): ``avs_abandon_phone`` passed, so it does
  not catch it. There the silent monitor still fails, only later: at the first MEASURE cycle of
  a round of monitor 0 after its timeout cycle, at most a period late. The monitor is pending
  either way, so no round changes. The test reads AVS_CNT_m and AVS_EVT only after the later
  rounds, when both sides agree. A check of the failure's cycle (a register read at once, or
  the interrupt's cycle) is still to be added.
- Not run: the other AVS and governor tests on this RTL, ``dv/cov_check.py``.

Earlier, for the ready-monitor text (Verilator 5.052, the RTL of this line then still of the
earlier text):

- Bring-up, every AVS and governor test of ``dv/tests/avs/tests.txt``: 15 passed, among them
  ``avs_fail_bringup`` (1,743 cycles: STOPPED with no monitor enabled, the timeout, failed,
  STOPPED with none; the re-enable with the late handshake pending held WAIT 136 cycles, then the
  round started at the edge after the monitor's first ready cycle), ``avs_random_s1_bringup`` and
  ``_s2``; ``avs_abandon_bringup`` failed (the RTL of the earlier text: no timeout after the
  abandoned round; AVS_STATUS WAIT, AVS_EVT 0 and AVS_CNT_0 valid where the model predicts
  STOPPED, timeout and none, timed out and failed).
- Phone: ``avs_conv_slow_phone``, ``avs_conv_fast_phone``, ``avs_bound_phone``,
  ``avs_timeout_phone``, ``avs_upstep_phone``, ``avs_susp_phone``, ``avs_opp_phone``, every
  ``gov_*_phone`` and ``avs_random_s1_phone`` and ``_s2`` passed (12 to 140 s each);
  ``avs_fail_phone`` failed in 36 s (it ran to the run script's 900 s limit before: a register
  read waited up to 40,000 cycles eight times over for a stretch with no change while the failed
  monitor's late handshake was pending; such a handshake no longer holds a read, and the wait is
  bounded from the test's period and timeout), on the RTL of the earlier text: no round started
  after 201 cycles of WAIT with monitor 1 ready, monitor 0 pending; ``avs_abandon_phone`` failed
  in 32 s, also on the earlier text: no round started after 64 cycles of WAIT with monitor 0
  ready, monitor 1 pending from the abandoned round.
- ``pdt_dvfs_meas_avs_gov_phone`` with the pairs chained: passed, worst 14.40 of 16 cycles (ratio
  16 to 15), 240 ordered pairs, none above the limit, 724 AVS rounds and 241 governor requests,
  62,679 aon_clk cycles, 496 s of wall-clock time (809 s before the change).
- Planted fault, Bring-up, in a scratch copy outside the repository (the faulty expression
  selected by a plusarg, so that the same build ran the test unmutated, which passed):
  ``arp_avs`` ``failed_d = tmo | failed_q`` (the failed clear ignored) made ``avs_fail_bringup``
  fail: after the re-enable the model reports no round started after 201 cycles of WAIT with the
  monitor ready, and the wait for the rounds ends the test (1,572 cycles).
- Not run: a planted fault for ``avs_abandon`` (it fails on the RTL of the earlier text; a fault
  is to be planted in the RTL of this text), ``dv/cov_check.py`` over the suite.

Earlier, on the Bring-up top level, at the commit that added the tests (before the last fixes below):
``avs_conv_slow_bringup``, ``avs_conv_fast_bringup``, ``avs_bound_bringup`` and
``avs_timeout_bringup`` passed (slow silicon: 5 steps up to 0x55 from 0x50 and the band in the
6th round; fast: 4 steps down to 0x4C and the band in the 5th round, as calculated);
``gov_up_bringup`` and ``gov_hyst_bringup`` failed on two errors of the test side, not of the
design: the governor model took a GOV_CTRL write's select when the APB write completed, before an
earlier DVFS_REQ pulse had passed the request path (now taken at the write's restart pulse at the
unit), and a check of the request count ran in the cycle of the window's decision, before the
request (the window wait now ends after the request). Those fixes, the rail floor's vmin rule and
the select used for an ignored DVFS_REQ have been linted (Verilator, Verible format) but not
simulated. Not run: every other test of the list on either configuration, every Phone test, the
DVFS figure with AVS and the governor (``pdt_dvfs_meas_avs_gov_phone``, no figure yet), the
planted faults, ``dv/cov_check.py`` with these cover points, and the regression tests
(``pdt_dvfs_meas_phone``, ``pdt_dvfs_updown_bringup``, ``pdt_therm_caps_phone``,
``top_reset_bringup``, ``top_random_bringup_s1``) on the changed test bench.
