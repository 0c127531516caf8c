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
  mode), no switch step, at most one save strobe, and one restore strobe exactly when the reset
  was asserted after a completed save (between the assertion and the release); while its stages
  are undone, the reset release and isolation off are checked by the up path's rules (sequences,
  "Abort of a down leg and its undo": reset released only with power, isolation on, the restore
  done and the clocks running again; isolation off only with the reset released and the clocks
  running); the domain's clocks may run again from their first edge after the stop, with no
  save strobe, and no switch step may follow.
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
``top_<test>_bringup`` (the random test with ``_s1``; ``cluster_share_en`` on Phone only), but
``mix_random``, which is in ``dv/tests/mix/tests.txt`` (``top_mix_random_phone_s1``,
``top_mix_random_bringup_s1`` and ``top_mix_random_bringup_s2``). Layout: Bring-up has one
cluster, domain 0 with members 1 and 2; Phone four, domain 8 with members 9 to 16, domain 17 with
18 and 19, domain 20 with 21, domain 22 with 23. Members are in dynamic mode, woken by their own
wake input; the cluster domains ask for ON in software mode.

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
cluster_restart   Restarts and stops of an enabled cluster (CL_HYST 300): a member set change while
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
cluster_share_en  A cluster (k1) enabled on the cluster domain that another enabled cluster (k0)
                  holds (Phone only: Bring-up has one cluster). The members OFF in software mode,
                  dependency children of the cluster domain, which is at FULL_RET; k1 written
                  disabled on it with idle mode MEM_RET, then k0 enabled with idle mode OFF,
                  CL_HYST 0 on both: k0 holds the domain at OFF. Then the CL_CTRL write of k1
                  that changes only the enable: at once, after an enable and a disable (k0
                  holding the domain again before the second enable), or as an enable, a disable
                  and an enable written in a row (the disable kept 0, 4 or 8 cycles). After each
                  enable k1 holds nothing: PD_STATUS of the domain read back to back until it
                  settles, its settled mode and effective target OFF or FULL_RET in every read,
                  never MEM_RET; at the pins never settled at MEM_RET; in its transition up (k0's
                  hold fallen on the shared-domain error) within 40 cycles of the write;
                  settled at FULL_RET at the end, and still 200 cycles later; CL_STATUS of both
                  clusters IDLE with [4] and cause [12] alone, CL_EVT CFG_ERR on both. Cluster
                  domains 0 (the CL_CTRL field's reset value), 13 and 22; cluster pairs with k1
                  below and above k0.
mix_random        Clusters, energy counting and budget throttling under power traffic in one run
                  (below, "Clusters with the energy unit"): episodes in which every member goes down
                  and a member's wake follows the cluster domain's transition down by a random
                  offset (ABORTED in a random stage, past the point of no return, or after the
                  entry), member wake pulses and software requests, idle mode and hysteresis
                  rewrites, with every energy counter counting, weights changed, every throttle
                  down to its floor and back, a thermal cap in some rounds; every model at once.
================  ==================================================================================

Point of no return (cluster_devch, cluster_stage, cluster_past): a wake reaches the cluster
domain's sequencer as a cancel within 10 cycles of the pin's edge (wake synchronizer, the member's
target, the dependency raise, the policy unit's cancel), so a run whose first switch step starts
more than 10 cycles after the wake edge must end ABORTED, and an ABORTED run must show no switch
step.

Clusters with the energy unit
-----------------------------

``mix_random`` (``arp_test_mix_random`` on ``arp_test_mix_base``, the energy tests' base with the
PLL, DVFS and thermal checker) runs the cluster model, the energy model with its throttle models
(cycle-exact, :doc:`testplan_energy`) and the DVFS, PLL and thermal models together. Set-up: every
DVFS domain's PLL, table and power domains (Phone 0 to 7; Bring-up 0 and 1, so that the cluster
domain and a member are in DVFS domain 0), weights of every class at or above 0x100 and factors
at or above 0x40 (so that every present weight is at least 1 and a budget of 0 is below every
group's window energy), sensor 0 sampled with a warm cap per DVFS domain, IRQ_EN with ENERGY only;
every cluster of the layout with its members as dependency children, each member at random in
dynamic mode (the first always; floor and idle hysteresis drawn) or in software mode at ON (a low
mode drawn), a random idle mode and CL_HYST 1 to 40. Each round, for each cluster not in an
episode, one of:

- an episode (only from the cluster domain settled ON): the cluster domain's device latency (0 to
  40 cycles), clock Q-Channel latency (0 to 30), STEP_ISO and STEP_SAVE delays (0 to 30 ticks)
  and, in one episode of three, a delay of the first switch step of either leg (20 to 79 ticks)
  drawn; every member down (wakes low, software members requested to their low mode); a forked
  watcher waits for the cluster domain's transition from ON to open at the pins and raises a
  dynamic member's wake a random number of cycles later (within the stages' sum, or past it in
  one episode of five). The outcome at the pins: ABORTED (checked: opened before the wake; then
  PD_STATUS read once the member is ON: settled ON, last result ABORTED, the abort stage the pins
  show or the next one), past the point of no return (checked: the first switch step no more
  than 10 cycles after the wake; the next transition, to ON, opens within 40 cycles of the close;
  counted as the cover point), or the entry complete before the wake (the domain at the idle
  mode); anything else fails. The cluster's member and configuration writes wait for the
  episode's end (the woken member ON);
- member traffic: wake levels of dynamic members, ON or low-mode requests of software members (at
  most one outstanding request per member);
- an idle mode rewrite (CL_CTRL) or a hysteresis rewrite (CL_HYST 0 to 49).

Then in every round: power requests on the domains outside the clusters (Phone 0 to 7) and idle
gating of their clocks (class ON_IDLE); two to six energy writes (weights and factors with random
byte enables, counter clears, EB_GROUP, EB_EVT clears, IRQ_RAW bit 19 clears); DVFS requests; the
sensor's temperature toggled between 300 and 520 (above warm) in one round of three; three to six
reads at random times (CL_STATUS, CL_MDOWN, CL_COUNT, CL_EVT, PD_STATUS, both counter words with
the snapshot or the high word alone, EN_PW, EB_CTRL to EB_LAST_HI, DVFS_STATUS, IRQ_RAW). Each
throttle moves through three phases, followed from the energy model's decision log: budget and
release level 0 (every window over: lowered to ``max(f, min(T, R) - 1)``, then FLOOR decisions)
until a decision leaves the cap at the floor, drawn below the top point; then budget and release
level 0xFFFFFFFF with 1 to 3 release windows (every window under: under counting, raised) until the
cap is back at the top after a raise; then one to three rounds of budgets and release levels
drawn around the group's present energy, windows 2^4 to 2^7 and random enables (hold, abandoned
windows). The rounds go on (at least 12 on Phone, 60 on Bring-up, at most 40 more) until every
throttle has fallen to its floor and risen back at least once; the end fails otherwise.

Checked besides the models' own checks (every transition at the pins, every read of the cluster
and energy ranges, CL_STATUS, CL_MDOWN, CL_COUNT and CL_EVT over their windows, the energy unit's
read data, event bits and cap output in every cycle, the DVFS controllers' steps): IRQ_RAW bit 19
and ``irq_s_o`` against the energy model's event pulses since the last clear (not compared when a
pulse falls in the clear's or the read's window); DVFS_STATUS (effective point, requested index,
capped bit) against the DVFS model when it is settled before and after the read with no change of
its target in between. At the end: every member down, the caps released and the throttles
disabled, every cluster HOLD (members down, cluster down, no error) with its domain at the idle
mode, CL_COUNT equal to the entries and aborts the records at the pins show, every energy register
read, the PLL, DVFS and thermal status and event registers. A PD_STATUS read is made only while the
domain cannot start a transition during it (the reference model does not predict the busy bit of
a transition it cannot see yet, see the findings below). Every wait is bounded and names what it
waited for; the watchdog is sized from the rounds.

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

- ``mix_random_bringup`` seed 1 fails at cycle 20,760 on the scoreboard's dependency check (PD1 in a
  transition through ON while its parent PD0 is not ON) and its count of device exit requests (PD0's
  record FULL_RET to ON: 3 exit requests for 2 slots). The cluster domain PD0 had gone to FULL_RET
  past the point of no return (the member's wake 7 cycles before the record closed) and came
  straight back up; in that episode its devices answered after 5 cycles, its clock Q-Channels after
  26, STEP_ISO 1 tick. A scratch trace of the policy unit's device and sequencer requests and of the
  pins (outside the repository) shows the way up: sequencer answer at cycle 20,724 (isolation off),
  device exit requested at 20,725 and answered at 20,743, then the device channel request raised a
  second time at 20,746 while the sequencer's mode did not yet read ON (the clocks still going to
  RUN), so the P-Channel slot 1 saw a second PREQ with PSTATE ON (20,748 to 20,761); the domain
  completed ON at 20,756 (the member's parents ready at 20,757) during that second handshake, and
  the member's transition opened at 20,760, one cycle before PD0's record closed at the pins. No
  switch, isolation, reset or clock was removed under a device: PD0 was already powered and out of
  isolation, and the second request asks the P-Channel device for the state it is in. An RTL issue
  (the device exit asked for again once answered, when the clocks reach RUN later than the devices
  exit). Seed 2 and Phone seed 1 do not meet it. Fixed in the policy unit's state machine (the
  device exit is requested once per EXIT state: no second request once it is answered, with an
  assertion that none is in flight then); ``top_mix_random_bringup_s1`` passes with the fix
  (70 s on the loaded machine), with ``top_mix_random_bringup_s2`` and the Bring-up power and
  cluster tests ``onoff``, ``deny``, ``dyn_deny``, ``bridge``, ``timeout``, ``faultexit``,
  ``random`` (seed 1), ``cluster_stage``, ``cluster_past`` and ``cluster_random`` (seed 1). The
  unfixed RTL is the planted fault of this finding: the seed fails on it.
- The reference model predicts PD_STATUS from the settled state: a read of a cluster domain's
  PD_STATUS at a random time found the busy bit set (and the effective target at the idle mode,
  or the raise bit) while the model had the domain settled ON with no transition at the pins: the
  hold had started the transition down, or a member's wake its abort, a few cycles before the
  read sampled and before the pins showed it (four reads in the first Bring-up run of
  ``mix_random``). PD_STATUS [4] is the busy bit of a transition in progress (the register
  section): the model was wrong, not the RTL;
  ``mix_random`` reads PD_STATUS only while the domain cannot start a transition during the read.

The failing tests are listed in ``dv/known_failures.txt`` with these reasons.

Planted faults
--------------

Each fault is one RTL line changed in a scratch copy of the worktree (outside it, removed
afterwards), on Bring-up; the test must fail on a check the unchanged RTL passes. F1 and F6 were
run on an earlier RTL (before the sequencer's cancel); F7 to F13 on the RTL of the runs below,
one at a time in one scratch copy with this plan's model and tests, which passed the four tests
unchanged. F14 on the RTL of the ``mix_random`` runs, in a scratch copy whose changed line
selects the faulty expression while a plusarg is given (one build for the fault and the
unchanged run, which passed seed 2 and failed seed 1 only on the finding above, at cycle
20,760).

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
F14   a member set bit ignored: ``arp_cluster``        mix_random_bringup       fails: CL_STATUS
      ``members`` without the lowest member of         (seeds 1 and 2)          HOLD with members
      CL_MEMBERS                                                                down (0x7) where
                                                                                the model has RUN,
                                                                                from cycle 637
                                                                                (seed 1); seed 2:
                                                                                the cluster
                                                                                domain's abort not
                                                                                explained by the
                                                                                model (cycle
                                                                                2,113), CL_COUNT
                                                                                and PD_STATUS
                                                                                reads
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

``mix_random`` ("Clusters with the energy unit"), on the RTL of this line with Verilator 5.052,
run by ``dv/run_tests.py`` on the shared machine under load (a load average of about 12 on 8
cores), final code:

- ``top_mix_random_phone_s1`` passed: 105 s, 11,407 cycles, 12 rounds, 12 episodes (4 ABORTED,
  3 past the point of no return, 5 entries complete before the wake), 120 transitions checked,
  1,005 APB transfers; CL_COUNT entries and aborts per cluster 7/0, 5/2, 2/2, 3/0, equal to the
  pins; cluster cover points RUN to COUNT 16, COUNT to HOLD 16, HOLD to RUN by a member 17, abort
  stages ISO 1, SAVE 2, RST 1, past the point of no return 3.
- ``top_mix_random_bringup_s2`` passed: 19 s, 26,634 cycles, 60 rounds, 24 episodes (12
  ABORTED, 7 past, 5 before the wake), 108 transitions; CL_COUNT 14 entries and 12 aborts;
  IDLE to RUN 1, RUN to COUNT 26, COUNT to RUN 5, COUNT to HOLD 21, HOLD to RUN by a member 20;
  abort stages DEVCH 9, CLK_STOP 1, ISO 1, SAVE 1; past the point 7.
- ``top_mix_random_bringup_s1`` failed before the fix (16 s, 27,560 cycles): the two scoreboard
  errors of the finding above at cycle 20,760, nothing else (24 episodes, 15 ABORTED, 7 past; CL_COUNT 11
  entries and 15 aborts equal to the pins; abort stages DEVCH 10, CLK_STOP 3, ISO 1, SAVE 1).
- Earlier runs of the test while it was written: the first Bring-up run failed on four PD_STATUS
  reads of the cluster domain (the model's finding above; the reads are now guarded); a Phone
  run of that first code passed (71 s, 9,404 cycles).
- F14 (above) and the energy plan's F7, in one scratch copy (the fault line selected by a
  plusarg; the copy's unchanged run passed seed 2 and failed seed 1 on the finding only):
  F14 failed seed 1 (69 errors, the first a CL_STATUS read at cycle 637) and seed 2 (67, the first
  the model's unexplained ON to ON record of PD0 at cycle 2,113); F7 failed both (energy model:
  a missing RAISED event pulse and the cap output one point low, at the unit's cycles 851 and
  907). The trace of the finding came from the same copy with a plusarg-selected print of the
  policy unit's requests and the pins.
- No cover point of this plan was reached that the other tests had not reached; compared with
  ``top_cluster_random_bringup_s1`` (run on this line: no abort, no wake past the point of no
  return) this test reaches every abort stage but RST on Bring-up and ISO, SAVE and RST on Phone,
  and wakes past the point of no return, at random offsets. Its Bring-up seed 1 reached the way up
  of the finding above, which no other test of the suite reports. ``make lint`` and
  ``make elab``: clean. The rest of the suite and ``dv/cov_check.py`` were not run.
