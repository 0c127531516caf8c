Test plan: power path at the top level
======================================

Top-level tests of the power path that the main test plan (:doc:`testplan`) leaves open: dynamic
mode, the wake latency target, and two corner cases of the requirements (a wake in the same cycle
that QACCEPTn falls; dependency reprogramming while transitions are in flight). They run on the
top-level environment of the main test plan (pin monitor, reference model, scoreboard, protocol
assertions, clock monitors, cycle watchdog) in both configurations, with assertions on, and are
listed in ``dv/tests/power/tests.txt`` (``top_<test>_phone`` and ``top_<test>_bringup``). Expected
values come from the specification: the policy unit's behaviour in :doc:`units_power` and
:doc:`uarch_policy`, the ordering rules and the wake latency budget in :doc:`sequences`, and the
register map in :doc:`registers`.

Dynamic mode in the reference model
-----------------------------------

The reference model predicts the own target of every domain in dynamic mode itself, from the
PD_CTRL and PD_WAKE_MASK writes and the activity and wake levels at the pins, with the hysteresis
and the timing allowance of the main test plan (:doc:`testplan`, "Reference model"); it checks
every closed transition against it, gives the settled state the tests wait for, and fails a
domain that stays ON too long after its own target fell below ON. The tests add their own checks
at the pins (below).

Tests
-----

===================  ==========================================================================
Test                 What it checks
===================  ==========================================================================
wakelat              The wake latency target (below).
dyn_act              QACTIVE of a Q-Channel slot takes an OFF domain ON and its fall takes it
                     OFF. Hysteresis: the cycles from QACTIVE falling at the pin to the first
                     entry request (a QREQn falling) grow by exactly the change of the
                     programmed hysteresis (20 to 45: 25 cycles), are equal for 0 and 1 (0 acts
                     as 1) and exceed the hysteresis; activity returning within the hysteresis
                     (four times, 30 cycles low with a hysteresis of 40) keeps the domain ON.
                     PACTIVE picks the mode: ON, then MEM_RET only (down to MEM_RET), FULL_RET
                     (up through ON to FULL_RET), none (OFF). A bridge's QACTIVE takes every
                     dynamic domain the bridge joins ON and its fall OFF. The software floor:
                     MEM_RET with no activity, ON with activity, back to MEM_RET and not below;
                     floor ON and OFF.
dyn_wake             Every domain in dynamic mode with its own hysteresis; four wake inputs, each
                     in the masks of a chosen set of domains: exactly that set goes ON while the
                     input is high, the others stay OFF, and all return OFF once it falls; two
                     inputs at once wake the union.
dyn_dep              A dynamic child's activity raises its software-mode parent ON (the
                     scoreboard's dependency check: parent ON before the child powers up); the
                     parent returns OFF once the child is OFF. A dynamic parent with no activity
                     is raised by a software child's ON request, stays ON 200 cycles while the
                     child is ON, goes OFF with it. A chain of three dynamic domains woken at the
                     bottom raises both ancestors and goes OFF together.
dyn_deny             A domain ON by activity goes idle while its last Q-Channel slot (then, in a
                     second pair of runs, its last P-Channel slot) denies every entry: three
                     denied attempts, each rolled back (the model checks DENIED and the mode
                     kept); the next attempt comes more than the hysteresis (30) and less than
                     the hysteresis plus 80 cycles after each deny (a bounded retry, no
                     livelock); the fourth attempt is accepted and the domain goes OFF. Both
                     distributor modes.
dyn_switch           Software to dynamic mode during a requested OFF -> ON: the transition
                     completes ON, then OFF after the hysteresis with no activity. Software to
                     dynamic during ON -> OFF with activity present: completes OFF, back ON.
                     Dynamic to software during a wake's OFF -> ON: completes ON, then goes back
                     OFF (the software target register held the settled mode OFF when dynamic
                     mode went off); the same followed by a request for ON: stays ON. A request
                     written in dynamic mode is discarded (no transition, queue level 0).
wakeacc              The corner case "a wake in the same cycle that QACCEPTn falls" (below).
deprepro             The corner case "dependency reprogramming while transitions are in flight"
                     (below).
slot3                PD_SLOT: every value 0 to 3 in each slot field reads back as written, 3 as 0
                     (the register section: "3 is written as absent"); with the slots after the
                     first written 3, OFF -> ON -> OFF in both distributor modes moves none of
                     their QREQn, PREQ or PSTATE pins while slot 0 runs its handshakes.
devto                Device channel handshake timeout (DEVCH_TIMEOUT 60): a Q-Channel and a
                     P-Channel device that do not answer their entry for four timeouts: the
                     domain stays in its transition, PD_DEVCH_TO has the domain's bit,
                     PD_TO_SLOT the slot's bit, IRQ_RAW bit 12 and irq_o (source enabled) are
                     set; when the device answers, the transition completes. Devices answering
                     40 cycles after the timeout: the same records and a normal completion.
                     Within the timeout, and with the timeout off (0): nothing recorded. The
                     records clear by write-one-to-clear. These registers are accessed with
                     the specification's expected responses directly, not through the
                     environment's register model.
rststage_pd          Staged reset release across two power domains powered up together (below).
faultexit            Fault clear after the device exit (the sequences section, FAULT; the policy
                     unit's errors): the last domain, slots alternating Q-Channel and P-Channel,
                     ACK_TIMEOUT 300, goes ON while its first clock device never answers the
                     clock Q-Channel exit: FAULT (STEP_ISO, FLT_CLK, checked against the model)
                     with every device exited (checked, else the case is not provoked). The clock
                     device then answers; the clear: every present slot gets an entry request,
                     and at every segment enable fall and every clock QREQn fall of the domain
                     each present slot is quiesced (a clear that drops the power or stops the
                     clocks under exited devices fails); OFF is reached. Second case: slot 0
                     denies that entry: 300 cycles later still FAULT, the controls and segments
                     still ON, every device exited again (backed out), PD_STATUS last result
                     DENIED and PD_DENY (the model); a second clear goes OFF the same way.
                     Third case: the clock device still holds at the clear: after the device
                     entry the clocks cannot stop, so ACK_TIMEOUT + 200 cycles later it is still
                     FAULT, now reported at STEP_LGC_OFF with FLT_CLK (the model), controls and
                     segments ON, devices quiesced; 200 cycles after the clock device answers it
                     is still FAULT and unswitched; a second clear goes OFF. After each case ON
                     and OFF work. On the RTL before the device entry in the clear the test fails
                     at the first clear (clock stop and switch-off with the devices exited, no
                     entry request).
fclr                 Interrupts of the fault clear's outcomes (the register section: PD_FCLR_DONE
                     and PD_FCLR_FAIL, sources 13 and 14; the sequences section, FAULT): nothing
                     of either is reported after reset or while a domain is in FAULT before its
                     clear. A clear that reaches OFF (the first domain, FAULT by a logic segment
                     that never acknowledges): PD_FCLR_DONE has exactly the domain's bit,
                     IRQ_RAW bit 13 set, bit 14 and PD_FCLR_FAIL zero. A clear abandoned because
                     the clocks do not stop (the last domain, FAULT by the clocks' RUN timeout
                     after the device exit, the clock device still not answering at the clear):
                     ACK_TIMEOUT + 200 cycles later still FAULT and switched ON, the report at
                     STEP_LGC_OFF with FLT_CLK (the model), PD_FCLR_FAIL exactly the domain's
                     bit, IRQ_RAW bit 14, no FCLR_DONE; a second clear once the clock device
                     answers reaches OFF and sets PD_FCLR_DONE. For each source: IRQ_STATUS and
                     irq_o low with IRQ_EN 0 and with only the other outcome's bit enabled, high
                     (exactly that bit) with it enabled; a write of ones clears the per-domain
                     register and leaves the IRQ_RAW bit (and irq_o) set; clearing the IRQ_RAW
                     bit drops irq_o. Both domains then go ON and OFF. The two registers are
                     accessed with the specification's expected responses directly. Passed on
                     both configurations; on Bring-up against a copy of the RTL outside the
                     repository with source 14 raised by the clear-done pulse instead of the
                     abandon pulse it fails (IRQ_RAW 0x6000 after a clear that reached OFF,
                     irq_o high with only source 13 disabled, no source 14 after the abandon).
fclr_busy_to         PD_STATUS busy and the clear's switch-off acknowledge timeout (the
                     register section: PD_FAULT_CLR, PD_FCLR_FAIL, read behind a command; the
                     sequences section, FAULT, fault clear step 2): domain 0 ON, ACK_TIMEOUT
                     80, its first logic segment keeps its acknowledge high after its enable
                     falls, PD_REQ OFF: FAULT at STEP_LGC_OFF with FLT_SW_LGC, busy low. A
                     clear with the acknowledge still high: every read completing before the
                     clear's APB completion plus ACK_TIMEOUT reads busy and fault high, every
                     read issued 30 cycles past that busy low and fault high; 100 cycles later
                     still FAULT (STEP_LGC_OFF, FLT_SW_LGC), PD_FCLR_FAIL exactly the domain's
                     bit, IRQ_RAW bit 14, no PD_FCLR_DONE. A second clear, the acknowledge
                     released 10 cycles after it, reaches OFF: PD_FCLR_DONE the domain's bit,
                     fault and busy low, mode OFF; ON and OFF work again. Every read is also
                     compared with the model (busy inside the clear and after the certain
                     abandon: both must have been predicted).
                     Passed on both configurations; on Bring-up against the RTL before the
                     switch-off wait of the clear was bounded it fails: PD_STATUS 0x001240f3
                     (busy high) at every read from 112 cycles after the clear on, PD_FCLR_FAIL
                     and IRQ_RAW bit 14 zero.
fclr_busy_exit       PD_STATUS busy for the whole clear after the device exit (the same
                     sections, fault clear steps 1 and 2): the last domain, slots alternating
                     Q-Channel and P-Channel, ACK_TIMEOUT 60, its first clock device never
                     answers the clock Q-Channel exit, the devices answer their exit Lat cycles
                     after the request (then every handshake at 2). PD_REQ ON: FAULT at the
                     clocks' RUN timeout (STEP_ISO, FLT_CLK) with the exit still unanswered
                     (checked, else the case is not provoked); the clear 84 cycles after the
                     exit request, then PD_STATUS read back to back: every read completing
                     before the devices' quiesce at the pins after the clear's entry plus
                     ACK_TIMEOUT reads busy high, every read issued 30 cycles past that busy
                     low, fault high throughout; the clock never stopped, the domain switched
                     ON, the report STEP_LGC_OFF with FLT_CLK, PD_FCLR_FAIL the domain's bit,
                     IRQ_RAW bit 14. The clock device then answers and a second clear reaches
                     OFF (PD_FCLR_DONE). Lat sweeps 140 to 155, so the reads' phase against the
                     exit's answer moves one cycle a round: every cycle of the 32 from the
                     answer at the pins must hold a read's completion in some round (the test
                     prints the count per cycle and the number of reads). The model compares
                     the reads from 8 cycles after the answer (it takes the FAULT as complete
                     from the clear on, the policy unit once it has the answer), busy included.
                     Passed on both configurations (394 reads in 16 rounds, every cycle of the
                     32 read twice, reads 8 cycles apart); on Bring-up against the RTL whose
                     busy fell in the FAULT cycle before the clear's device entry it fails in
                     two rounds (latencies 147 and 155): PD_STATUS 0x003f40e0 (busy low) in the
                     read completing 8 cycles after the exit's answer.
abort_sweep          The undo of a cancelled down leg (the sequences section, "Abort of a down
                     leg and its undo"): domain 0 in dynamic mode with the abort enable, floor
                     FULL_RET and then OFF, hysteresis 8 and 20 with SAVE, RESTORE and ISO
                     delays of 5, 3, 4 and 3, 6, 6 ticks, devices and clocks answering 2 cycles
                     after each request. A reference run gives the down leg's stages; then
                     QACTIVE falls and rises again at every offset from the transition's start
                     to 2 cycles past its first switch step. Every run ends ABORTED or, past the
                     point of no return, at the floor and back to ON. For each ABORTED run at
                     the pins: a reset asserted is released only after the domain's clocks run
                     again; after a save followed by the reset, one restore between the
                     assertion and the release with the clocks open, no restore otherwise;
                     isolation off after the clocks opened and after the release; the device
                     exit after isolation off; PD_STATUS settled ON, ABORTED, an abort stage,
                     RST whenever the pins show the reset asserted. Each floor and setting must
                     give a reset-stage abort, FULL_RET one after a save. The scoreboard checks
                     the same rules at every cycle of every test. On the RTL before the undo
                     followed the way up it fails at every reset-stage abort (reset released 15
                     cycles before the clocks ran again, no restore after the save) and at the
                     isolation and save stages (isolation off before the clocks ran again).
===================  ==========================================================================

Wake latency
------------

Definition (the architecture's targets section): from the wake pin's edge to QREQn high on every
Q-Channel device of an OFF domain in dynamic mode, parents ON, no inrush contention, every model
answering with no added delay (synchronizers count), minus the sum of the programmed step delays;
at most 40 aon_clk cycles at Phone. Test ``wakelat``: the last domain, with the one before it as
its parent (ON in software mode); device, bridge and clock Q-Channel models answer in the cycle
they see a request, switch segments acknowledge in the cycle they see the enable; nothing else
moves. The wake input rises 1 ps after a rising edge of aon_clk (the worst phase for its
synchronizer); the latency is the number of aon_clk rising edges up to and including the one at
which the last Q-Channel QREQn of the domain rises. Every clock of the domain runs on the
reference clock (250 MHz), which lines up with aon_clk every 20 ns; each run starts at a chosen
aon_clk edge of that period, so two runs at one phase cross into the output clock domains in the
same way and can be compared cycle for cycle.

- (a) all step delays zero, at each of the four phases;
- (b) an LGC_ON delay of 12 ticks (prescale 0: a delay of N ticks is N cycles), at each phase:
  every later stage waits for the logic steps with their delays (power sequences section, going
  up: the clocks open once every logic step has completed with its delay), so the latency must be
  exactly (a) + 12 at the same phase; this shows that the figure subtracts exactly the programmed
  delay;
- (c) as (b) plus delays on steps that OFF to ON does not run (LGC_OFF, RAM_OFF, SAVE, RESTORE
  and two others): must equal (b);
- (d) as (b) plus a RAM_ON delay of 8, and (e) as (b) plus an isolation delay of 20: the clocks
  may open while the RAM steps run and the isolation delay may run beside other stages, so each
  may grow the latency by less than its value, never by more and never shrink it; the figure
  subtracts the delay whole (the requirements' "plus the programmed step delays").

Every figure (latency minus the delays) must be at most 40; the test prints each and the largest.
Results (``make test``): see the README's measured results.

Corner case: a wake in the same cycle that QACCEPTn falls
---------------------------------------------------------

Test ``wakeacc``: a domain in dynamic mode, ON by QACTIVE, goes idle; after its hysteresis the
device channel asks the devices to quiesce, and the wake input of its mask is driven high in the
same time step (a falling edge of aon_clk) as a device model drives its QACCEPTn low, so both
reach their synchronizers at the same rising edge: the first Q-Channel slot of the chain, and in a
second run the last one (whose accept completes the entry in expander mode). Both distributor
modes. The specification's outcome (policy unit: a started transition runs to its end; the
effective target is ON while the wake level is high and rises at once): the ON -> OFF transition
completes, then OFF -> ON follows; the domain ends ON with its devices exited and stays ON while
the wake is high. The test checks the two records (ON -> OFF without a deny, then OFF -> ON), the
final state through the model, and in every cycle that every device of the domain has accepted
quiescence whenever the domain's power is not fully on or any of its clocks is not toggling (no
device loses its clock or power while it has work; the devices may exit while the clock
Q-Channels are still exiting); the scoreboard's ordering checks apply as everywhere.

Corner case: dependency reprogramming while transitions are in flight
---------------------------------------------------------------------

Test ``deprepro``, domains a = 0, b = 1, c = 2, switch segments slowed to 20 to 30 cycles so that
each row write lands after the first switch step of a transition in flight:

1. c going up with no parents, row c = {a}: c ends ON after one transition (not forced down), a
   is raised ON; row c = {} returns a to OFF.
2. c going up under a, with a's request for OFF waiting for its child: row c = {} lets a go OFF
   while c completes ON.
3. Refused rows while c and its parent move (a = {c}: cycle; c = {c}, b = {b}: self): PSLVERR,
   rows and DEP_STATUS read back unchanged (refused flag), transitions complete.
4. a going down, row c = {a} and c's request for ON: a completes OFF, is raised back ON, c
   follows.
5. a being raised by c, row c = {a, b}: b is raised too and c reaches ON under both.

Checks: PSLVERR of every row write against the model; the dependency rule at the pins every cycle
(the scoreboard: a child in a transition through ON or ON has every parent ON, a newly added
parent of a child that is ON exempt until it is ON; and the concurrent assertion ``arp_dep_sva``
on the scoreboard's rule matrix: while a child's logic or RAM switch is on, each parent shows the
ON controls with isolation off; a planted fault on a copy of the RTL, the dependency matrix's
parents-ready forced high, made it fire in this test and in the dependency test); every transition against the model; settled
states, status and event registers after each case; a settle timeout or a transition record open
past the scoreboard's bound fails the test (no hang).

Staged reset release across power domains
------------------------------------------

Test ``rststage_pd`` (the reset controller section: a reset domain may release when it is not held
and every reset domain of a lower stage that is not held is released and acknowledged). Power
domains A = 1 and B = 2 are requested ON in consecutive writes; every reset domain of B has stage
1 and releases in clock 2 at ratio 16 of the reference clock (64 ns), every reset domain of A
stage 4 in a 4 ns clock; the other reset domains stage 0 (their domains stay OFF, so they are
held). A's power-up is delayed by an LGC_ON delay swept from 0 to 120 cycles in steps of 3.
For every run and every pair, on the exact rst_no edge times, A's release must not fall in
(t_B - 52 ns, t_B + 5 ns]: B's release needs two 64 ns edges after B's decision and A's at most
12 ns after A's, so an A release in that window means A was released after B had been let go but
before B was released and acknowledged. The sweep must show at least one run with A released
first (more than 52 ns before B: B still held) and one with A released within 40 ns after B (A
waited for B's acknowledge), so both sides of the rule are reached.

Inrush target at the arbiter's grant rate
-----------------------------------------

The inrush target (the architecture's targets: with every domain requesting ON at once, every
sequence finishes within 10 % of the bound set by the inrush budget) with the reset budget and
weights, where the budget does not bind and the arbiter's grants per cycle do; the existing
``top_inrush_*`` keeps weights of 4, a budget of 16 and charges of 100 and 120 cycles, where the
budget binds. Every model answers at once (switch segments acknowledge in the cycle they see the
enable; device, bridge and clock Q-Channels likewise), every step delay is zero, nothing else
moves. Bound = max(sum over every segment of weight x measured charge time / budget, the
longest domain alone), weights and budget as programmed (from the register model), the charge
times those measured at the pins (enable rising to acknowledge rising) in the run of every
domain, the longest domain alone measured in the same test the same way; fails if the last
domain ends after 1.1 x bound. Times run from the wake pin's edge (1 ps after an aon_clk edge)
to the close of the domain's OFF to ON record (its transition ended at the pins, every device
exited). With models answering at once the charge time at the pins is zero, so the bound is the
longest domain alone.

- ``inrush_rate`` (``top_inrush_rate_phone``, ``_bringup``): every domain in dynamic mode, no
  activity, the same wake input in its PD_WAKE_MASK (PD_WEIGHT and INRUSH_BUDGET at reset: weights
  1, budget 1023). Each domain alone (only its mask bit set; the wake raised, the domain ON, the
  wake dropped, the domain OFF after the hysteresis), then every domain at one wake edge.
- ``inrush_rate_b11`` (``top_inrush_rate_b11_phone``, ``_bringup``): the same with a budget of 11.
- ``sys_inrush_rate`` (``top_sys_inrush_rate_phone``, ``_bringup``): the whole system wake (system
  power-state controller section). Row 1, the sleep row, turns every domain OFF; row 0, its wake
  row, turns ON first one domain (each domain alone: a sleep and a wake by the wake pin each),
  then every domain; each wake from the wake pin's edge.

Figures (aon_clk cycles; the last domain's time / bound, ratio; the bound is the longest domain
alone in every run):

============================  ========================  =====================  =====================
Test                          Arbiter of one grant      Arbiter of several     Result (several
                              per cycle                 grants per cycle       grants per cycle)
============================  ========================  =====================  =====================
``inrush_rate`` Phone         165 / 39, 4.231           39 / 39, 1.000         PASS
``inrush_rate_b11`` Phone     165 / 39, 4.231           73 / 39, 1.872         FAIL (target missed)
``sys_inrush_rate`` Phone     165 / 39, 4.231           39 / 39, 1.000         PASS
``inrush_rate`` Bring-up      35 / 33, 1.061            32 / 33, 0.970         PASS
``inrush_rate_b11`` Bring-up  34 / 33, 1.030            33 / 33, 1.000         PASS
``sys_inrush_rate`` Bring-up  35 / 33, 1.061            32 / 33, 0.970         PASS
============================  ========================  =====================  =====================

Each domain alone takes 38 or 39 cycles at Phone and 32 or 33 at Bring-up (dynamic wake and
system wake alike). With one grant per cycle the Phone runs fail whatever the budget (144
segments, one grant each, at most one grant per cycle), the Bring-up runs (9 segments) pass.
The runs on the arbiter of one grant per cycle failed also on a check of the test since
corrected (the segments' charge detected by their enable rise); the figures are unaffected.
The Phone runs with several grants per cycle used the Phone model compiled at -O0 by hand from
the suite's own generated sources (the suite's -O2 build did not finish in the time), run by
``dv/run_tests.py``'s own run function.

``inrush_rate_b11`` at Phone fails with several grants per cycle too: with a budget of 11 and
weights of 1, at most 11 segments hold a weight, each from its grant to its release (the grant,
the enable flop, the acknowledge's two synchronizer flops: about 4 cycles with the models
answering at once), so 144 segments need at least about 144 x 4 / 11 = 52 cycles of budget
besides the sequence's steps that take no weight, while the bound's budget term counts the
charge time at the pins, zero here. The test keeps the test plan's bound; whether the bound
should count the time a weight is held, or the target be stated for charges long against the
synchronizer delay, is open.


Not covered
-----------

- The hysteresis is checked at the pins as an exact difference between two settings and as a
  lower bound, not against an absolute cycle count (the policy section's latency table gives the
  stage counts; the test does not add them up).
- The concurrent assertion of the dependency rule at the pins (``arp_dep_sva``) runs in every
  top-level test, next to the scoreboard's per-cycle check of the same rule. No test is exempt:
  the tests that reprogram rows in flight (``dep``, ``deprepro``, ``dyn_dep``, the random tests)
  do so as the dependency matrix section allows, and the scoreboard's rule matrix that drives the
  assertion already leaves out what the specification exempts there (the child of a row write
  still open, a newly added parent of a child that is ON until it is ON). In a test with no
  dependency row the assertion has no pair to check. The assertion is weaker than the rule: it
  checks a child whose logic or RAM switch is on, not a child in a transition that has not
  switched yet.
- The model judges the hysteresis within its timing allowance (a few cycles); the exact counts
  are checked by ``dyn_act`` at the pins.
- Dynamic mode with bridge denies and with clock-device denies; dynamic mode under random
  traffic (the random test runs software mode only).
- Wake latency from MEM_RET or FULL_RET, in sequencer distributor mode, and with clocks on PLLs.
