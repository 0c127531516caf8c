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
  and no own target that may ask for ON (dynamic-mode activity or wake, a software request) in
  that time; it is impossible when the pins show it ON or in a transition through ON; otherwise
  either. A member waiting for its cluster domain to come up shows that wait in its own target,
  so a transition of the cluster domain does not make a quiet member's view uncertain (a deny or
  FAULT of the cluster domain under the hold is then decided). Every (state, counter) pair the
  views leave possible is kept (at most 64; more is a model error). A deny of the cluster domain
  puts the HOLD to RUN change in the window of the domain's completion; a FAULT (which the pins
  do not show: the record stays open until the clear) in the window the test gives from the
  pins, the cycle the withheld step's enables changed plus the acknowledge timeout, plus or minus
  8 cycles, given before the model steps into it.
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
- PD_STATUS [13] (raised by a child) is the dependency matrix's raise: some child's ``need_on``,
  which is high while the child's target uses ON, before its transition opens at the pins (a
  member woken while its cluster domain is down, or whose cluster domain's entry is denied or
  cancelled, waits with its target ON for the parent). The model predicts 1 while a child is
  settled ON, 0 when no child may need ON, and compares neither the bit nor the effective target
  otherwise (a child in a transition that uses ON may have ended it in a FAULT the pins do not
  show).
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

================  ==================================================================================
Test              What it covers
================  ==================================================================================
cluster_idle      Last man down in each idle mode: CL_STATUS HOLD with members down and cluster
                  down, PD_STATUS settled and effective target at the idle mode, CL_COUNT entries,
                  CL_EVT DOWN, IRQ_RAW bit 18, the events cleared. The residency hysteresis
                  measured at the pins: the cycles from the member's record closing to the cluster
                  domain's entry at CL_HYST 2, 3, 17 and 0 against 1 must differ by exactly max(1,
                  CL_HYST) - 1. The hold released: after the member went up and down again the
                  entry waits the whole hysteresis. A member waking during the count (COUNT, then
                  RUN; the domain never leaves ON; the next count starts from the beginning). The
                  idle mode changed while held (the domain follows). The cluster domain's entry
                  denied: the count starts again (HOLD to RUN), the next attempt no sooner than the
                  hysteresis. CL_CMD clears the counts; disabled, the domain returns to its own
                  target.
cluster_devch     Abort in the device channel entry (devices answering after 40 cycles, the wake 5
                  cycles into the entry), each idle mode, both distributor modes: ABORTED, stage
                  DEVCH, no clock stop or isolation at the pins, every slot exits, no PD_DONE or
                  PD_DENY bit, CL_COUNT aborts, CL_EVT ABORT, interrupt. A device deny with the
                  abort pending: DENIED. Two members waking in the same cycle during the entry: one
                  abort.
cluster_stage     Abort at each sequencer stage: clock Q-Channels answering after 30 cycles,
                  isolation and save delays of 30 ticks. A reference run gives the cycles of each
                  stage at the pins; the wake is placed so that the cancel lands in the middle of
                  the clock stop, isolation and save stages (ABORTED with that stage), at every
                  cycle from before the reset assertion to the first switch step (a reset-stage
                  abort must be among them) and after the first switch step (past the point). The
                  outcomes must follow the stage order over the offsets. Idle modes FULL_RET and
                  OFF. Every run also checks the point of no return (below).
cluster_past      A wake just after the cluster domain's first switch step of the way down (that
                  step's delay 100 ticks): the transition completes (settled at the idle mode, DONE,
                  PD_DONE bit, DONE interrupt, CL_COUNT entries, CL_EVT DOWN, no abort) and the
                  domain comes straight back up (its transition to ON opens within 40 cycles). Each
                  idle mode.
cluster_two       Two members waking in the same cycle with the cluster down: the cluster domain
                  comes up once, both members ON, CL_STATUS RUN, CL_MDOWN the members still down;
                  every member at once; all down again and held after the hysteresis. Each idle
                  mode.
cluster_cfg       Each configuration error cause with its CL_STATUS bit, [4], state IDLE, CFG_ERR
                  and the interrupt: empty member set, more than the most members, idle mode 3, the
                  cluster domain in its member set, domain index 31, members not dependency children
                  (enabled before the rows; the rows written clear it and the cluster holds its
                  domain), a later row removing a member's parent bit (the hold falls, the domain
                  returns ON), two clusters naming the same domain (Phone; both report it, the error
                  clears when one is disabled); disabled, no cause reads.
cluster_random    Every cluster of the layout with random idle modes and hysteresis, random wake
                  pulses of the members, random device and clock latencies, the registers rewritten
                  and read at random times (model-checked). At the end every cluster held at its
                  idle mode, CL_COUNT equal to the entries and aborts the records at the pins show.
cluster_lat       The wake latency target (80 aon_clk cycles plus both domains' programmed step
                  delays): every idle mode against every member low mode at the four phases of the
                  wake edge against the reference clock, and LGC_ON delays of 12 on the cluster
                  domain and 8 on the member, which must add exactly their sum. The worst figure is
                  printed; the test fails on a miss. Phone: cluster domain 22, member 23 (the
                  cluster domain's slots at their reset types, two of them P-Channel); Bring-up: 0
                  and 1.
cluster_fault     A FAULT of the held cluster domain (idle mode OFF, CL_HYST 600, ACK_TIMEOUT 150):
                  its logic segments withhold the switch-off acknowledge, so the way down under the
                  hold ends in FAULT (PD_STATUS fault, step LGC_OFF, code logic switch, checked
                  against the model). The hold falls and the count starts again: CL_STATUS COUNT
                  with the member down and the cluster not down, and HOLD again only after the whole
                  hysteresis, with the domain still in FAULT (no clear without software). The
                  software clear takes it to OFF under the hold (CL_STATUS HOLD, cluster down); the
                  member's wake raises it (RUN); software asks for ON again (the own target after a
                  FAULT is OFF); the member down again holds it no sooner than the hysteresis after
                  the member's record closed.
cluster_restar    Restarts and stops of an enabled cluster (CL_HYST 300): a member set change while
                  held (member b, down and a dependency child, added): the domain's transition up
                  opens within 40 cycles of the write, CL_STATUS COUNT, and the next entry 300 to
                  360 cycles after the write; a cluster domain change in the middle of a count (to
                  the first member, now in software mode ON and a parent of member b as well): the
                  new domain's entry 300 to 360 cycles after the write (not the rest of the old
                  count), the old domain never leaves ON; the enable cleared while counting:
                  CL_STATUS IDLE and the domain stays ON for 360 cycles; enabled again and held,
                  idle mode 3 written: the hold falls (the domain's transition up within 40 cycles),
                  CL_STATUS IDLE with cause [9]; the idle mode written back: the error clears and
                  the domain is held again 300 to 360 cycles after the write.
================  ==================================================================================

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
that explains an ABORTED record agrees on it (at the record's close, or, when the pins leave two
stages open, after the PD_STATUS read that leaves one); and a wake past the point of no return,
counted by the test that saw the transition complete and the domain come straight back up. The
model counts a change from HOLD to COUNT as HOLD to RUN (by its one cause) and RUN to COUNT, and
a change of the cluster domain or member set by the write's arrival window: when every state was
COUNT or HOLD at its start, none could leave them by another cause under the values before the
write and the new values run without error.

Where each point is reached by a passing test: HOLD to RUN by a deny or fault in
``cluster_fault`` (the FAULT; the deny only in ``cluster_idle``, a listed known failure); COUNT or
HOLD to RUN by a change in ``cluster_restart``; to IDLE by the enable and by an error in
``cluster_restart`` and ``cluster_cfg``; the abort stage DEVCH in ``cluster_devch``; SAVE in
``cluster_stage`` (idle mode FULL_RET, whose way down has the retention save step, with a
STEP_SAVE delay of 30 ticks and the member's wake placed in the middle of the save stage from the
reference run's stage cycles). No point is left unchecked by ``dv/cov_check.py``.

Findings on the main line's RTL
-------------------------------

- A denied entry of the cluster domain is retried about 8 cycles after the deny instead of after
  the residency hysteresis (``cluster_idle``): the policy unit starts the next attempt before the
  hold falls, and that attempt ends ABORTED once the hold falls (so CL_COUNT counts an abort).
  An RTL issue; ``cluster_idle`` is a listed known failure on both configurations.
- ``cluster_devch`` failed on PD_STATUS [13] after the deny with an abort pending (result DENIED,
  the member's wake raised 5 cycles into the entry): the read, 10 cycles after the deny, found the
  bit set where the model predicted 0. By the register section ([13] raised by a child) and the
  dependency matrix (``raise_o[p]`` = OR over the children c of ``A[c][p]`` and ``need_on_i[c]``;
  ``need_on_o`` high while the effective target is ON), the bit is 1 while the member, woken and
  waiting for its parent, has its target ON, before its own transition opens at the pins. The
  model predicted the bit from the children settled ON only: the model was wrong, not the RTL
  (fixed, see "How the reference model predicts the clusters": that read is now not compared;
  the abort runs read PD_STATUS once the member is ON, where the bit is compared and reads 1).
- Earlier findings no longer seen on this RTL: the sequencer's cancel is in the RTL
  (``cluster_stage`` passes with every stage, and PD_STATUS [26:24] reads DEVCH after an abort in
  the device entry); ``cluster_random`` passes (the bridge check failure of an earlier run was not
  analysed and did not recur with seed 1).

The failing tests are listed in ``dv/known_failures.txt`` with these reasons.

Planted faults
--------------

Each fault is one RTL line changed in a scratch copy of the worktree (outside it, removed
afterwards), on Bring-up; the test must fail on a check the unchanged RTL passes. F1 and F6 were
run on an earlier RTL (before the sequencer's cancel); F7 to F13 on the RTL of the runs below,
one at a time in one scratch copy with this plan's model and tests, which passed the four tests
unchanged.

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
F7    a FAULT does not release the hold:               cluster_fault_bringup    fails: CL_STATUS
      ``arp_cluster`` ``cd_left`` without                                       HOLD after the
      ``cd_flt_evt_q``                                                          FAULT where COUNT
                                                                                is expected (test
                                                                                and model)
F8    no restart on a change: ``arp_cluster`` change   cluster_restart_bringup  fails: HOLD, not
      branch of the state machine never taken                                   COUNT, after the
      (``1'b0 &&``)                                                             member set change,
                                                                                next entry 40
                                                                                cycles after the
                                                                                write (300 to 360
                                                                                expected); the new
                                                                                cluster domain
                                                                                down 178 cycles
                                                                                after its write
F9    an error does not stop the cluster:              cluster_restart_bringup  fails: CL_STATUS
      ``arp_cluster`` IDLE condition without ``err``                            HOLD under idle
                                                                                mode 3 (IDLE
                                                                                expected), the
                                                                                domain down 8
                                                                                cycles after the
                                                                                mode written back
                                                                                (test and model;
                                                                                the RTL's
                                                                                a_err_idle too)
F10   the enable does not stop the cluster:            cluster_restart_bringup  fails: the RTL's
      ``arp_cluster`` IDLE condition ``err`` only                               a_off_idle and
                                                                                a_leave_idle from
                                                                                cycle 15 (the
                                                                                error limit ends
                                                                                the run before the
                                                                                test's checks)
F11   a cancel in the save stage reported as ISO:      cluster_stage_bringup    fails: PD_STATUS
      ``arp_seq_order`` ``PH_SAVE`` stage                                       abort stage ISO
      ``ABORT_ISO``                                                             for a cancel in
                                                                                the save stage
                                                                                (test and model;
                                                                                wake offsets 88,
                                                                                97, 98 among
                                                                                others)
F12   aborts not counted: ``arp_cluster``              cluster_devch_bringup    fails: CL_COUNT
      ``evt_d.aborted`` tied low                                                aborts 0 (6
                                                                                expected), CL_EVT
                                                                                without ABORT,
                                                                                the two-member
                                                                                abort not counted
F13   idle mode 3 not a cause: ``arp_cluster``         cluster_restart_bringup  fails: CL_STATUS
      ``cause_d.mode`` tied low                                                 HOLD with no cause
                                                                                under idle mode 3
                                                                                (IDLE, [9]
                                                                                expected), the
                                                                                domain down 8
                                                                                cycles after the
                                                                                mode written back
                                                                                (test and model)
====  ===============================================  =======================  =================

Not run: hold not released by a member (``arp_cluster`` HOLD leaves only on a deny), configuration
cause [11] never raised, the down event counted only in HOLD (a wake past the point of no return),
the hold above the dependency raise in ``arp_pd_policy`` (the cluster wake latency), CL_MDOWN
from the wants-up bits, and faults for ``cluster_two``, ``cluster_random``, ``cluster_cfg``,
``cluster_past`` and ``cluster_lat``. No fault was planted on Phone.

What was run
------------

On the main line's RTL of this branch (the sequencer's cancel in, the deny retry of
``cluster_idle`` not yet fixed), with the model and tests of this plan: ``verilator --lint-only``
of the Bring-up bench; then every test of ``dv/tests/cluster/tests.txt`` on both configurations,
with ``top_dep`` on both and ``top_dyn_dep_bringup`` and ``top_random_bringup_s1`` (tests that
read PD_STATUS of parents, whose raise bit the model now predicts differently), three times:

- First model: Bring-up 12 of 13 passed (``cluster_idle`` failed, listed); Phone 9 of 11
  (``cluster_idle``, and ``cluster_devch``: on Phone the sequencer-mode aborts of the four slots,
  devices answering after 40 cycles, keep the cluster domain's record open about 525 cycles,
  longer than the 256 cycles of history the cluster model kept, so the model could not see the
  hold at the record's start and left the ABORTED record unexplained; the test's own checks
  passed).
- With the history lengthened to 1024 cycles: Bring-up 12 of 13, Phone 10 of 11.
- Final (the raise bit predicted 1 only for a child settled ON): Bring-up 12 of 13, Phone 10 of
  11.

In every run ``cluster_idle`` fails on both configurations, listed (the deny retry; on Phone also
the CFG_ERR read). ``cluster_lat``: 79 aon_clk cycles worst on Phone (both domains in FULL_RET, the
cluster domain's slots at their reset types; 73 to 79 over every pair of idle mode and member low
mode and every wake phase), 67 on Bring-up, limit 80; the LGC_ON delays of 12 and 8 add exactly 20
on both. Cover points over the passing tests of both configurations (the cluster lines of
``dv/cov_check.py``, second and final runs alike): IDLE to RUN 1, RUN to COUNT 33, RUN to HOLD 189,
COUNT to RUN 3, COUNT to HOLD 32, HOLD to RUN by a member 237, by a deny or fault 2
(``cluster_fault``), by a change 4 (``cluster_restart``), to IDLE by the enable 6 and by an error 5
(``cluster_restart``, ``cluster_cfg``); abort stages DEVCH 14, CLK_STOP 4, ISO 16, SAVE 14, RST 12;
past the point of no return 42. No cluster hole; the check's other holes (mode pairs, corner cases,
security points) come from running only these tests, not the whole suite.

The planted faults F7 to F13 (above), on Bring-up. ``make lint`` and ``make elab``: clean. The
whole ``make test`` was not run, nor any Phone test other than those named here.
