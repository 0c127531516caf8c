Test plan: PLL manager, DVFS controller and thermal manager at the top level
============================================================================

Top-level tests of the PLL manager, the DVFS controllers and the thermal manager, seen at the pins
of ``arp_pmu_phone`` and ``arp_pmu_bringup``. They are written from the specification
(:doc:`units_pll_dvfs_thermal`, :doc:`integration`, :doc:`registers`, :doc:`architecture`) and
the encodings of the project package; expected values come from reference models written from
the specification, never from the design. Each test runs in the top-level environment (APB4
agent, device, switch, clock-device, PLL, regulator and sensor models, the power reference model
and scoreboard, protocol assertions, a clock monitor on every ``gclk_o``), with assertions on and
the environment's aon_clk cycle watchdog, and ends with ``TEST PASSED`` or ``$fatal``. Tests are
listed in ``dv/tests/pdt/tests.txt`` as ``pdt_<test>_phone`` and ``pdt_<test>_bringup`` with fixed
seeds; ``+TEST=<name>`` selects the test.

Environment
-----------

Models behind the pin interfaces (``dv/env``):

- PLL model: the lock rises a lock time after the enable (fixed, or drawn per attempt from a
  range), falls with the enable; a lock that never comes (always, or for the next N attempts);
  lock loss on command, for N cycles (the lock then returns by itself) or until the next enable;
  optionally the PLL clock stops while the lock is low and runs again two cycles before it rises
  (the test bench's ``pll_stop``); a lock that stays high after the enable falls, against the pin
  protocol, until the test releases it (the test bench's ``pll_lock_hold``, which also turns off
  the model-side lock assertion for that PLL). For the clock monitor tests only (off by default):
  a frequency error (the output clock at another period with the lock unchanged, the test
  bench's ``pll_half_ps``), a stop of the output clock whatever the lock and its restart, and
  optionally both ended by the next enable (a relock that finds a good clock).
- Regulator model: the acknowledge rises a random delay after the request (the rail is then at
  the code) and falls a random delay after the request falls; an acknowledge that never comes
  (always or for the next N requests), or that never falls.
- Sensor model: the sample appears on the data pins with the acknowledge after a random delay and
  stays stable while it is high; temperature constant, a ramp towards a target by a step per
  sample, or a list of values, with uniform noise; a sensor that never answers, and a late answer.

Reference models (``dv/env``), each advanced once per aon_clk cycle from the pins, 1 ns after the
rising edge, and from the register writes the test makes:

- ``arp_pll_ref``: the state of each PLL (OFF, OFF_WAIT, LOCKWAIT, LOCKED, ERROR and the fallback
  states) from software requests, DVFS relock requests, PLL_TIMING and the pins. Checks that the
  enable rises only after the minimum off time with the expected setting; that it falls in the
  lock wait only at the lock timeout (within the synchronizer's latency), after which the PLL is
  restarted as often as the retries allow and then stays in ERROR; that it falls from LOCKED only
  for a lock loss (lock low for the filter length), a relock or a disable; that in the off time it
  rises only once the lock of the previous enable has fallen at the pin, a lock still high
  ``lock_timeout`` cycles after the off time started failing the attempt (a retry, the off time
  again, or ERROR) with nothing seen at the pins; a DVFS relock while the PLL is OFF or in ERROR
  stores its setting, which PLL_STATUS then shows; predicts PLL_STATUS in settled states, PLL_EVT
  and the saturating loss count.
- ``arp_dvfs_ref``: requested index, cap and emergency, effective target, voltage point and
  frequency point of each domain, and the step rule of the specification. Each step seen at the
  pins or hooks (regulator handshake, divider command, PLL relock) must be the step the rule
  chooses for an effective target of the last 16 cycles (a request reaches the controller a few
  cycles after its APB write completes), with the table entry of that moment: voltage up, then
  frequency (divider first with a relock only when the ratio grows), then voltage down, voltage
  up decided against the code acknowledged at the pins (the table's code of the voltage point
  until one is); a voltage step to the code last acknowledged is taken with no handshake; a relock
  answered at once because the PLL is OFF or in ERROR (not seen at the pins): the step goes on
  with its divider command (OFF), or ends in FAULT (ERROR: at the divider's acknowledge when the
  divider goes first, predicted with no pin activity when the relock goes first); the settle time
  before the next
  step; FAULT on a regulator timeout, nothing started in FAULT, and after the fault clear the
  release and the re-apply of the frequency point, voltage first. Predicts DVFS_STATUS in settled
  states and DVFS_EVT.
- ``arp_therm_ref``: per sensor the request period, the timeout and the failed flag, the average
  of 2^k samples taken from the data pins at each acknowledge, the warm, hot and critical flags
  with their bands and the events; per DVFS domain the cap over the mapped enabled sensors (failed
  counts as hot), given to the DVFS model; the emergency steps with the trip timeout. Predicts
  TS_STATUS, TH_STATUS, TH_EVT0 and TH_EVT1.
- ``arp_pdt_checker`` owns the three and checks what none sees alone: no clock of a DVFS domain
  runs with a period shorter than the fastest table point whose voltage code is at or below the
  rail (the last acknowledged code, or the lower of it and the code of a handshake in flight),
  edge by edge on the domain's first clock and, for every clock of the domain, on the shortest
  period of each aon_clk cycle from the clock probe; the PLL enable never falls from LOCKED
  before the clock controller's fallback acknowledge (every clock on the reference clock), an
  internal signal (the hook probe), not the pins; in an emergency no
  masked domain starts a transition before every DVFS domain is at point 0 (or FAULT), and
  thermtrip_o rises only once every masked domain is OFF or the trip timeout expired, and within
  12 cycles of that. ``check_regs`` compares every status and event register and IRQ_RAW bits 6 to
  11 with the models. Thermal registers that change with the samples (TS_STATUS, TH_EVT0,
  TH_EVT1) are compared exactly with the model's value in effect at the read: the model changes
  in the cycle a sample's acknowledge is seen at the pins, the unit shows the new average 4 (5)
  cycles after that acknowledge (thermal manager microarchitecture, sampler and filter latency)
  and a read samples the register in its execute cycle inside the transfer (register block, read
  latency); a read during which, or up to 6 cycles before which, the model's value changed has no
  single expected value and is repeated (at most 8 times, then a failure). The count of repeated
  reads is printed at the end of each test.
- ``arp_pdt_clk_check`` (owned by the checker, every test): the period of every output clock
  from the clock probe (``arp_pdt_clk_probe`` on every ``gclk_o``: shortest and longest period
  per aon_clk cycle) against the models: source from CLK_CFG (above NUM_PLL the reference clock;
  a DVFS domain's clock keeps the source it had when its controller took the ratio), a PLL the
  model has OFF, in ERROR, in the minimum off time or the lock wait gives the reference clock
  (the fallback), a PLL settled in LOCKED its own clock at the PLL model's period (a frequency
  error of the clock monitor tests included), the reference clock at the test bench's period
  (which those tests may change); ratio from CLK_CFG or, once the DVFS
  controller owns it, the DVFS model's ratio in use (the table entry read at the step's start;
  in a relock the ratio applied so far). Checked only while the clock runs (its power domain
  settled ON, Q-Channel in RUN, no idle auto-gating), 20 cycles after the expectation changed
  and 100 cycles after a CLK_CFG write of the clock (plus the acknowledge timeout for a source
  switch from or to a PLL whose clock the test bench may stop); every shortest and longest
  period must equal the expectation. Not defined, so not checked: a lock loss being filtered or
  a request pending, the switch back after a relock (40 cycles in LOCKED), a divider command not
  yet acknowledged. The count of checked intervals is printed at the end of each test. Droop
  throttle (:doc:`units_droop`): while DVFS_DROOP.EN of the clock's DVFS domain is set (as
  written) and its droop input is high, the ratio expected is T(N) = min(2 N, 16); not defined
  for 2 cycles plus 20 source cycles after that condition starts and for HOLD + 8 cycles plus 36
  source cycles after it ends (:doc:`testplan_safe`).
- ``arp_pdt_freeze`` (owned by the checker, every test, active from the trip): no switch,
  isolation, retention, clock channel or device channel request of a new transition begins later
  than the cycle after thermtrip_o rises. A domain whose own pins (switches, segments, isolation,
  retention strobes, clock channels, device slots; its bridges left out) are not settled in the
  cycle of the rise or the next one (or whose own requests change in one of them) has the
  transition in progress: its requests may change until its pins settle again (the transition and
  its rollback done: switches, segments, isolation, clocks, every device slot and bridge with no
  handshake open, a bridge between ON domains in RUN); any later change, and any change of a
  domain not in progress at the trip, fails. A bridge handshake open at the trip makes no domain
  in progress when a domain the bridge joins is in progress by its own pins; only when none is
  (a chain that starts with the bridge slot shows nothing else) the joined domains with no
  external slot present count as in progress. A bridge request may change while a domain it joins
  is in progress. Clocks with idle auto-gating are watched too: for a domain not in progress and
  ON at the pins, QREQn may fall only after QACTIVE has been low at the pin for the clock's
  hysteresis and rise only within 200 cycles of QACTIVE or QDENY high (idle gating and its
  return, a denied idle stop; the accepted moves are counted); in any other mode it must not
  change. A domain stop request with QACTIVE low for the hysteresis looks like idle gating and
  passes.

Power environment at the trip (shared environment, for these tests): the scoreboard accepts a
device exit with the domain's reset asserted only in the record open at the pins no later than the
cycle after the trip, while thermtrip_o is high and every reset domain is held, and the pin
monitor closes that record at ON with the resets held; the power reference model freezes two
cycles after the trip: queue writes are dropped, queues are flushed, a record opened after the
cycle after the trip is an error (a fault clear excepted), each domain is expected to stay in the
mode it settles in, and the PD_STATUS target is not compared.

Assertions (``arp_pdt_sva``, bound into the test bench): the PLL setting is stable while the
enable is high; the regulator code is stable during a handshake and set before the request; a
new regulator or sensor request only after the previous acknowledge fell; a sensor request is
never withdrawn; model side: lock low while the enable was low, acknowledges follow requests,
sensor data stable while the acknowledge is high; thermtrip_o, once high, stays high until
power-on reset; every output known.

Probes (``arp_pdt_hook_probe`` on the clock controller's DVFS divider and PLL fallback hooks,
``arp_pdt_dvfs_probe`` on each DVFS controller's status and divider command) record edge times
only: the DVFS measurement is defined on the divider command and the status, which are not pins.

Tests
-----

========================  ===================================================================
Test                      What is checked
========================  ===================================================================
pll_lock                  every clock outside the DVFS domains on a PLL (round robin, ratio
                          2): every PLL OFF after reset, every such clock on the reference
                          clock; software enable, random lock time, every clock moves to its PLL
                          (the clock check, and the period of one clock per PLL); a write of the
                          setting in use does not restart; disable of every other PLL: its
                          clocks back on the reference clock, the others still on their PLL
pll_timeout               a lock that never comes: 1 + retries attempts, each ended by the lock
                          timeout, then ERROR (event, status, clock on the reference clock); a
                          new software enable counts retries afresh and locks on a retry; lock
                          timeout 0 waits for ever; disable in the lock wait goes to OFF
pll_loss                  a lock-low pulse one cycle shorter than the filter is no loss; pulses of
                          the filter length: fallback, restart with the same setting, relock,
                          switch back, for every clock outside the DVFS domains on the PLL at
                          ratios 1 to 3 (source and frequency of each in the lock wait, on the
                          reference clock, and after the switch back); loss count and its
                          clear; a loss with the PLL clock stopped (forced release)
pll_mux                   lock loss (clock stopped) 0 to 21 cycles after a CLK_CFG source switch
                          onto and away from the PLL (requirements corner case): the loss seen
                          by the model before the wait for the relock; every switch completes,
                          no runt, CLK_STATUS source and ratio; seeds 14, 2, 3 and 4 on
                          Bring-up
dvfs_updown               walks over the table on every domain: steps at the pins in the order
                          of the specification (up: V then F; down: F then V), done events,
                          status, frequency allowed by the rail on every clock of the domain;
                          after each change every clock of the domain at the point's ratio (as
                          in every test that moves a DVFS domain to a point)
dvfs_coalesce             requests during a slow raise: the raise completes, the next step goes
                          to the latest target, superseded targets leave no step (step lists by
                          the specification's rule, written in the test)
dvfs_fault                regulator timeout on a raise and on a lowering: FAULT, request and
                          code held, no step on a new request, clear: release and re-apply, then
                          normal operation
dvfs_pll                  points with two PLL settings: relock with the clocks on the reference
                          clock, divider before or after the relock by the ratio, divider only
                          for the same setting
dvfs_meas                 the DVFS frequency-change measurement of the specification on every
                          ordered pair of the table (Phone: 240 pairs of ratios 1 to 16 on a
                          625 MHz PLL); fails above 16 cycles and prints the worst figure
therm_avg                 averages for k = 0, 1, 3, 5, 7 with noise on every sensor against the
                          model (exact, at the value in effect at the read); a change of k
                          restarts the accumulation; period 0; disable
therm_levels              a trace through warm and hot with values on and next to each band
                          edge; after each sample the status and events, cleared each time, so
                          chatter shows as an event; a band at or above its threshold
therm_caps                caps of mapped domains only: warm cap, hot cap, requests below and
                          above the cap, two sensors on one domain, release on disable
therm_timeout             a sensor that stops answering: failed, request held, counts as hot for
                          the caps; a late sample is used, the flag stays; disable clears
emerg                     full sequence started by a critical average: DVFS to point 0 first,
                          masked domains OFF (child before parent, first attempt denied and
                          retried, the deny reported), unmasked domain stays ON, thermtrip_o,
                          every reset domain in reset, reset reason thermal; after the trip
                          queue writes to an unmasked ON domain (OFF) and a masked OFF domain
                          (ON) are dropped (PD_STATUS same mode, queue empty, not busy; the
                          model settles), nothing starts at the pins
emerg_timeout             TH_TRIG key (a wrong key: PSLVERR), a masked domain that always denies
                          and is retried (interval 4); with slow devices, the trip timeout is
                          written (live) at the start of an attempt so that the trip comes while
                          it waits for its deny: trip at 16 x timeout from the start, TH_STATUS
                          by timeout and by TH_TRIG; the attempt in progress completes (deny,
                          device exit requests after the trip with every reset domain held, the
                          scoreboard's one allowed case), then no retry in 800 cycles, the domain
                          stays ON; queue writes after the trip dropped
emerg_vraise              critical trip during a voltage raise (requirements corner case): the
                          handshake completes, then F to 0 and V to 0, masked domains OFF after
                          that, rail never below the frequency; a queue write after the trip is
                          dropped
random                    random DVFS requests, lock losses on the PLLs no DVFS domain uses,
                          temperature ramps with noise through warm and hot, power requests on
                          the other domains, two seeds per configuration
pll_stuck                 a lock that stays high after the enable falls, on a PLL no DVFS
                          domain uses with a clock on it: a new setting while LOCKED: the
                          enable never rises again, ERROR (PLL_STATUS polled) between
                          (1 + retries) x lock timeout and (1 + retries) x (lock timeout +
                          minimum off + 2) after the enable fell, event, IRQ_RAW, the clock on
                          the reference clock; released, an enable locks; a disable with the
                          lock stuck, then an enable: OFF_WAIT after the first lock timeout
                          (status), the lock released during the retry raises the enable 3 to
                          ``min_off`` + 12 cycles later and locks, no second error; lock
                          timeout 0: OFF_WAIT held for 1000 cycles, then the enable rises once
                          the lock is released
dvfs_vcode                software raising the voltage code of the point in use, every DVFS
                          domain: no step on the write; the next step up raises the voltage
                          first because the target's code is above the acknowledged code, even
                          though it is not above the table's new code of the voltage point (a
                          raise to point 2's code, and one above point 3's); the rewritten code
                          applies at the next step that targets the point (voltage up before a
                          frequency fall); restored while in use, no step; the steps and
                          regulator handshakes per move; an independent watcher holds every
                          divider command against the regulator model's last acknowledged code
                          (the checker's rail check, which holds clocks to the table as
                          rewritten, is off from each rewrite until the next raise)
dvfs_pll_idle             DVFS requests while the domain's PLL is OFF and while it is in ERROR,
                          every DVFS domain, points alternating two PLL settings: OFF: relock
                          first (stored) then divider, divider first then relock (stored), the
                          stored setting (divider only), no FAULT, no enable rise, PLL_STATUS
                          and the pins showing the stored setting, every clock of the domain on
                          the reference clock at the point's ratio; a software enable uses its
                          own setting; ERROR: divider first then FAULT (divider applied,
                          frequency point kept, setting stored), a clear in ERROR re-applies
                          the point (divider only, the stored setting) and goes on; relock
                          first: FAULT with no divider command; the PLL recovered by software,
                          a clear re-applies with a relock and goes on
dvfs_pll_loss             a lock loss of DVFS domain 0's PLL during a DVFS relock (relock then
                          divider going up, divider then relock going down): a drop in the lock
                          wait (no loss, one enable); drops of the filter length 0 to 60 cycles
                          after the relock's lock rises (the switch back, FB_EXIT, and LOCKED):
                          the step completes at its target, then one loss and a second enable at
                          the new setting; a pulse one cycle shorter (no loss); a loss while the
                          divider goes first (the loss relock at the old setting, then the DVFS
                          relock at the new); after each, every clock at the point's ratio on the
                          PLL, status, loss count and events
emerg_fault               a masked domain in FAULT (a logic segment that never acknowledges on
                          the way ON) at the emergency's OFF step, with a second masked domain
                          ON: the second goes OFF, step 2 waits (TH_STATUS step 2, no trip in
                          3000 cycles, no trip timeout); the fault clear takes the domain OFF and
                          the trip follows; reset reason thermal; ``emerg_fault_timeout``: the
                          trip timeout ends step 2 with the domain in FAULT (TH_STATUS by
                          timeout, 16 x timeout after the start), the domain stays in FAULT
                          after the trip, and a fault clear while frozen takes it to OFF
emerg_dvfs_timeout        the trip timeout expiring in emergency step 1: a raise whose
                          regulator never answers (no regulator timeout) keeps DVFS domain 0 from
                          point 0; the trip 16 x timeout after the start, TH_STATUS step 3, by
                          timeout and by TH_TRIG, TH_EVT1 start and trip only; no OFF request:
                          every masked domain ON with its effective target ON; after the
                          regulator answers, the raise completes and the domain goes to point 0,
                          frequency first; a queue write after the trip is dropped
emerg_vraise_sensor       critical trip during a voltage raise started by sensor 0's critical
                          average (requirements corner case, the second way of starting it):
                          the average lands while the raise is in flight (checked), then as in
                          ``emerg_vraise``; TH_STATUS sensor 0 reached critical, not by TH_TRIG;
                          TH_EVT1 critical and every step event; IRQ_RAW THERM_CRIT
emerg_freeze              the freeze around a bridge and idle auto-gated clocks: every domain of
                          bridge 1 ON, the last goes OFF with the bridge answering after 400
                          cycles and the trip comes while that handshake is open: that domain is
                          in progress at the trip and completes OFF, the others of the bridge
                          are not (a queue write OFF to each after the trip is dropped); a
                          domain with no device slot and every clock auto-gated, busy and
                          denying stops: a queue write OFF after the trip is dropped (no clock
                          QREQn moves); then QACTIVE low 200 cycles and high on its clocks:
                          idle gating and its return after the trip, each accepted by the check
========================  ===================================================================

Not covered
-----------

- Lock losses of a DVFS domain's PLL under random traffic (the random test keeps lock losses to
  the PLLs that no DVFS domain uses; ``dvfs_pll_loss`` places them in relocks, directed); a lock
  drop while the relock's fallback is entered (FB_ENTER, where the lock is not monitored; the PLL
  model cannot tell FB_ENTER from LOCKED at the pins).
- A lock stuck high after a DVFS relock's enable falls (``pll_stuck`` uses a PLL no DVFS domain
  uses; the relock ending in ERROR is covered by ``dvfs_pll_idle`` with a lock that never comes).
- Metastability of the synchronizers (simulation does not model it); timing checks allow for the
  two-flop synchronizer's latency.

Status
------

``pdt_dvfs_meas_*`` prints ``DVFS FREQUENCY CHANGE <configuration>: worst <n> aon_clk cycles
(ratio a -> b)`` and fails when any ordered pair takes more than 16 cycles. The unit checker tells
the power reference model the emergency OFF requests when the thermal model enters step 2. Each
test prints the number of repeated thermal register reads, of clock intervals checked for source
and ratio and against the rail, and the emergency tests the domains in progress at the trip.

What was run: the last full ``make test`` passed every test here in both configurations
(``pdt_random_phone_s2`` had found the PLL manager dropping a loss whose filter run fell in
FB_EXIT; fixed, and it passes). With
old RTL in a scratch copy the freeze checks fail (the policy units of the main line before the
freeze: a denied domain retried after the trip, seen at the pins, by the power model and by the
scoreboard), and the clock check fails with a planted bug in a scratch copy (the DVFS ratio
applied to the first clock of a domain only: every other clock at the old ratio; the PLL
fallback applied to some clocks only).

The tests ``pll_stuck``, ``dvfs_vcode``, ``dvfs_pll_idle``, ``dvfs_pll_loss``, ``emerg_fault``
(and ``emerg_fault_timeout``), ``emerg_dvfs_timeout``, ``emerg_vraise_sensor`` and
``emerg_freeze`` were run with ``dv/run_tests.py`` on both configurations, with every other test
of this plan (their reference models and the freeze check changed with them): all passed on the
main line with the fault-clear interrupts and the register-block range array (``pll_stuck`` also
after the checker's register check began clearing the interrupt sources it compares; it now reads
the PLL source before that check). In ``emerg_fault`` the domain in FAULT reads PD_STATUS mode OFF,
not busy, so only the fault keeps it from counting as settled OFF. Each test was also run on
Bring-up against a copy of the RTL outside the repository with a planted fault, and failed through
its own checks and the reference models (the RTL assertions that would also have caught the fault
were removed from the copy where there were any):

+---------------------+-------------------------------------+--------------------------------------+
| Test                | Fault in the copy                   | Caught by                            |
+=====================+=====================================+======================================+
| pll_stuck           | OFF_WAIT raises the enable without  | PLL model (enable with the old lock  |
|                     | waiting for the synchronized lock   | high); no ERROR (status and timing   |
|                     | of the previous enable to fall      | checks), enables counted, clock      |
|                     |                                     | check                                |
+---------------------+-------------------------------------+--------------------------------------+
| dvfs_vcode          | voltage up decided against the      | DVFS model (unexpected frequency     |
|                     | table's code of the voltage point,  | step), the divider watcher (point 2  |
|                     | not the acknowledged code (and the  | with the rail at 0x48), the step     |
|                     | unit's own assertion of that rule   | order 'F2 V2'                        |
|                     | removed)                            |                                      |
+---------------------+-------------------------------------+--------------------------------------+
| emerg_fault         | settled OFF without the "not in     | checker (trip before every masked    |
| (both variants)     | FAULT" term                         | domain was OFF), no wait in step 2,  |
|                     |                                     | TH_STATUS; the timeout variant: trip |
|                     |                                     | 51 cycles after the start, not by    |
|                     |                                     | timeout                              |
+---------------------+-------------------------------------+--------------------------------------+
| emerg_dvfs_timeout  | no trip timeout in emergency step 1 | checker (trip condition without      |
|                     |                                     | thermtrip_o), trip time, TH_STATUS,  |
|                     |                                     | TH_EVT1                              |
+---------------------+-------------------------------------+--------------------------------------+
| dvfs_pll_idle       | a DVFS relock in ERROR answered     | DVFS model (a step after the         |
|                     | with ok high (as in OFF)            | expected FAULT), DVFS_STATUS and     |
|                     |                                     | DVFS_EVT, the test's FAULT check     |
+---------------------+-------------------------------------+--------------------------------------+
| dvfs_pll_loss       | no held loss from FB_EXIT (a filter | one enable where the specification   |
|                     | run ending while the clocks move    | gives two (loss 0 cycles after the   |
|                     | back is dropped; the unit's own     | relock's lock), PLL not settled,     |
|                     | assertion of the rule removed)      | clock check                          |
+---------------------+-------------------------------------+--------------------------------------+
| emerg_vraise_sensor | a critical average does not start   | thermal and DVFS models (the         |
|                     | the emergency (only TH_TRIG does)   | emergency the average starts), no    |
|                     |                                     | trip                                 |
+---------------------+-------------------------------------+--------------------------------------+
| emerg_freeze        | the policy units without the freeze | the freeze check: the domain that    |
|                     | (no queue flush and no start guard  | only shares the bridge (not in       |
|                     | once frozen; the unit's own         | progress at the trip) starts OFF, a  |
|                     | assertion removed)                  | bridge request with no domain of it  |
|                     |                                     | in progress, the domain with         |
|                     |                                     | auto-gated clocks and no slot        |
|                     |                                     | requests its clock stop with QACTIVE |
|                     |                                     | high (seen only by the watch of      |
|                     |                                     | auto-gated clocks); the queue-write  |
|                     |                                     | check; the power model               |
+---------------------+-------------------------------------+--------------------------------------+

With only the start guard removed (the queue still flushed while frozen) ``emerg_freeze`` passes:
its stimuli after the trip are queue writes, which the flush drops before any target changes. A
start after the trip without a queue write (the emergency's retry of a denied domain) is what
``emerg_timeout`` provokes.


Clock frequency monitors
------------------------

Top-level tests of the clock frequency monitors (:doc:`units_clkmon`, with the PLL manager's
side in this plan's specification and :doc:`units_after_2_0`), on this plan's environment and
base (every check above runs in them), listed in ``dv/tests/clkmon/tests.txt`` as
``top_clkmon_<test>_phone`` and ``top_clkmon_<test>_bringup``. Each uses PLL ``NUM_PLL - 1``
(no DVFS domain uses it: 312.5 MHz on Phone, 500 MHz on Bring-up) and the reference clock's
monitor.

Test bench: the PLL model's frequency error and stop (above); the reference clock's period and
stop (``ref_half_ps``, ``ref_stop`` of the pin interface, the test bench's 250 MHz unless a test
changes them); a probe (``arp_cm_probe_pkg``, sampled by the test bench in every aon_clk cycle)
of the strobes of range 14, each monitor's status and fault pulses, the PLL manager's judged
levels, the monitor faults it receives and its fallback requests, and the time of every rising
edge of each monitored clock. The PLL reference model takes a monitor fault as a lock loss when
the clock monitor model announces one (the loss count, the loss event, the relock).

Reference model (``arp_cm_model``), per monitor, stepped in every cycle from the probe:

- its own registers, from the writes the test announces (each must arrive as the next strobe of
  range 14, with its data and byte enables: a write the security rules ignore must not strobe),
  with the reset values and read-back masks of the register table;
- the windows cycle by cycle from the enable's execute cycle (S_0 the next cycle, W_eff with a
  CM_WIN write taking effect in the window in progress, a disable abandoning the window), and
  each decision in its cycle by rules 1 to 4 with the run count, RUN_eff and the limits of the
  decision cycle; J(k) from the judged level, which is itself checked against the PLL model: high
  only while the model has the PLL LOCKED, high once the model has had it settled in LOCKED for
  400 cycles;
- A(k) and N(k) from the monitored clock's edges: no answer for certain when fewer than four
  edges follow the window's request edge inside the window (or the request was not sent), an
  answer for certain when the request was sent (the window before was answered with the clock
  regular and the window at or above the specification's minimum) and the capture edge (the fifth
  after the request edge, the ninth in window 0) leaves five cycles; otherwise the status says
  which. In a judged window whose two request edges were on time the count must lie within one
  of the edges between them (the specification's bound, from the test bench's edges rather than
  the nominal period, so it holds across a frequency change);
- checked in every cycle: the status changes only in the cycle after a decision, to the
  expected fields; the fault pulse (range or no edge) and the monitor fault to the PLL manager
  (with FB_EN of the decision cycle) only in that cycle, as the decision gives them; for a fault
  that reaches a PLL in LOCKED, judged low and the fallback request high one cycle later;
- predicted: every register read (at its strobe: CM_STATUS with JUDGE live, CM_EVT sticky with a
  clear in a pulse's cycle leaving the bit set), and the pending bit of source 24 per instance
  (given to the security interrupt model, so that every IRQ_RAW read of either bank compares it).

=============  ================================================================================
Test           What is checked (besides the model's checks of every window)
=============  ================================================================================
clkmon_run     no fault at the nominal limits of the specification's example (window 256); the
               PLL 10 % slow with its lock shown: RUN 1 faults at every judged window; RUN 3
               (written with EN left at 1) faults exactly three windows apart; two windows out
               of range then one in range, three times: no fault (the run cleared); three in a
               row: one fault; no lock loss with FB_EN clear (one enable, loss count 0)
clkmon_limits  limits moved around the reported count until judged windows have had the count
               equal to CM_LOW and to CM_HIGH (in range) and one below CM_LOW and one above
               CM_HIGH (range faults); counts checked against the edges
clkmon_fb      clocks outside the DVFS domains on the PLL at ratio 2: FB_EN clear, RUN 2, the PLL
               8 % slow: a fault every second window, reported only (CM_EVT, source 24, the
               clocks running at the wrong period, no restart, loss count 0); FB_EN set, RUN 1:
               the fault is a lock loss (loss count and event, IRQ_PLL, judged low and the
               fallback requested a cycle after the pulse), the clocks on the reference clock
               during the relock, one restart, the clocks back, judging again with no fault; an
               error the relock does not cure: a loss per relock, three, the count three higher
clkmon_stop    the PLL's clock stopped at a random point, its lock shown, FB_EN set: a no-edge
               fault within two windows, a lock loss, the forced release onto the reference
               clock, relock and return; FB_EN clear: a no-edge fault every window, the PLL stays
               locked; restarted: rule 3, then judged with no fault; stopped at the enable: the
               first no-edge fault at window 2
clkmon_mux     the PLL's clock stopped 0, 4, 9, 15 and 22 cycles after CLK_CFG writes moving one
               clock onto the PLL and one off it (window 64, FB_EN set): a no-edge fault taken
               as a lock loss, both switches complete (forced release), no runt pulse, CLK_STATUS
               source and ratio, the clocks on their sources after the relock; one restart per
               stop
clkmon_ref     the reference clock's monitor (FB_EN written, reads 0): the reference clock 10 %
               slow, RUN 2: a fault every second window, CM_EVT, the secure pending bit; stopped
               for three windows with every power domain OFF: a no-edge fault every window,
               recovery after the restart; no PLL event, the PLL's own monitor without fault
clkmon_judge   PLL off: rule 1 in every window, with limits no count meets and with the clock
               stopped; enabled: the first fault at the window after the first that starts with
               judged high; a relock to a new setting and a disable with the clock stopping while
               the lock is low: no fault, judged again after the relock
clkmon_regs    reset values of every block, unmapped offsets and blocks (PSLVERR), CM_STATUS
               read-only, read-back masks (FB_EN not stored in the reference block) and byte
               enables; CM_EVT and the pending bit of source 24 with irq_s_o; a CM_EVT clear
               leaves the pending bit, an IRQ_RAW clear leaves CM_EVT; a CM_EVT clear in the cycle
               of a pulse (window 32, a clear and a read repeated until one lands there) leaves
               the bit set; security: PLL p secure and the reference block (secure only) read
               zero and ignore writes from the non-secure world (violations, SEC_VIOL_COUNT and
               SEC_VIOL_INFO), with SEC_PLL_NS bit p set PLL p's block reaches the non-secure
               world and its pending bit is in the non-secure bank, moved back with the
               attribute; with SEC_CTRL.ERR_EN a non-secure read of a secure block answers PSLVERR
=============  ================================================================================

Not covered: windows below the minimum for their clock (captures delayed by the answer
crossing); the 19.2 MHz reference clock; a monitor fault in the cycle of a lock loss (one loss)
and a fault while a DVFS relock or software request is being taken; a PLL monitor with FB_EN set
on a DVFS domain's PLL; a disable with a handshake in flight and the re-enable that completes it
(the model then takes the first windows' answers from the status); the count's saturation at
0x80000; the trace buffer's clock monitor record (another plan); CM_CTRL written in a decision
cycle (the model takes the registers of the decision cycle, the writes of that cycle after it).

Every check was shown to fail once: in a scratch copy outside the repository (one Bring-up
build), each of the expectations below was broken in the model, the test base, the clock check
or a test, selected by a run-time argument, and the named test failed through that check (its
first error named below); nothing of it is in the repository.

==  ============================================  ==========  ===========================================
#   Expectation broken                            Test        First error
==  ============================================  ==========  ===========================================
1   CM_LOW taken as out of range                  limits      status of a judged window (OOR flag)
2   RUN_eff one higher                            run         status (run count) of a judged window
3   no answer expected where fewer than four      stop        NO_ANS of a stopped clock's window
    edges follow the request (inverted)
4   the count's range from the edges shifted      run         COUNT against the edges
5   the two fault kinds swapped                   run         fault pulse of a decision
6   FB_EN inverted for the monitor fault          fb          monitor fault to the PLL manager
7   judged expected low while LOCKED              run         judged against the PLL model
8   judged expected high after a loss             fb          judged the cycle after the loss
9   a clear in a pulse's cycle clearing CM_EVT    regs        CM_EVT read after that clear
10  CM_STATUS JUDGE inverted                      regs        CM_STATUS read at reset
11  no pending bit at a fault                     regs        IRQ_RAW bit 24
12  the fault not told to the PLL model           fb          judged low with the PLL model in LOCKED
                                                              (and the PLL model's own checks)
13  every block taken as non-secure               regs        IRQ_RAW bit 24 banks, strobes of ignored
                                                              writes, reads
14  CM_WIN reset value                            regs        CM_WIN read at reset
15  the clock check at the PLL's own period       fb          clock check (the error's period)
16  RUN 3 faults expected 2 windows apart         run         the test's RUN 3 check
17  stopped at the enable: window 3 expected      stop        the test's window check
18  the first judged fault one window earlier     judge       the test's window check
19  one restart more expected                     mux         the test's enable count
20  RUN 2: one fault more expected                fb          the test's fault count
21  RUN 2 on the reference clock: one fault more  ref         the test's fault count
22  the case check of CM_LOW forced false (only    limits      the test's case check
    shows that it is reached)
23  the case check of a clear in a pulse's cycle  regs        the test's case check
    forced false (only shows that it is reached)
==  ============================================  ==========  ===========================================

What was run (``dv/run_tests.py``, ARP_JOBS=1 or 2, a loaded machine): the 16 tests, both
configurations. Every check of the clock monitor model, the tests, this plan's checker (PLL
model, clock check), the power reference model, the scoreboard, the runt monitors and the
security and interrupt models passed; every test fails on the trace buffer model alone, which
takes any clock monitor fault pulse as an error (its record type 11 is not modelled yet): one
such error per fault.

=================  ==========  ========  ======================================================
Test               Config.     Time      Figures printed (the model's, per monitor)
=================  ==========  ========  ======================================================
top_clkmon_run     Bring-up    26 s      46 decisions (44 by rule 4), 24 out of range, 9 range
                   Phone       133 s     faults, 44 counts checked against the edges (Phone)
top_clkmon_limits  Bring-up    6 s       each of the four edge cases met twice, 4 range faults
                   Phone       36 s
top_clkmon_fb      Bring-up    23 s      Phone: 8 range faults, 4 taken as lock losses, 30
                   Phone       123 s     counts checked, 180,292 clock intervals checked
top_clkmon_stop    Bring-up    22 s      8 no-edge faults, one taken as a lock loss; rules 1-4:
                   Phone       87 s      7 8 5 14 (Phone)
top_clkmon_mux     Bring-up    9 s       5 no-edge faults, 5 lock losses, 5 relocks
                   Phone       46 s
top_clkmon_ref     Bring-up    14 s      reference clock: 3 range and 4 no-edge faults; the
                   Phone       66 s      PLL's monitor: none
top_clkmon_judge   Bring-up    6 s       20 decisions by rule 1, one range fault (Phone)
                   Phone       38 s
top_clkmon_regs    Bring-up    5 s       20 range faults (clears in a pulse's cycle met)
                   Phone       36 s
=================  ==========  ========  ======================================================

With the PLL model, the clock check, the PLL reference model and the test bench changed, every
PLL test of the suite (``pdt_pll_*``, ``pdt_dvfs_pll*``, ``top_pll_retry``) passed on Bring-up
(12 runs) and on Phone (9 runs).
