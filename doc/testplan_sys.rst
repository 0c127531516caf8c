Test plan: system power-state controller
========================================

Top-level tests of the system power-state controller of the release after the next
(:doc:`units_sys_state`; :doc:`registers`, ranges 9 to 11 and interrupt sources 20 to 22;
:doc:`integration`, "System sleep handshake"). They run on the top-level environment of the main
test plan (:doc:`testplan`: pin monitor, reference model, scoreboard, protocol assertions, clock
monitors, cycle watchdog) in both configurations, with assertions on. Expected values come from
the specification: the register model's decode of the three ranges, the controller's reference
model and the tests' own expectations are written from it, not from the design.

Register model of ranges 9 to 11
--------------------------------

The test bench's register model decodes the three ranges word by word from their register
tables: the access class, reset value and writable bits of every register, the fields past the
configured counts (power domains, DVFS domains, wake inputs, comparators) reading zero, a row
index field (SLEEP_ROW, a row's wake row) keeping its old value when written at or above
NUM_SYS_ROW, SYS_ROW_MODE1 only with more than 16 domains, rows past NUM_SYS_ROW and comparators
past NUM_WKUP_CMP unmapped. Resources: the system range secure only, the timestamp words public,
comparator j's block belonging to comparator j (SEC_WKUP_NS bit j, frozen by the lock), the debug
range split by power domain. WK_TS_LO and WK_TS_NS_LO are checked against the read's window
(the timestamp counts from the power-on reset's synchronized release, two to three cycles after
the pin); the snapshot words read zero, since no simulation reaches 2^32 cycles. The interrupt
models know source 20 SYS (secure only), 21 WKUP (instance j, comparator j's attribute) and 22
DBG (instance d, PD d); the reset sweep and the security map tests cover the three ranges, and
the map tests write SYS_CMD as RELEASE, which moves nothing and sets no event.

How the reference model predicts the controller
-----------------------------------------------

``arp_ref_sys`` keeps the controller's state (IDLE, MOVE, ENTER, SLEEP, EXIT), each domain's
``act`` and ``tgt``, the current and target rows, the drop and partial record, the counts, the
wake cause, the event bits and the events of source 20 (through the unit interrupt model, which
places each event within its window). It steps from the pins: a domain is reached when its
record closed at its system target (the design completes within the completion lag after that),
it leaves the move when its record closes back where it started short of its target (a deny or
an abort); a SYS_CMD is taken at its earliest arrival; the sleep request and the wake inputs are
taken two cycles after the monitor saw their pin change (the synchronizer's earliest) and may be
unseen by the design until four, the interrupt lines at the pins, a wake-up timer match from the
start of the window its programming gives (a value in the past: from the enable's arrival to its
latest arrival plus three cycles; one ahead: the value's timestamp plus two to seven cycles). A
cause taken later than the design took it let a short transition (MEM_RET to OFF) close before
the model's load, so every step is taken at the earliest cycle of its window:

- ``sys_sleep_ack_o``: an edge from six cycles before the model's step to the largest completion
  lag plus eight after; at the pins' rise that ends an entry every domain still in the move is at
  its sleep-row mode and idle at the pins, at the fall every domain of the wake row that did not
  leave is at its wake-row mode;
- SYS_STATUS, SYS_PARTIAL, SYS_COUNT and SYS_EVT are compared whole once the last step's window
  and eight more cycles are over with no step due (SYS_STATUS [12] only in IDLE and SLEEP, [13]
  once the request's synchronizer has settled, the cause bits unless two causes overlapped);
- the domain model: a domain's system target over an interval is given to the transitions part
  with 30 cycles either side; a record that closes while a system target may have been valid is
  explained by that mode as the own target, with the queue held empty and the software target
  following the settled mode (as in dynamic mode); the settled state and the expected final mode
  take the system target while it is valid; PD_STATUS's effective target is not compared while
  one may be. A system target that falls during a transition (a RELEASE, a reversed entry, a
  load that no longer names the domain) leaves the software target at the mode before the
  transition (the settled mode of the last cycle valid was high), kept beside the mode after it:
  the model's fall counts as during the transition when it is dated from 30 cycles before the
  record's first pin activity up to the cycle the record closes (the record closes before the
  model's step of that cycle, and the model dates a load it decides for the next cycle), or,
  for a fall the model takes after the close of a transition towards the falling target, when
  the design's fall (up to six cycles before the model's) may precede the design's completion
  (up to the completion lag after the close). Falls at a move's completion (every domain
  reached) are not counted so.

- drops (:doc:`units_sys_state`, "System target of a policy unit"): a deny, abort or FAULT
  drops a domain's system target until ``valid`` falls or the next ``load``, and a drop raised in
  the load's own cycle is cleared by it. A domain that left a move and is in the next row (a
  return loaded in the cycle after the deny among them) has that row's mode as its system target
  from the load; a drop the earlier move left is not a leave of the new move, which the domain
  leaves only by a deny or abort record closing, a FAULT, the emergency or the freeze from the
  load onwards.
- DVFS points: every load queues, per DVFS domain the row names with a point below NUM_OPP, a
  request of that point; a test that runs the DVFS reference model hands each one to it as a
  software request, so that model applies the caps, the emergency and the step rule as for a
  ``DVFS_REQ`` write.
- leaves without a closed record ("Controller states": while the status shows FAULT, while the
  emergency requests the domain OFF, every domain once the trip has frozen the policy units),
  in every state and from a load onwards: a FAULT when the domain model has it (the test reports
  it at the secure interrupt line's rise, IRQ_FAULT alone enabled, up to three cycles after the
  design's leave; the acknowledge's rise is not compared with the mode of a domain the test
  announced may fault until it leaves), the emergency OFF when the thermal model reaches its OFF
  step, the freeze when the scoreboard takes the trip (two cycles after ``thermtrip_o``). A
  domain so taken that the pins show at its row mode leaves with no SYS_PARTIAL bit and no drop
  when that mode is OFF (or frozen there); taken by the emergency at another mode, whether the
  controller still saw it reached in that cycle (the status's effective target follows the OFF
  request) the text leaves open, so its SYS_PARTIAL bit is not compared until a later leave sets
  it for certain.

Tests
-----

Every test is listed in ``dv/tests/sys/tests.txt`` as ``top_sys_<test>_phone`` and
``top_sys_<test>_bringup`` (the random test with ``_s1``, Bring-up also ``_s2``; the mixed
random test also ``top_sys_mix_random_phone_s1_r10``, 10 rounds). ``faultdown``
is the ``fault`` test with ``+SYS_FAULT_DOWN``, ``dvfsgov`` the ``dvfsreq`` test with
``+SYS_DVFS_GOV`` (one bench set-up, two runs).

===========  =====================================================================================
Test         What it drives and checks
===========  =====================================================================================
moves        Every row entered by SYS_CMD and left by the next; row r gives domain d mode
             (r + d + 1) mod 4, so each move takes every domain one mode up or from ON to OFF; the
             last row has every other domain; odd rows with HOLD then RELEASE; a move replaced by a
             second command; a row past the table refused (Bring-up); software requests after.
sleep        Every row the sleep row twice and the wake row of the row before; the wake causes in
             turn: a wake input, a comparator with a value in the past, one 300 cycles ahead, the
             secure interrupt line (DEP_ERR pending and enabled), the request withdrawn early.
race         A wake input rising in the same cycle as the sleep request, during the entry with
             slow devices, and a timer match during the entry: each entry reversed.
partial      A device deny during the sleep entry and during a software move, with PARTIAL_BACK
             0 (held) and 1 (returned); a command refused during the handshake.
wakelat      The wake latency target (Phone): from the wake pin to QREQn high of the wake row's
             first domain, four phases, with and without an LGC_ON delay of 12; limit 40 plus the
             delays.
inrush       The whole-wake target (Phone): every domain in the wake row; the last domain's OFF to
             ON record closed within 1.1 times the bound computed from the budget and weights as
             the inrush test does it.
random       Random tables, moves with and without HOLD, sleeps with random causes, denies under
             a random PARTIAL_BACK, software traffic between rounds; fails unless moves, sleeps and
             a partial outcome were reached.
redeny       PARTIAL_BACK 1; a software move to a row of one domain (OFF), whose device denies
             the entry, so the return is loaded in the cycle after the deny: (a) the return's row
             gives that domain MEM_RET, which it reaches (the load cleared its drop), SYS_PARTIAL
             names it, MOVE_DONE and PARTIAL, one partial entry; (b) the same domain's entry is
             denied again in the return (a second drop): the return ends with it ON, the others at
             the return's row, no second return, the partial entry of the return not counted.
cut          Domain X (the last, software mode) ON with an isolation step of 200 ticks; row 0 X
             alone at OFF, row 1 another domain alone at ON. (a) A move to row 0, RELEASE while X's
             entry is in its isolation step (isolation on, logic switches on, still so 20 cycles
             after the write): X reaches OFF and comes back to ON by itself (the software target
             is the settled mode of the last cycle valid was high, the mode before the
             transition); (b) the same with the move replaced by a move to row 1: X back at ON;
             (c) a move to row 0 with HOLD, done, then RELEASE: X stays OFF for 600 cycles.
dvfs         Sensor 0 capping every DVFS domain (warm cap NUM_OPP-2, hot cap 1); at the hot cap a
             row (no power domain) moves the even DVFS domains to the top point: they stop at the
             hot cap, the odd ones (Phone) stay at 0; warm: they rise to the warm cap (the row's
             request still in force); a row naming no DVFS domain moves none; a point at NUM_OPP
             (Bring-up) is not requested; a row at point 1 below both caps is followed and stays
             once the caps are released. Points reached at the pins and DVFS_STATUS (requested,
             effective, capped) against the DVFS, thermal and system state models, and the count
             of the rows' DVFS requests against the test's own.
fault        P (domain 0, dynamic mode, abort enabled, floor ON), its child C (1), F (the last);
             ACK_TIMEOUT 200, IRQ_FAULT the only enable (the FAULT taken into the models at the
             secure line's rise). F's logic switch-on never acknowledged (FAULT at STEP_LGC_ON):
             (a) in a sleep entry (sleep row: P, C OFF, F ON), PARTIAL_BACK 0: the acknowledge
             with F in FAULT, asleep partial, SYS_PARTIAL F, PARTIAL, one sleep and one partial
             entry; F cleared while asleep goes OFF and stays OFF for 200 cycles; the exit to the
             wake row; (b) PARTIAL_BACK 1: the return at once (cause [20]), F still in FAULT leaves
             it at its load; (c), (d) a software move taking F up, both settings (held: MOVE_DONE,
             PARTIAL; returned to the wake row, F leaving the return at once). Abort: P's entry
             to OFF in a software move (a long isolation step) cancelled by C's dependency raise
             (C requested ON at P's first pin activity): P ABORTED (PD_STATUS), ON, SYS_PARTIAL P,
             (e) PARTIAL_BACK 0 and (f) 1. Checks the four FAULTs and two aborts were provoked and
             the partial outcomes 1, 1, 2, 2.
faultdown    As ``fault`` (a) and (b) with F's switch-off withheld in the sleep entry (F ON in the
             wake row, OFF in the sleep row; FAULT at STEP_LGC_OFF): after its clear F must stay
             OFF (the policy unit's own target after FAULT).
emerg        P (0, masked, ON) and its child C (1, not masked, ON) hold the emergency's OFF step;
             X (the last, masked) in the rows. Phase 1, TH_TRIG while asleep (sleep row: X
             MEM_RET, C ON): X taken OFF above its system target, still asleep 200 cycles later
             (no wake cause), the emergency in its OFF step; a wake input: the exit's X ON refused,
             X leaves the exit at its load, the acknowledge falls with the others at the wake row,
             WAKE_DONE and PARTIAL, SYS_PARTIAL X. Power-on reset. Phase 2, TH_TRIG during a
             software move taking X down (long steps): X leaves not reached, MOVE_DONE and PARTIAL,
             SYS_PARTIAL X, no trip (P held ON); then the trip by the trip timeout (16 x 256 cycles
             from the trigger) during a software move taking C down (long steps), PARTIAL_BACK 1:
             every domain leaves at the freeze, C's transition runs to OFF, the return is loaded and
             completes at once (every domain frozen), MOVE_DONE and PARTIAL, SYS_PARTIAL C and X,
             two partial entries; P does not move after the trip. The unit checker's thermal, DVFS
             and freeze models against the pins.
nswake       Domain D (the last) non-secure, outside the rows (up to four other domains); its DONE
             pending in the non-secure bank. (a) Asleep with SYS_WAKE_SRC [16] only and
             SYS_WAKE_EN every bit but wake input 0's: the non-secure IRQ_EN written (irq_ns_o
             high) and wake input 0 high: still asleep 200 cycles each; SYS_WAKE_SRC [17] written:
             the pending line wakes at once, cause [18]; (b) [17] enabled, the line low while
             asleep, then raised by the enable: the wake; (c) the line high and enabled at the
             request: the entry reversed. One reversal and two sleep entries in the model.
dvfsreq      DVFS domain 0, a step to the top point in flight (settle 200); SYS_CMD of a row at
             point 1 and a DVFS_REQ of point 2 behind it with 0, 1, ... idle APB cycles, until the
             two request pulses fell in the same cycle and one in a later cycle; the pulses' aon_clk
             edges from probes on the controller's ``dvfs_req_valid_o`` and the DVFS register
             file's ``req_valid_o``. Expected (the "DVFS domains" sentence read as the software
             request served after the row's): point 2 when the DVFS_REQ pulse came in the row's
             cycle or later, the requested index showing 1 before 2 in the same cycle (a probe on
             each controller's requested index), point 1 when earlier; DVFS_STATUS and the DVFS
             model at the pins, read once the model is settled, which includes the settle cycles
             after the last regulator acknowledge's fall.
dvfsgov      (b) GOV_CTRL enable and select, thresholds that never decide (up 256, down 0): a
             row's point is not followed (DVFS_STATUS and the pins unchanged); enable without
             select: it is followed; (c) a sleep entry to a row at point 1 and the wake to its wake
             row at point 2: each reached while asleep and after the wake. The rows' request pulses
             at the probe equal the system state model's count.
mix_random   Random rounds of moves (with and without HOLD, some replaced by a sleep request)
             and sleeps through the handshake, with debug requests, comparators, wake inputs and
             software and dynamic-mode traffic during every phase; the system, timer, debug and
             power models check at once (see "Random test of the three units together").
===========  =====================================================================================

Cover points (``COVERAGE <test> sys`` line, checked by ``dv/cov_check.py`` per configuration):
every row reached by a move or an exit, entered as the sleep row and left by a wake; each wake
cause (wake input, timer, interrupt line, request withdrawn, return after a partial entry); each
partial outcome (sleep entry held, returned; software move held, returned); an entry reversed.
No cover point was added for the FAULT, abort, emergency, trip, non-secure line and DVFS request
tests: each checks that its cases were provoked (the FAULTs and aborts counted, the emergency's
OFF step and the trip by its timeout, one reversal, the same-cycle and later pulses, the rows'
request count) and fails otherwise; their partial outcomes and the interrupt-line cause add to the
counts of the line above.

Planted faults
--------------

One-line faults planted one at a time in a scratch copy of ``rtl/sys/arp_sys_state.sv`` outside
the repository (rtl, dv and the Makefile copied, built there on Bring-up, then removed); each
named test failed, with the first failure given:

====  ========================================================  ======================================
No.   Fault (one line)                                          Failed by (first failure)
====  ========================================================  ======================================
S1    a completed sleep entry is not counted (``cnt_sleep``     ``sleep``, ``partial``: SYS_COUNT
      held 0)                                                   reads 0, the model 1
S2    the sleep request low is no wake cause                    ``sleep``: the acknowledge never falls
                                                                after the request is withdrawn (its
                                                                bounded wait)
S3    the exit from SLEEP loads the current row instead of its  ``sleep`` (domains not at the wake
      wake row                                                  row at the acknowledge's fall),
                                                                ``wakelat`` (no QREQn within 2000
                                                                cycles; the acknowledge against the
                                                                model), ``inrush`` (domains not ON)
S4    PARTIAL_BACK ignored at the end of a sleep entry          ``partial``: no return, the
                                                                acknowledge never falls (bounded
                                                                wait)
S5    a domain's drop (``sys_drop_i``) not taken as leaving     ``partial``: the acknowledge still low
      the move                                                  25 cycles after the model's step,
                                                                then its bounded wait
S6    HOLD of SYS_CMD ignored                                   ``moves``: SYS_STATUS [12] (HOLD)
                                                                reads 0 after a held move, the model
                                                                1
S7    no reversal of the entry by a wake condition              ``race``: the acknowledge still low
                                                                25 cycles after the model's reversal
S8    a row's DVFS participation bits ignored (every DVFS       ``dvfs``: at the move to the row that
      domain requested at the row's point)                      names no DVFS domain, domain 0 steps
                                                                to point 0 ("unexpected frequency
                                                                step" of the DVFS model, then the
                                                                clock checks)
====  ========================================================  ======================================

The ``redeny`` test fails on the RTL of the earlier text (the drop kept until ``valid`` falls),
which is itself a design broken by the current text: the return waits for the denied domain,
which never moves (the test's bounded wait of 30,000 cycles for the return ends). To see it pass
and then fail on a one-line fault, a scratch copy was brought to the current text by hand (the
``load`` bit in ``arp_sys_tgt_t``, driven for one cycle by the controller for the domains a load
gives a target; the policy unit's drop not raised or kept while ``load``; the controller not
taking ``sys_drop_i`` as a leave in the load's cycle), outside the repository and not committed;
it is not the RTL change itself, which is made separately. On that copy ``redeny``, ``partial``
and both random Bring-up seeds passed, and each fault below, planted in its ``arp_sys_state``
alone, failed ``redeny``:

====  ========================================================  ======================================
No.   Fault (one line)                                          Failed by (first failure)
====  ========================================================  ======================================
R1    ``sys_drop_i`` in the load's cycle taken as leaving the   ``redeny`` (a): the return to the
      new move (a drop of the earlier move)                     wake row never completes in the model
                                                                (bounded wait of 30,000 cycles)
R2    the return after a partial software move loads the        ``redeny`` (a): the return to the
      target row instead of its wake row                        wake row never completes in the model
                                                                (bounded wait of 30,000 cycles)
====  ========================================================  ======================================

Faults planted one at a time for the FAULT, abort, emergency, trip, non-secure line and DVFS
tests, each a one-line change in a scratch copy (rtl, dv and the Makefile copied outside the
repository, built there on Bring-up through the test runner, then removed), in
``rtl/sys/arp_sys_state.sv`` (S9 to S13) or ``rtl/policy/arp_pd_policy.sv`` (P1); each named
test failed, with its first failure:

====  ========================================================  ======================================
No.   Fault (one line)                                          Failed by (first failure)
====  ========================================================  ======================================
S9    a domain's FAULT status not taken as leaving the move     ``fault`` (b): the return waits for F
      (only its drop)                                           in FAULT: the acknowledge still high
                                                                25 cycles after the model's step, then
                                                                the wait for its fall (30,000 cycles)
S10   the emergency OFF request not taken as leaving the move   ``emerg`` phase 1: the exit waits for
                                                                X: the acknowledge still high 25
                                                                cycles after the model's step, then
                                                                the wait for its fall
S11   the trip's freeze not taken as leaving the move           ``emerg`` phase 2: SYS_STATUS
                                                                0x00001532 (a move to row 3 in
                                                                progress) where the model has IDLE
                                                                with PARTIAL (0x00000400), then
                                                                SYS_PARTIAL, SYS_COUNT, SYS_EVT
S12   the non-secure line gated by SYS_WAKE_SRC [16] instead    ``nswake`` (a): transitions of the
      of [17]                                                   wake row not explained (the system
                                                                woke), the acknowledge falling at
                                                                cycle 556 with the model asleep
S13   a load's DVFS points taken from the previous target row   ``dvfsgov`` (c): the wake row's point
      instead of the loaded row                                 2 never stepped to ("no step started
                                                                towards the effective target" of the
                                                                DVFS model)
P1    an ABORTED completion does not drop the system target     ``fault`` (e): SYS_STATUS 0x00101130
                                                                (the move to row 3 in progress) where
                                                                the model has it done with PARTIAL
                                                                (0x00100433), SYS_PARTIAL 0 where P
                                                                left
====  ========================================================  ======================================

``faultdown``'s fault is the RTL before the policy unit's FAULT change (known failures, below:
the domain back ON after its clear); its case's own check and the domain model fail on it. For ``dvfsreq`` one fault was planted the same
way, in ``rtl/top/arp_pmu_top.sv`` on Bring-up:

====  ========================================================  ======================================
No.   Fault (one line)                                          Failed by (first failure)
====  ========================================================  ======================================
S14   ``arp_dvfs_req_merge`` replaced by the request valid on   ``dvfsreq`` (a) gap 0 (the pulses in
      a row's or a software pulse, the row's point winning      one cycle): the DVFS model rejects the
      (the same-cycle DVFS_REQ dropped)                         controller's divider command (ratio 3,
                                                                point 1, where it has target 2), then
                                                                DVFS_STATUS 0x00001111 where point 2
                                                                is expected and the requested index
                                                                showing only 1; gap 1 passes
====  ========================================================  ======================================

What was run
------------

The FAULT, abort, emergency, trip, non-secure line and DVFS request tests, through the test
runner, on the RTL as committed:

- Bring-up: ``fault`` (3,291 cycles), ``emerg`` (6,124), ``nswake`` (1,907) and ``dvfsgov``
  (1,048) passed, each about 1 to 3 s of simulation; ``dvfsreq`` (1,315 cycles) and
  ``faultdown`` failed (known failures, below). After the last changes (the FAULT test's
  settle bound, the model's last edits) the Bring-up run of every test of ``dv/tests/sys`` (moves,
  sleep, race, partial, wakelat, inrush, random seeds 1 and 2, redeny, dvfs and the six above)
  with ``top_dbg_emerg_bringup`` and ``pdt_emerg_bringup``: 16 passed, the two known failures
  failed (204 s with the build).
- Phone: ``fault`` (4,513 cycles, 70 s; 40 s in the second run), ``emerg`` (6,634, 95 s),
  ``nswake`` (2,270, 22 s) and ``dvfsgov`` (1,280, 10 s) passed; ``dvfsreq`` (1,542 cycles,
  17 s) and ``faultdown`` failed as on Bring-up (355 s before its settle waits were bounded at
  5,000 cycles, then 12,113 cycles, 105 s). With the model's last edits ``partial``, ``redeny``,
  ``dvfs`` and the random test's seed 1 passed again on Phone. The times are wall times on a loaded
  machine (the builds 734 s and 534 s).
- The planted faults S9 to S13 and P1, each in the scratch copy on Bring-up, as listed.
- ``make lint`` and ``make elab``: clean (after the test and model changes, before the last
  documentation changes).
- After the DVFS model's settled state took the settle cycles (see "Known failures"): Bring-up
  ``dvfsreq`` passed (1,508 cycles, 1 s; point 2 in gap 0, the pulses in one cycle, and in gap
  1, the DVFS_REQ pulse one cycle later), with ``dvfsgov``, ``dvfs``, the eight ``pdt_dvfs_*``
  tests and ``pdt_emerg_dvfs_timeout``: 12 passed (42 s with the build);
  Phone ``dvfsreq`` (1,731 cycles, 19 s; the build 589 s), ``dvfsgov`` (16 s) and ``dvfs``
  (38 s) passed. Fault S14 in the scratch copy
  on Bring-up, as listed. ``make lint`` and ``make elab``: clean.

Before this work:

With the drop cleared by a load (the current text), the ``redeny`` and ``dvfs`` tests and the
model's DVFS requests, through the test runner:

- Bring-up, on the RTL as committed: ``dvfs`` passed (1,894 cycles: domain 0 at the hot cap 1
  under the row's point 3, then at the warm cap 2, unmoved by row 0 and by row 2's point 4, at
  row 3's point 1), ``moves`` passed, ``redeny`` failed (the RTL of the earlier text, a known
  failure above); before the model's change (which gives their rows no DVFS request)
  ``partial`` passed and the random test's two seeds failed (known failures).
- Phone, on the RTL as committed: ``dvfs`` passed (3,351 cycles: the even DVFS domains at the
  hot cap 1 under the row's point 15, then at the warm cap 14, every domain at the row's point 1
  below the caps and after their release), ``partial`` passed; ``redeny`` failed as on Bring-up
  (the return of its part (a) not done within 30,000 cycles; a known failure); ``moves`` and the
  random test's seed 1 passed. The other Phone tests of ``dv/tests/sys`` were not run again.
- Bring-up, on the scratch copy brought to the current text: ``redeny`` (967 cycles; the three
  denies, both returns), ``partial`` and the random test's seeds 1 and 2 passed; then faults R1
  and R2, each in its own copy, and S8 in a copy of the committed RTL, each failed as listed.
- ``make lint`` and ``make elab``: clean.

Earlier runs:

Through the test runner, one test bench build per configuration:

- Bring-up, on the model as committed: every test of ``dv/tests/sys`` but the random test's seed 1
  passed (moves, sleep, race, partial, wakelat, inrush, random seed 2), with the reset, APB,
  security map, security interrupt, security random (seed 1) and ON/OFF tests; the random test's
  seed 1 failed its own coverage check (no deny met an entry), after which its deny rounds were
  changed (the domain ON first and OFF in the row). With that change both Bring-up seeds fail on
  the RTL (known failures, below).
- Phone, on the model before its last timing change (a cause taken at its earliest cycle): moves,
  sleep, race, partial, wakelat, inrush and the reset test passed; the random test's seed 1 failed
  on the model's timing (a transition of a few cycles closing before the model loaded the row),
  and passed once the model and its deny rounds were changed (80 s, 8 moves, 8 sleeps, partial
  outcomes 0, 2, 2 and 1). On the final model and tests every Phone test of ``dv/tests/sys``
  passed again (7 of 7, 772 s with the build).
- The planted faults above, each in its own scratch copy on Bring-up.
- ``dv/cov_check.py`` over the tests run here: every system state cover point reached on both
  configurations (Phone: every row moved to, slept in and left, causes wake input 16, timer 7,
  interrupt line 3, request withdrawn 3, return 1, each partial outcome, 3 reversals; Bring-up
  likewise); the check as a whole reports the holes of the other features' points, whose tests
  were not run here.
- ``make lint`` and ``make elab``: clean (run before the last documentation changes; the format
  check had first found two shared bench files misaligned by a new statement, moved since).

Figures (aon_clk cycles, Phone unless noted):

- System wake latency (``top_sys_wakelat_phone``): 33 to 34 over the four wake-edge phases, with
  and without the LGC_ON delay of 12 (45 to 46 with it, the figure subtracting the 12); worst 34,
  limit 40; Bring-up 28 worst.
- Whole wake against the inrush bound (``top_sys_inrush_phone``): 24 domains woken at once, the
  last finished 3,972 cycles after the wake pin (3,971 in the first run), bound 3,804.0 (weight x charge / budget; longest
  alone 678), ratio 1.044, limit 1.10; Bring-up 354 against 352.0 (longest alone), 1.006.

Not run: the whole test command (``make test`` and the rest), the other configurations' full
suites, the security tests on Phone; for the FAULT, emergency, non-secure line and DVFS request
tests, ``dv/cov_check.py`` and the other Phone tests of ``dv/tests/sys`` (moves, sleep, race,
wakelat, inrush).

Random test of the three units together
---------------------------------------

``mix_random`` (``dv/top/arp_test_sys_mix_random.svh``; ``top_sys_mix_random_phone_s1``, its
10-round run ``top_sys_mix_random_phone_s1_r10`` (``+rounds=10``), ``top_sys_mix_random_bringup_s1``
and ``_s2``) runs the system power-state controller, the
wake-up timer, the debug power requests and power traffic in one run. Rows name every domain but
the last ones (four on Phone, one on Bring-up), which run in dynamic mode with random activity and
belong to no row and no timer mask (the power model does not follow a timer wake pulse into a
dynamic-mode domain). Domain 0 is non-secure and the comparators' attributes are random (a
non-secure comparator programmed by the non-secure world); IRQ_EN holds WKUP and DBG in both
banks, so the timer model checks both lines every cycle. Each round (20 on Bring-up, 4 on Phone)
rewrites a row now and then, may arm a device deny of one domain's entry (the domain ON first,
OFF in the row, a random PARTIAL_BACK), and is either a software move (HOLD random, then
RELEASE; one in five replaced by a sleep request during it) or a sleep through the handshake
with random SYS_WAKE_EN and SYS_WAKE_SRC (comparators, the secure and the non-secure line); one
sleep in five raises an enabled wake input in the sleep request's cycle. During every phase
(entry, asleep, exit, move, held) random steps: debug requests raised and dropped on random
domains (at most three high on Phone, two on Bring-up), software requests to domains outside the
rows in play and, in half the rounds, to domains with the system target (dropped: the queue is
held empty), dynamic activity, comparators programmed one-shot or periodic with values in the
past or ahead, wake inputs, event clears of ranges 10 and 11, reads of SYS_STATUS, SYS_PARTIAL,
SYS_COUNT, SYS_EVT and IRQ_RAW, of comparator registers, DBG_REQ, DBG_ACK, DBG_EVT (either world)
and the timestamp pair. Asleep with nothing due, after a few steps the test applies a cause that
wakes for certain (an enabled wake input, a past value on a comparator the sources name, or the
request withdrawn). A step writes a request to a domain with the system target only while
domains are held (asleep, or IDLE after a move with HOLD), in the rounds that draw it: when the
rounds wrote none, a closing round makes one (a software move with HOLD to a random row, given a
row domain if it names none; once done, a request to the first held domain that may take one
under the same guards; a few random steps; RELEASE); when no debug request rose on a domain held
below ON during a move or the handshake, a second closing round makes one asleep (see "With the
register block's read hold"). The rounds' random draws are those of a run without them. At the
end every debug request falls, every comparator is disabled, the domains
settle where the models expect and the three ranges are read again.

Checks: the system model (the acknowledge at the pins against its steps, the domains at their
rows' modes at its edges, the system registers whenever its fields are out of flux), the timer
model (timestamp, matches, late flags, wake pulses, events, both interrupt lines, every read), the
debug model (hold, dbg_pwrup_ack_o with the domain ON at the pins, DBG_EVT, one event pulse per
cause, every read) and the power model (every transition at the pins, QREQn and the switches
through the pin monitor, the settled state after each round). It fails unless the run made a
software move and a sleep, a timer match woke the system, a debug request raised a domain above
its row during a move or the handshake, and software requests were written both to domains
with the system target and outside the rows; a phase that runs past 40,000 cycles ends the test
naming what it waited for.

Where the models must agree on an order the stimulus keeps away from ties the specification's
windows leave open (a synchronizer's 2 to 3 cycles, a move's completion lag): a debug edge, a
request to a domain with the system target and a wake cause are made only when no load, release
or move completion is due within 24 cycles (none pending, the model's last step taken by the
design, or a domain of the move with a transition through ON still to make); a comparator whose
match is a wake cause gets a value in the past only where a cause may be applied, else one far
ahead; a wake input in the request's cycle comes with a sleep row that cannot be reached at once;
a request to a domain outside the rows waits for the same quiet and is not written under its
debug request, and no debug request rises over a queued request (a load that gives the domain
a system target flushes its queue, which the domain model does not follow). The models cooperate
by the text, with these small additions: the system model takes the timer's
matches from the timer model's cycle-exact prediction (``tmr_exact``, ``match_pending``), and a
domain with its debug hold high is not reached below ON (the hold raises the effective target);
the domain model drops a software request written while the domain has the system target; a
transition during which the system target fell (a release, a reversed entry) may leave the
software target at the mode before the transition (the settled mode of the last cycle valid was
high: the design returns there once the transition has completed), counted as in "How the
reference model predicts the controller" (the domain model); the model prints a ``SYS: PDd's
system target falls ...`` line for each fall it counts only by the close's cycle or after the
close, and the run's total (``system target falls at or after the close of its transition``).

Cover points printed by the run (``SYS MIX`` lines, beside the ``COVERAGE`` lines): the
controller's (rows moved to, slept in and left, wake causes, partial outcomes, reversals), the
timer's and the debug requests', and new ones: a debug request rising on a domain the system
target holds below ON, per controller state (held IDLE, MOVE, ENTER, SLEEP, EXIT); a debug fall
that lets a move, entry or exit go; debug edges per state; requests dropped under the system
target and written outside the rows; wake inputs in the request's cycle; a wake by the
non-secure line alone.

Faults planted for it, one at a time in a scratch copy outside the repository (rtl, dv and the
Makefile copied, built there on Bring-up through the test runner, then removed); both seeds of
the Bring-up test failed each, with the first failure given:

====  ========================================================  ======================================
No.   Fault (one line)                                          Failed by (first failure)
====  ========================================================  ======================================
X1    the system target above the debug hold in the policy      seed 1: the debug model's "PD1:
      unit's effective target (``dbg_hold_i && !sys_use``)      acknowledge high while the domain is
                                                                not ON at the pins" (cycle 894), then
                                                                PD1's transition ON to MEM_RET not
                                                                explained, the acknowledge against
                                                                the system model; seed 2: the same
                                                                for PD0 (cycle 946), then round 1's
                                                                move never done (its bounded wait)
X2    a timer match no wake cause in ``arp_sys_state``          SYS_STATUS's wake cause read (a wake
      (``cause_now[SYS_CAUSE_TMR]`` tied 0)                     input [16], seed 1, or the interrupt
                                                                line [18], seed 2, where the model
                                                                has the timer [17]), then
                                                                sys_sleep_ack_o against the model
====  ========================================================  ======================================

X1 was run with the test as committed but for its last guard (no debug rise over a queued
request), X2 with the revision before that (without the guard on the model's last step); the
other tests of the suite were not run against either.

What was run for it, through the test runner on the committed test and models (earlier
revisions, while the guards above were found, failed on model and stimulus races and are not
counted): ``top_sys_mix_random_bringup_s1`` passed, 6 s, 13,315 aon_clk cycles (4 moves, 16
sleeps, 60 transitions checked, 45 system register reads compared; causes wake input 8, timer 3,
line 1, request withdrawn 4; partial outcomes 1 0 0 2; 6 reversals; new points: debug rise above
the row 1 0 0 2 4 by state, 13 falls letting a move go, 1 request dropped, 1 outside, 5 wake
inputs in the request's cycle, no wake by the non-secure line alone);
``top_sys_mix_random_bringup_s2`` passed, 4 s, 11,059 cycles (7 moves, 13 sleeps, 49
transitions; causes 5 4 2 1 1; partial 1 1 0 0; 3 reversals; above the row 1 1 0 3 0, 7 falls
letting a move go, 1 and 2 requests, 2 wake inputs in the request's cycle).
``top_sys_mix_random_phone_s1`` failed, 47 s, 6,626 cycles: every model check passed (3 moves, 1
sleep reversed by a timer match, 51 transitions checked, debug rises above the row 1 3 0 0 0, 4
falls letting a move go, 5 requests outside the rows), but no software request reached a domain
with the system target, which the test requires: then listed in ``dv/known_failures.txt`` with
that reason, no longer (see "Known failures"); 4 rounds on Phone keep it near 50 s, and more
rounds or another seed were not run on that test. ``make lint`` and ``make elab`` passed on the
revision before the last two guards (test file only since; its format checked again). Not
run: the rest of the suite, the cover check. The non-secure line woke the system alone in none
of the runs, a debug rise above the row during an entry in none (both counted, not required).

The 10-round Phone run, read from a waveform
--------------------------------------------

Run by hand with ``+rounds=10`` on the test and models of that record, seed 1 failed the domain
model at cycle 12,652: ``PD17: transition MEM_RET->FULL_RET not explained``, the model's state
``[mode 1 sw_tgt 1 ...]``, its system target ``@12555 1 @12557 released`` (sleep row 2 loaded at
cycle 12,555, the reversal's load of wake row 1, which does not name PD17, at 12,557, both the
model's dates). The run's 36,313 cycles include the 20,000-cycle settle wait of round 8, which
then ended in the settle check (PD17 at FULL_RET, the model expecting MEM_RET). The run was
repeated on a Phone build with the test runner's flags plus ``--trace-fst`` (a scratch build in
the worktree's build folder, with a scratch module that opens the dump from a time given by a
plusarg, cycles 12,200 to 13,000), and PD17's policy unit (``u_top.g_pd[17].u_policy``) and pins
read from the dump. Cycle N below is the log's and the monitor's cycle N, whose aon_clk rising edge
is at N x 5,000 + 2,500 ps; a flop's value "in N" is its value after that edge:

- 12,554: ``sys_tgt_i`` valid 1, mode MEM_RET, load 1 (the sleep row's load); the effective
  target MEM_RET, ``start`` 1 (the state machine idle at FULL_RET); the software target
  (``u_queue.sw_tgt_q``) FULL_RET, the queue flushed (``q_flush`` 1).
- 12,555: ``sys_tgt_i`` valid 0, mode ON, load 0 (the reversal, one cycle after the load: the
  wake condition was present at the request); the state machine in ST_SEQ towards MEM_RET,
  ``seq_req`` high. Valid was high for that one cycle, in which the transition started.
- 12,556: ``lgcretn_o[17]`` 0 to 1, the only pin step of FULL_RET to MEM_RET (the monitor's record
  opened and closed at its sample of cycle 12,557).
- 12,558: the state machine IDLE, settled MEM_RET (DONE); the software target still FULL_RET (the
  settled mode of cycle 12,554, the last with valid high).
- 12,559: ``start`` towards FULL_RET (effective target FULL_RET, the own software target);
  12,560 to 12,655 the transition through ON (logic switches on from 12,563, isolation off at
  12,619 and on at 12,636, retention save at 12,637, switches off by 12,648), settled FULL_RET
  in 12,655.

Decision: the RTL follows the system target section ("a transition in progress when valid
rises or falls completes first ... the software target is the settled mode of the last cycle in
which valid was high: when valid falls during a transition ... that is the mode before the
transition, so the domain returns to it"); no RTL change. The domain model was wrong, though not
for the reason the log alone suggested (a first pin activity too late for its 30-cycle slack:
it came two cycles after the start). It missed the fall because its reversal was dated one cycle
after the design's (the model takes the wake condition in the step after its entry's load, the
design in the entry's first cycle: fall at 12,557 in the model, seen by the monitor at 12,556 in
the design) and because a record closes before the model's step of the cycle, so at the close
(cycle 12,557, the model's time still 12,556) the fall dated 12,557 counted as after it. The
system model now counts a fall dated up to the close's cycle, and a fall it takes after a close
of a transition towards the falling target as possibly during it when the design's fall (up to
six cycles earlier) may precede the design's completion (up to the completion lag after the
close); see "How the reference model predicts the controller". Either outcome is then accepted
for such a fall (the return and staying), since the pins do not tell on which side of the fall
the design completed; the ``cut`` test checks the return at the pins where the fall lies
certainly inside the transition (a RELEASE, or a move not naming the domain, in an isolation step
of 200 ticks), and the staying where it follows a completed move.

A fault planted in a scratch copy (rtl, dv and the Makefile copied into the worktree's build
folder, built there on Bring-up through the test runner, then removed): C1, the policy unit's
software target set to the settled mode at every DONE completion (``arp_pd_queue``, one line:
``|| res_i.result == RES_DONE`` in the flushed or cancelled branch), so a domain whose system
target fell during its transition keeps the transition's mode. ``cut`` failed: case (a), X not
back at ON within its bounded wait of 30,000 cycles, with no model error (the domain model accepts
either outcome there, as above); ``mix_random`` seed 1 passed on it.

With the model change ``top_sys_mix_random_phone_s1_r10`` is in the suite: 10 rounds on seed 1.
Its rounds draw as in the failing run (the same loads at 12,555 and 12,557), and it ends after the
closing round in 17,184 cycles.

What was run for this, through the test runner unless noted:

- Phone, with the model change and the closing round (one build): ``top_sys_mix_random_phone_s1``
  passed (125 s, 7,291 cycles; the closing round's request to PD4 at cycle 6,251; 4 moves with
  the closing one, 1 sleep) and ``top_sys_mix_random_phone_s1_r10`` passed (235 s, 17,184 cycles;
  the closing round's request at cycle 15,898).
- Bring-up, on the same tree with ``dbg_fclr``: the 35 Bring-up tests of ``dv/tests/sys`` and
  ``dv/tests/wkup`` (every one but ``cut``) passed; the mixed random seeds 1 and 2 in 13,315 and
  11,059 cycles with the counts of the record above (their rounds made their request, so no
  closing round). Then ``top_sys_cut_bringup`` passed (2,986 cycles) and, in the scratch copy,
  failed on fault C1 as listed.
- Phone, on the final tree (the model's messages added; a second build, 3,149 s on a machine at
  a load of about 30): ``top_sys_mix_random_phone_s1`` (7,291 cycles), ``top_sys_random_phone_s1``,
  ``sleep``, ``emerg``, ``fault``, ``moves``, ``cut`` (3,646 cycles), ``dvfs``,
  ``top_dbg_sleep_phone`` and ``top_dbg_fclr_phone`` passed (wall times 150 s to 730 s, three to
  six times the unloaded ones); ``top_sys_mix_random_phone_s1_r10`` and ``top_sys_inrush_phone``
  reached the runner's wall-clock limit of 900 s and count as failed there (the 10-round run had
  reached cycle 14,526 with no error; its log shows ``SYS: PD17's system target falls at cycle
  12557, the cycle its record closes`` at 62,785,000 ps, the model's new count taking the fall
  found above). The same 10-round command, run by hand on that build without the runner's
  limit, passed (17,184 cycles, no ``%Error``; one fall counted by the close's cycle, PD17's at
  12,557). The other Phone tests of ``dv/tests/sys`` (``partial``, ``race``, ``wakelat``,
  ``dvfsreq``, ``faultdown``, ``nswake``, ``redeny``, ``dvfsgov``) and ``top_dbg_fault_phone``
  passed in the same run: 20 of its 22 tests passed, the two time-outs above failed.
- ``make lint-format`` passed (454 files). ``make lint`` and ``make elab`` were not run (no RTL
  changed).


With the register block's read hold
-----------------------------------

The register block holds a read until five cycles after the command before it (register section,
"Access classes"), which moved every command of the random test behind a read. Both Bring-up
seeds of ``mix_random`` then failed, each on the environment's side (no RTL change):

- Seed 1, round 5, SYS_STATUS with the wake cause [16] alone where the system model had [16] and
  [17]. Wake input 2 rose at cycle 2,878 during an entry; comparator 1, enabled by the writes just
  before with a value in the past (a wake source), gave its match pulse in cycle 2,881. The
  synchronized input started the exit in the cycle before the pulse, so the design recorded the
  input only, as the text asks ("the reasons seen in the cycle the exit started"). The model
  takes a wake input from the first cycle the design can start on it and the timer from the
  timer model's pulse of the cycle, which the design takes into an exit of the next cycle; with
  both in its step's cycle it had recorded both as known. It now leaves the cause uncompared when
  a timer pulse of its step's cycle meets a wake input or the request's fall first sure in it.
- Seed 1, round 15, SYS_STATUS read asleep right behind the comparator writes of the applied
  wake: the read, held five cycles after the last write, executed after the match had woken the
  system (0x22022: the exit over, cause [17]), while the model, which takes the match from the
  timer model only once the write has executed, had the controller asleep and out of flux when
  the read was issued (0x3822 expected). A comparator enable while asleep now keeps the system
  registers in flux until the match window of its command has passed (the window the model
  already used without ``tmr_exact``), so that read is not compared.
- Seed 2, the reach check "no debug request raised a domain above its row during a move or the
  handshake" (0 0 0 0 0 by state): the shifted timing moved the random steps, and none of the
  rises met a domain held below ON where ``safe_edge`` allowed it. When the rounds reached none, a
  second closing round now makes one: a sleep in a row that holds the first row domain whose debug
  request is low at a mode below ON, wake input 0 the only wake source, a debug request rising on
  such a domain while asleep, then the wake. The check is unchanged.

Run with these changes on Bring-up: ``top_sys_mix_random_bringup_s1`` passed (11,903 cycles, 8
moves, 12 sleeps, 45 system register reads compared, causes 3 3 1 5 0, debug rises above the row
2 0 0 1 0 by state, so no second closing round) and ``_s2`` passed (11,097 cycles; its second
closing round raised the debug request asleep: above the row 0 0 0 1 0); the 18 other
``top_sys_*_bringup`` tests passed (run one at a time with the test runner's command lines). The
check and the comparisons that failed are unchanged: seed 2's check fails without the closing
round (the run before the change), and seed 1's cause and status comparisons are left out only
in the two cases above. On Phone ``top_sys_mix_random_phone_s1`` passed (5,201 cycles, 69
transitions checked; its rounds raised a debug request above the row during an exit, so no
second closing round). ``top_sys_mix_random_phone_s1_r10`` passed as well.

Known failures
--------------

None of these tests is listed in ``dv/known_failures.txt``.

Earlier, ``top_sys_mix_random_phone_s1`` was listed: its 4 rounds on seed 1 wrote no request to
a domain with the system target, which the test requires (every model check passed). The
closing round (see "Random test of the three units together") makes that request on every seed
when the rounds made none; the run passes and is off the list.

Earlier, ``top_sys_faultdown_bringup`` and ``_phone`` failed: a domain whose way down in a sleep
entry ends in FAULT (its switch-off never acknowledged) went back to ON by itself after its fault
clear, released and in software mode (Bring-up: F cleared to OFF while asleep, its record OFF to
ON opened at cycle 615, before the exit's load at 651; the same after the return with
PARTIAL_BACK 1). The policy unit kept as software target the settled mode from before the failing
transition: while the queue was flushed (the system target valid) the software target followed
the settled mode, and the FAULT's OFF came after that rule. The policy unit's software target is
now OFF from a FAULT on, flushed or not (the system target section and the policy unit's "Own
target" say so); both runs pass with it (Bring-up in the run of every Bring-up top-level test,
Phone 17 s). The RTL before that change is this test's planted fault: both configurations fail on
it.

Earlier, ``top_sys_dvfsreq_bringup`` and ``_phone`` failed: first, on the RTL before
``arp_dvfs_req_merge``, because the same-cycle DVFS_REQ was dropped (fault S14 now); then, with
the merge unit, in (a) gap 0 and gap 1 with DVFS_STATUS 0x00212232 (point 2 requested, frequency
point 2, voltage point 3, busy, step SETTLE) where point 2 was expected, and the same status at
the end of the test. The RTL followed the specification: the DVFS_REQ of point 2 reached the
requested index one cycle after the row's point 1, both during the step to point 3, and after
that step the controller made the frequency step to 2 and the voltage step down to 2, whose
status changes at the last of its 200 settle cycles ("DVFS controller", steps and DVFS_STATUS
timing). The DVFS model ends a voltage step at the regulator acknowledge's fall and reported the
domain settled 40 cycles later, in the middle of those settle cycles (Bring-up, gap 0:
acknowledge fall at cycle 496, the status read at about 545, the controller's settle ending at
about 699). The model's settled state now also waits for the settle cycles after the last
acknowledge fall (a change only for settle times above 36 cycles, which no other test's DVFS
steps use).

Earlier, on the RTL of the earlier text, ``top_sys_random_bringup_s1`` and ``_s2``,
``top_sys_redeny_bringup`` and ``top_sys_redeny_phone`` failed. A
domain whose entry is denied leaves the move; when the move then returns (PARTIAL_BACK 1) to a row
that holds the same domain at another mode, the return is loaded in the cycle after the deny and
``valid`` never falls, so that RTL keeps the drop: the domain never follows the return, which
the model (by the current text: the load clears the drop) waits for (seed 1: round 0, the return
loaded at cycle 444, PD0 never moves; ``redeny``: the return of its part (a) never done within
its bounded wait). At a sleep entry that RTL also takes the kept drop as the domain leaving the
exit (seed 2: round 6, sys_sleep_ack_o falls at cycle 2969 with PD1 still ON, its wake-row mode
OFF, no second DENIED event), which the current text excludes (a drop an earlier move left is not
a leave of the new move). On a scratch copy brought to the current text (above) all four
Bring-up runs passed; the Phone runs were not made on it. They came off the list with the RTL of
the current text (the README's full run).

The random test's own planted fault (S1 in a copy, both Bring-up seeds) failed, but both seeds
also fail unmutated; the Phone seed, which passes, was not run against a fault.

Not covered
-----------

- The domain model accepts both software targets, the mode before and the mode after, for a
  transition whose record closes near a fall of the system target (within the model's windows):
  a design that kept the transition's mode there is caught by the ``cut`` test only (a fall well
  inside an isolation step), not by the random tests. A transition whose first pin activity
  comes more than 30 cycles after its start, with the system target falling in between, is not
  in any test (the model's slack before the first pin activity).
- A thermal trip, a FAULT or a deny of the domain during the transition the system target fell in.
- The dependency raise or debug hold holding a domain above its row.
- The thermal emergency starting during a sleep entry or exit, and the trip during system sleep
  (the trip is run during a software move only); the thermal events' interrupts as wake causes
  through an enabled interrupt line; an emergency arriving while a domain of the move is on its
  way to ON (the domain model takes the emergency OFF as in force from the start of that record,
  so ``emerg`` takes its domain down instead).
- A FAULT in a clock or reset step of a system move (only logic switch acknowledge timeouts);
  an abort under a cluster hold during a move.
- A row's DVFS point with the governor making decisions (the thresholds never decide), and the
  DVFS_REQ pulse strictly before the row's in the same sweep (the sweep gives the same cycle and
  later only: the DVFS_REQ write comes after SYS_CMD).
- SYS_PARTIAL of a domain taken by the emergency while at a row mode other than OFF, reached: not
  compared (the text leaves open whether it was still reached in that cycle).
