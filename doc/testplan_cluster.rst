Test plan: last-man-down cluster idle
=====================================

Top-level tests of the cluster idle units and the policy unit's ABORTED result
(:doc:`uarch_cluster`; :doc:`uarch_policy`, "Cluster hold" and "Abort"; :doc:`uarch_seq`,
"Cancel"; :doc:`registers`, PD_STATUS and interrupt source 18). They run on the top-level
environment of the main test plan (:doc:`testplan`: pin monitor, reference model, scoreboard,
protocol assertions, clock monitors, cycle watchdog) in both configurations, with assertions on.
Expected values come from the specification: the reference model's cluster part and the tests'
own expectations are written from it, not from the design.

How the reference model predicts the clusters
---------------------------------------------

- ``arp_ref_cluster`` keeps per cluster the configuration (CL_CTRL, CL_MEMBERS, CL_HYST) with the
  arrival window of each write (in force from the cycle after it arrives, both values possible
  inside the window), the configuration error and its causes from those registers and the
  model's dependency table (unknown while a dependency row write is in its window), and the state
  machine of the specification's state table with its residency counter.
- The unit decides from the policy units' outputs, which the pins show only within windows: a
  member is down from some cycle within its completion lag after its record closes at the pins
  until before its next record opens (its target rose; it may wait for the cluster domain to come
  up first). The model therefore steps the state machine 20 cycles behind the monitor, so that
  the pins after each cycle are known. Each member's down view is certain when the pins show it
  settled below ON, with no transition, from its completion lag before the cycle to the pins now,
  no own target that may ask for ON (dynamic-mode activity or wake, a software request) and no
  transition of the cluster domain in that time; it is impossible when the pins show it ON or in
  a transition through ON; otherwise either. Every (state, counter) pair the views leave possible
  is kept (at most 64; more is a model error). A deny or FAULT of the cluster domain puts the
  HOLD to RUN change in the window of the domain's completion.
- The hold is recorded per cycle (possible, certain, idle modes). When a cluster domain's record
  closes, the transitions part (``arp_ref_transitions``) tries each start with and without the
  hold that may have been in force in the 16 cycles before the record opened: the own target,
  software or dynamic, lowered to the idle mode, the effective target keeping its order. A
  transition from ON that comes back to ON with nothing switched and no deny is explained only as
  ABORTED, and only when it started under a hold (or in dynamic mode with PD_CTRL abort enable):
  last result ABORTED (PD_STATUS [15], [7:6]), software target ON, the abort stage one of those
  the pins allow (the last ordering stage whose output reached them, or the next one when its
  first output may not have), no PD_DONE or PD_DENY bit. The scoreboard accepts such a record
  only then, and checks that every slot entered and exited (reverse chain order in sequencer
  mode), no switch step, at most one save strobe and no restore; while its stages are undone,
  the reset release and isolation off are checked in the cancel's order (reset released, then
  isolation off, then the clocks) instead of the up path's.
- The settled state and PD_STATUS use the hold: a held domain settles at the lower of its own
  target and the idle mode; the effective target of a cluster domain is compared only when the
  hold was certain (high or low) over the read's window.
- CL_STATUS and CL_MDOWN are predicted per cycle (state, members down and cluster down while not
  IDLE, the causes) and compared over the read's window where every cycle agrees; CL_COUNT is
  checked against the lowest and highest count the entry and abort windows allow (a CL_CMD clear
  in its window); CL_EVT and IRQ_RAW bit 18 with the event-bit windows of the other units. A read
  of the cluster range, of IRQ_RAW or IRQ_STATUS, or of a cluster domain's PD_STATUS, waits 22
  cycles once a cluster has been enabled, so that the state machine has passed its window.

Tests
-----

Every test is listed in ``dv/tests/cluster/tests.txt`` as ``top_<test>_phone`` and
``top_<test>_bringup`` (the random test with ``_s1``). Layout: Bring-up has one cluster, domain 0
with members 1 and 2; Phone four, domain 8 with members 9 to 16, domain 17 with 18 and 19, domain
20 with 21, domain 22 with 23. Members are in dynamic mode, woken by their own wake input; the
cluster domains ask for ON in software mode.

==============  ====================================================================================
Test            What it covers
==============  ====================================================================================
cluster_idle    Last man down in each idle mode: CL_STATUS HOLD with members down and cluster down,
                PD_STATUS settled and effective target at the idle mode, CL_COUNT entries, CL_EVT
                DOWN, IRQ_RAW bit 18, the events cleared. The residency hysteresis measured at the
                pins: the cycles from the member's record closing to the cluster domain's entry at
                CL_HYST 2, 3, 17 and 0 against 1 must differ by exactly max(1, CL_HYST) - 1. The hold
                released: after the member went up and down again the entry waits the whole
                hysteresis. A member waking during the count (COUNT, then RUN; the domain never
                leaves ON; the next count starts from the beginning). The idle mode changed while
                held (the domain follows). The cluster domain's entry denied: the count starts
                again (HOLD to RUN), the next attempt no sooner than the hysteresis. CL_CMD clears
                the counts; disabled, the domain returns to its own target.
cluster_devch   Abort in the device channel entry (devices answering after 40 cycles, the wake 5
                cycles into the entry), each idle mode, both distributor modes: ABORTED, stage
                DEVCH, no clock stop or isolation at the pins, every slot exits, no PD_DONE or
                PD_DENY bit, CL_COUNT aborts, CL_EVT ABORT, interrupt. A device deny with the
                abort pending: DENIED. Two members waking in the same cycle during the entry: one
                abort.
cluster_stage   Abort at each sequencer stage: clock Q-Channels answering after 30 cycles, isolation
                and save delays of 30 ticks. A reference run gives the cycles of each stage at the
                pins; the wake is placed so that the cancel lands in the middle of the clock stop,
                isolation and save stages (ABORTED with that stage), at every cycle from before the
                reset assertion to the first switch step (a reset-stage abort must be among them)
                and after the first switch step (past the point). The outcomes must follow the stage
                order over the offsets. Idle modes FULL_RET and OFF. Every run also checks the point
                of no return (below).
cluster_past    A wake just after the cluster domain's first switch step of the way down (that
                step's delay 100 ticks): the transition completes (settled at the idle mode, DONE,
                PD_DONE bit, DONE interrupt, CL_COUNT entries, CL_EVT DOWN, no abort) and the domain
                comes straight back up (its transition to ON opens within 40 cycles). Each idle
                mode.
cluster_two     Two members waking in the same cycle with the cluster down: the cluster domain comes
                up once, both members ON, CL_STATUS RUN, CL_MDOWN the members still down; every
                member at once; all down again and held after the hysteresis. Each idle mode.
cluster_cfg     Each configuration error cause with its CL_STATUS bit, [4], state IDLE, CFG_ERR and
                the interrupt: empty member set, more than the most members, idle mode 3, the
                cluster domain in its member set, domain index 31, members not dependency children
                (enabled before the rows; the rows written clear it and the cluster holds its
                domain), a later row removing a member's parent bit (the hold falls, the domain
                returns ON), two clusters naming the same domain (Phone; both report it, the error
                clears when one is disabled); disabled, no cause reads.
cluster_random  Every cluster of the layout with random idle modes and hysteresis, random wake
                pulses of the members, random device and clock latencies, the registers rewritten
                and read at random times (model-checked). At the end every cluster held at its idle
                mode, CL_COUNT equal to the entries and aborts the records at the pins show.
cluster_lat     The wake latency target (80 aon_clk cycles plus both domains' programmed step
                delays): every idle mode against every member low mode at the four phases of the
                wake edge against the reference clock, and LGC_ON delays of 12 on the cluster
                domain and 8 on the member, which must add exactly their sum. The worst figure is
                printed; the test fails on a miss. Phone: cluster domain 22, member 23 (the cluster
                domain's slots at their reset types, two of them P-Channel); Bring-up: 0 and 1.
==============  ====================================================================================

Point of no return (cluster_devch, cluster_stage, cluster_past): a wake reaches the cluster
domain's sequencer as a cancel within 10 cycles of the pin's edge (wake synchronizer, the member's
target, the dependency raise, the policy unit's cancel), so a run whose first switch step starts
more than 10 cycles after the wake edge must end ABORTED, and an ABORTED run must show no switch
step.

Cover points
------------

Printed by every top-level test as one ``COVERAGE <test> cluster transitions: ...`` line and
checked by ``dv/cov_check.py`` over the passing top-level tests of both configurations: every
transition of the state table (IDLE to RUN, RUN to COUNT, RUN to HOLD, COUNT to RUN, COUNT to
HOLD, HOLD to RUN by a member, HOLD to RUN by a deny or fault, COUNT or HOLD to RUN by a change of
the cluster domain or member set, to IDLE by the enable, to IDLE by an error), counted by the
model when the states before and after are certain and one cause of the table explains the
change; each abort stage (DEVCH, CLK_STOP, ISO, SAVE, RST), counted by the model when every state
that explains an ABORTED record agrees on it; and a wake past the point of no return, counted by
the test that saw the transition complete and the domain come straight back up.

Findings on the main line's RTL
-------------------------------

- Sequencer cancel (the new point of no return) not yet in the RTL: a wake during the cluster
  domain's clock stop, isolation, save or reset stage completes the transition and the domain
  comes back up (``cluster_stage`` fails its point-of-no-return and stage checks), and PD_STATUS
  [26:24] reads 0 after an abort in the device entry (``cluster_devch``; the abort itself ends
  ABORTED with PD_STATUS [15] set).
- A denied entry of the cluster domain is retried about 8 cycles after the deny instead of after
  the residency hysteresis (``cluster_idle``): the policy unit starts the next attempt before the
  hold falls, and that attempt ends ABORTED once the hold falls (so CL_COUNT counts an abort).
- ``cluster_random``: the scoreboard's bridge check fails when two domains joined by a bridge come
  up together with clock Q-Channel latencies up to 4 cycles (the bridge runs before the other
  domain's clocks report RUN). Not analysed: the check may be stricter than the parallel device
  and clock exit of the sequences section, or the combiner may exit early.

The failing tests are listed in ``dv/known_failures.txt`` with these reasons.

Planted faults
--------------

Each fault is one RTL line changed in a scratch copy of the worktree (outside it, removed
afterwards), on Bring-up; the test must fail on a check the unchanged RTL passes.

====  ===============================================  =======================  =================
Id    Fault                                            Test                     Result
====  ===============================================  =======================  =================
F1    hysteresis off by one: ``arp_cluster`` count     cluster_idle_bringup     fails: the entry
      done with ``>`` instead of ``>=``                                         one cycle late at
                                                                                every CL_HYST
                                                                                above 1 (12, 13,
                                                                                27, 70, 250
                                                                                cycles)
F6    abort reported DONE: ``arp_pd_policy``           cluster_devch_bringup    fails: PD_DONE
      completion after an aborted entry gives                                   bit after the
      ``RES_DONE``                                                              abort, result 1
                                                                                instead of
                                                                                ABORTED
====  ===============================================  =======================  =================

Not run (no build time was left): hold not released (``arp_cluster`` HOLD leaves only
on a deny), configuration cause [11] never raised, the down event counted only in HOLD (a wake
past the point of no return), the hold above the dependency raise in ``arp_pd_policy`` (the
cluster wake latency), CL_MDOWN from the wants-up bits, and faults for ``cluster_two``,
``cluster_random`` and ``cluster_stage`` (the last fails on the main line's RTL already).

What was run
------------

On Bring-up only, with the main line's RTL: ``verilator --lint-only`` of both test benches with
the new environment and tests; one build of the Bring-up bench and every Bring-up test of the
list run on it, then the fixes below and a second build. The Phone bench was not built: on the
shared machine (load average 50 to 67) one Bring-up build took 71 minutes and the Phone build did
not finish in the time left, so no Phone test of this plan has been run.

First build, Bring-up: ``cluster_past``, ``cluster_two`` and ``cluster_lat`` passed (cluster wake
latency 67 aon_clk cycles worst over every idle mode, member low mode and wake phase, limit 80;
the LGC_ON delays of 12 and 8 added exactly 20), and ``top_random_bringup_s1``,
``top_reset_bringup`` and ``top_dyn_act_bringup`` passed with the new environment.
``cluster_idle`` measured the hysteresis exactly (entry 10 cycles after the member's record
closed at CL_HYST 0 and 1, 11, 12 and 26 at 2, 3 and 17, 69 at 60, 249 at 240) and failed on the
deny retry above, on an expectation of the test (the count after a member set change starts at
the change, not when the domain is ON: fixed) and on CL_COUNT (11 entries where the test counted
12; not analysed, a read was added to place it). ``cluster_cfg`` passed its own checks and failed
on the model's CFG_ERR event prediction (fixed). ``cluster_devch`` and ``cluster_stage`` failed as
listed above; ``cluster_devch`` also read PD_STATUS while the member was still coming up, where
the model predicts the raise bit from the settled pins (the read now waits for the member).
``cluster_random`` failed on the bridge check above.

Second build (those fixes), Bring-up: ``cluster_past``, ``cluster_two``, ``cluster_lat`` (67
cycles again), ``top_random_bringup_s1``, ``top_reset_bringup`` and ``top_dyn_act_bringup``
passed; ``cluster_idle``, ``cluster_devch``, ``cluster_stage`` and ``cluster_random`` failed as
listed in ``dv/known_failures.txt``; ``cluster_cfg`` failed on the model again (a disable followed
at once by a new enable was lost in the model, so the error's rise was not predicted) and
``cluster_idle`` read CL_COUNT before the last entry had been counted: both fixed in the model and
the test afterwards. The planted faults F1 and F6 were run on this build. Cover points seen over
these runs: every transition of the state table but HOLD to RUN by a deny and COUNT or HOLD to RUN
by a change (the model's views are uncertain around them, so it does not count them), no abort
stage (DEVCH is not decided at the pins, where a cancel in the first cycle of the clock stop
stage looks the same, and the RTL reports no stage yet), and the wake past the point of no return
(44); ``dv/cov_check.py`` was not run.

Third build (the model's configuration writes in order, the count read after the last entry),
Bring-up: 7 passed (``cluster_past``, ``cluster_two``, ``cluster_cfg``, ``cluster_lat``,
``top_random_bringup_s1``, ``top_reset_bringup``, ``top_dyn_act_bringup``), 4 failed, all listed
(``cluster_idle`` now only on the deny retry and what follows from it: an abort counted and its
stage read 0; ``cluster_devch``, ``cluster_stage``, ``cluster_random`` as before). No Phone test
was run on any build.
