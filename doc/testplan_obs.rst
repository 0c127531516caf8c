Test plan: statistics unit and transition trace buffer
======================================================

This plan covers the verification of the statistics unit (:doc:`units_stats`) and of the
transition trace buffer (:doc:`units_trace`) at the top level: their reference models, the
probes they read, the register map of ranges 12 and 13 in the test bench, the top-level tests
(``dv/tests/obs/tests.txt``) and the cover points. The models and tests are written from those
two sections and from :doc:`units_after_2_0`, not from the units' RTL.

Register map
------------

The bench's register model (``dv/env/arp_reg_model.svh``, constants in ``arp_tb_reg_pkg.sv``)
decodes range 12 (a block of four registers per power domain below ``0x5200``, the three globals
at ``0x5300``, every other word unmapped) and range 13 (the thirteen registers of the trace
section, every other word unmapped), with their access classes (RW, RO, CMD), reset values
(``TR_TYPE_EN`` ``0x1FFF``, ``TR_PD_MASK`` all ones below NUM_PD, ``TR_INFO`` the configuration's
depth and source count), read-back masks, and security: a domain's statistics block belongs to its
power domain, the statistics globals and the whole trace range are secure only. Interrupt source
25 (TRACE) is in the interrupt registers' masks and secure only. The read-only registers of both
ranges, and ``TR_RPTR`` (moved by a ``TR_DATA_HI`` read), are predicted by the unit models, not by
the register model. With this the existing register-map, security and APB tests (``top_apb_*``,
``top_sec_map_*``, ``top_sec_irq_*``, ``top_sec_random_*``) run against the served ranges.

Range 14 (clock frequency monitors, :doc:`units_clkmon`, "Registers") is decoded too, for the
type 11 tests: PLL p's block of six words at ``0x20`` p (p below NUM_PLL) and the reference
clock's at ``0x100``, every other word unmapped; CM_CTRL, CM_WIN, CM_LOW and CM_HIGH read/write
with their masks and reset values (CM_CTRL ``0xF3`` in a PLL's block, ``0xF1`` in the reference
clock's: FB_EN not stored there; CM_WIN ``0x400``, CM_HIGH ``0xF_FFFF``), CM_STATUS read-only and
CM_EVT write-one-to-clear, both left to the tests (not predicted); a PLL's block belongs to its
PLL, the reference clock's is secure only. The register-map and security tests do not sample
range 14 yet.

Reference models and probes
---------------------------

``arp_stats_probe`` (bound into ``arp_stats``) records a cycle only when it carries something
the statistics rules read: a strobe of range 12, the read data due after a read, a result pulse,
a change of a domain's class, busy bit or direction, or the reset. ``arp_stats_model`` applies
rules 1 to 11 of the statistics section to each recorded cycle and to each run of unrecorded
cycles: three single steps (the input registers, duration and direction settle), then the run in
bulk (the residency of every domain's class, the durations of busy domains). It keeps the
unbounded count of every counter since its clear and shows it saturated as rule 9 gives; it
models neither the RAM nor the flush. Checked: the read data of every read strobe in the cycle
after it, the range's event bits (zero), and every APB read of the range against its strobe.

``arp_trace_probe`` (bound into ``arp_trace``) records a cycle when it carries a strobe, the read
data due after a read, an event pulse of any source, a change of a domain's busy bit or of the
sleep acknowledge, the range's event output or the reset, with the previous cycle's settled
modes, targets, busy bits and sleep acknowledge that the records take; a clock monitor fault
pulse and a droop throttle start are event pulses, recorded with their payload inputs
(``clkmon_info_i``, ``droop_info_i``). ``arp_trace_model`` forms every record of the section's
types 0 to 12 from them (the per-domain start and end tracking, the PLL relock flag, the
timestamp of the event's cycle; type 11 of monitor m from source ``B_X + 5 + m``, type 12 of DVFS
domain k from source ``B_X + 6 + NUM_PLL + k``, each with INST m or k and the payload of the
section), and checks the two payload inputs where the sections fix them: a type 11 pulse carries
exactly one of RANGE and NO_EDGE (one fault kind per decision), a no-edge fault count 0 and a
range fault a count above 0; the droop count input's bits 15:0 of the n-th start since reset are
n (DVFS_DROOP_CNT counts every start and has no clear). These inputs are the trace's own, so the
model does not see a fault of the top level's wiring to them; the type 11 and 12 test checks the
records against values it has apart from the trace (below). The model follows the capture
gating, pending flags, lost count, the round-robin arbiter, the four-record FIFO, the RAM port's
priority (walk, fetch, record write), the write pointer, wrap, stop, trigger, restart and the
software read cycle by cycle. It steps the cycles between recorded ones only while it has
records in flight or the walk runs, and skips the others. ``arp_ram_probe`` (bound into every
``arp_ram_sp``) records each access of the two RAMs; the trace model compares each access of the
trace's RAM with the one it expects in that cycle: the walk's zero write of word ``i`` in cycle
``i``, each record write (word and 64-bit content, so the records' order and timestamps), and each
fetch. It also checks the read data of every read strobe, the event output (the stop pulse in the
cycle after the stopping write), and every APB read of the range.

Tests
-----

=============================  ===========  ===================================================
Test                           Config.      What it shows
=============================  ===========  ===================================================
``top_stats_res_*``            both         residency and entries of each class over a directed
                                            sequence (ON running, idle-gated, MEM_RET, FULL_RET,
                                            OFF, ON), counting enabled during the clear walk,
                                            a DENIED and a FAULT result, longest transitions,
                                            FREEZE and EN off (counts unchanged), clears;
                                            at Phone the whole counter sets of four domains
``top_stats_flush_bringup``    Bring-up     class changes of a domain with its flush in each
                                            stage (ISSUE, ADD, INC, WR, taken from the RAM
                                            port), reads in ADD, INC and WR (a read takes the
                                            port in its own cycle, so none meets an issue), a
                                            clear with the flush in flight: fails on a miss;
                                            each group's first read waits past the read hold
                                            by 0 to 3 cycles in turn (below)
``top_stats_sat_*``            both         saturation from a bench deposit of the RAM word
                                            (exact top without flag, past the top with the flag
                                            held, entries and DENIED past the top, the clear)
``top_trace_burst_phone``      Phone        the 24-at-once burst figure, then lost records by a
                                            planted overload (violations through the burst)
``top_trace_wrap_bringup``     Bring-up     wrap with reads during recording, stop when full,
                                            no capture while stopped, interrupt 25, restart
``top_trace_trig_bringup``     Bring-up     trigger with a post-trigger count of 5 and of 0,
                                            TR_TRIG_POS, later register changes without effect,
                                            the stop's interrupt, a disarmed trigger
``top_trace_filter_bringup``   Bring-up     TR_TYPE_EN and TR_PD_MASK, records of types 0, 1,
                                            2, 7, 8, 9 and 10, a deny, a fault and its clear
                                            end, the enable cleared with records in flight
``top_trace_walk_*``           both         both RAMs' clear walks after reset (twice), reads
                                            and a fetch request before INIT_DONE, the RAM read
                                            back as zeros
``top_trace_sec_*``            both         both ranges from both worlds, ERR_EN clear and set,
                                            random and all-non-secure attributes; the
                                            violations' own records; at Phone the blocks of
                                            four domains
``top_trace_random_*_s1``      both         random power traffic with both units on
``top_trace_types_*``          both         the types no other test writes, each phase after a
                                            restart with its types only, its records read back
                                            and compared with the test's own expectations
                                            (below): ABORTED ends (type 0), a PLL lock loss,
                                            its relock and a plain lock (3, 4, 2), warm and
                                            hot enters and leaves and a failed sensor (5), the
                                            emergency (6) with a masked domain's end (cause
                                            EMERG)
``top_trace_fill_*``           both         the ring at the configuration's depth: wrapped
                                            once (TRACE_DEPTH + 16 violation records, the
                                            whole ring read back oldest first), then stopped
                                            full (TRACE_DEPTH + 8, the first and last 32 words
                                            read back), interrupt 25
``top_trace_cmdroop_*``        both         clock monitor fault (11) and droop throttle (12)
                                            records against values apart from the trace
                                            (below)
=============================  ===========  ===================================================

The records of ``top_trace_types_*`` are checked against values that do not come from the
trace's inputs: the test's stimulus (the domain's floor mode and the dynamic cause, the sensor
samples it delivers and the thresholds it wrote, the TH_TRIG command) and register reads
(``PD_STATUS`` result and abort stage, ``PLL_STATUS`` setting and loss count before and after,
``TS_STATUS``, ``TH_STATUS``), and each timestamp against a window from the wake-up timer's
timestamp (checked by its own model every cycle) at the stimulus or at a pin edge the bench
saw: an ABORTED end within 16 cycles after the devices' exit at the pins; a loss between the
filter's run after the lock-low command and the enable's fall; a lock or relock after the
synchronized lock rise and before the status read that shows LOCKED; a level change 2 to 8
cycles after the sensor's acknowledge; the failed event within a few cycles of the timeout
counted from the request's rise; the emergency's start and DVFS step between the command and the
masked domain's first pin change, the domain's end before the trip, and the trip record in the
cycle thermtrip_o rises. Each phase fails on a record missing, extra, out of order, lost, or
with another type, instance, payload bit or timestamp. The readings of the sections behind the
expected payloads: PLL events are flops set at the edge that enters the new state, so a loss
record shows FB_ENTER and the count already incremented, a lock or relock LOCKED (PLL manager's
microarchitecture, the state table); the emergency's step events are in the first cycle of the
new step and its "started by TH_TRIG" flag is set with the step (thermal manager's
microarchitecture), so the records show steps 1, 2 and 3 with that flag, and with a masked domain
to take OFF the end of step 2 and the trip are one record (pulses ``pd_off`` and ``trip``); a
failed sensor's event comes with its status flag.

``top_trace_cmdroop_*`` (``arp_test_trace_cmdroop``) reads back every record of each phase
(the trace restarted at its start) and checks, besides the trace model's checks: exactly one
type 11 record of the monitor the phase made fault, and none of another monitor; its kind
(RANGE or NO_EDGE); its count equal to CM_STATUS COUNT read after the fault (the test disables
the monitor after its first fault, before the next decision, so the status keeps the faulting
window's) and, for a range fault, within floor(x) - 1 to ceil(x) + 1 of the window's x = W
T_aon / T_mon of the clock the bench drives, with CM_STATUS OOR, JUDGED and RUN 0; its timestamp
on the window grid of the enable (w + 2 + j W, j >= 3, with the enable's execute cycle w between
two timer-model timestamps taken around the write and a read behind it). Phases (window 512):

- PLL 0 above CM_HIGH, RUN 1, FB_EN clear: no PLL record, PLL_STATUS unchanged, IRQ_RAW CLKMON
  set;
- the reference clock below CM_LOW, RUN 2 (its FB_EN written and read back 0);
- the last PLL with FB_EN set: exactly one loss record (type 3) one cycle after the fault's with
  LOSS, the loss count plus one (PLL_STATUS read before and after) and state FB_ENTER, exactly one
  relock record (type 4, LOCKED) after it, no lock record (type 2);
- PLL NUM_PLL / 2 in range for five windows (no event, CM_STATUS judged within the bound), then
  its clock stopped by the bench's ``pll_stop`` with the PLL locked: a no-edge record (count 0,
  CM_STATUS NO_ANS) within two windows of the stop;
- TR_TYPE_EN bit 11 clear: the reference clock's fault (CM_EVT shows it) leaves no record, two
  power-domain records are written;
- the trigger on type 11 with TR_TRIG_POST 0: a power domain's record, then the fault record
  at TR_TRIG_POS, the last written (STOP_TRIG, state DONE, IRQ_RAW TRACE), a transition after it
  not recorded.

Droop (DVFS_DROOP.EN, HOLD 8, every DVFS domain: Phone 4, Bring-up 1): three rises on each domain
in turn; every domain in one cycle; two rises with TR_TYPE_EN bit 12 clear, one after it is set
again; 16 pulses of 0.1 to 3.9 ns at phases after a falling aon_clk edge (four fixed: two holding
a rising edge, two between edges). For each: DVFS_DROOP_CNT read before and after equals the
number of rises the test made (short pulses: plus 0 or 1), the type 12 records of domain k are
one per start with the count before plus 1, 2, ... and bits 21:16 zero, each 3 or 4 cycles after
the cycle of the rise (the aon synchronizer's 2 to 3 cycles, then the hold register; timer-model
timestamp); none with the type disabled (the count still moves); for a short pulse a record
exactly when the count moved (the droop section: a pulse shorter than the synchronizer's sampling
may or may not start a throttle), and no start for a pulse with no rising aon_clk edge in it.

Every check was shown to fail, at Bring-up (seed 50), in one build with 24 temporary breaks
selected by a run-time argument (not committed; the same build passed with none selected): the
expectation broken one at a time (the wrong INST of either type, the record count plus one
against CM_STATUS and against the droop rises, DVFS_DROOP_CNT expected plus one, the fault kind
swapped, the timestamp moved past its window, a loss record expected without FB_EN, the loss
record's timestamp and count, no relock record expected, the no-edge record expected before the
stop, a record expected with either type disabled, the trigger word, the droop timestamp window
of 5 to 6, the edge rule inverted), the model's own payload checks and record forming broken (the
droop count expected plus one, a range fault expected with count 0, INST plus one in either
type), and three faults of the top level's wiring to the trace (the count of the next monitor,
the droop count plus one, the no-edge pulse not passed: the first caught by the test's checks
against CM_STATUS and the bound in every phase, and by the model only where the other monitor's
count was 0; the second by both; the third by the missing record); each run failed with the
broken check's message.

The burst figure (:doc:`units_trace`, "Timing", the Phone target) is measured by
``top_trace_burst_phone``: every device, clock and switch model answers with one fixed latency,
and a system state move takes every domain from ON to OFF with one command, so the 24 domains
start, and end, in one cycle. The test fails unless the ends fall in one cycle, and then on any
of the 24 records not captured, lost, written outside cycles t + 2 to t + 25, out of the arbiter's
order or with another timestamp; it prints a ``BURST`` line with the cycles.

Cover points
------------

Each test of the list prints one ``COVERAGE <test> obs`` line; ``dv/cov_check.py`` sums them over
the passing tests and fails on a hole: an entry into each of the five state classes, a DENIED and
a FAULT result counted (ABORTED reported only), a saturated counter read, a class change with the
domain's flush in each stage, a read in ADD, INC and WR, a clear with its flush in flight,
records of types 0 to 12 written (types 3 to 6 by ``top_trace_types_*``, 3, 4, 11 and 12 also
by ``top_trace_cmdroop_*``: the monitor's fallback gives the loss and the relock), a wrap, a
trigger, a stop when full and by the trigger, a lost record, and a fetch that held a record write
back. ABORTED is counted by the statistics model only with its unit on, which
``top_trace_types_*`` leaves off, so the results stay as above.

Readings of the specification
-----------------------------

Where the sections leave a choice, the models take the reading below.

- A record lost in the cycle of the write that stops the trace, or of a restart: the sections
  say the records captured in that cycle are discarded and not counted lost; the model counts no
  loss in that cycle. A lost-count clear alone (``TR_CMD`` bit 1) gives the count of that
  cycle's losses.
- A read of ``ST_CMD``, ``STATS_CMD`` or ``TR_CMD`` (command registers) returns zero.
- The value of a register read other than ``ST_LO`` is the register's value in the read strobe's
  cycle (``STATS_STATUS`` [1] is ``G`` of that cycle).
- Several result pulses of one domain in one cycle are not expected; the model takes the first of
  done, denied, fault, aborted for an open transition, and of fclr_done, fclr_fail, denied for a
  clear end.

What was run
------------

``dv/run_tests.py`` with ``ARP_JOBS`` 1 or 2 on a shared, loaded machine (wall times are not
stable; the cycle counts are each test's ``CYCLES`` line):

===============================  ======  ========  ==========================================
Test                             Result  Wall (s)  aon_clk cycles
===============================  ======  ========  ==========================================
``top_stats_res_bringup``        passed  3         5,010
``top_stats_flush_bringup``      passed  3         3,632
``top_stats_sat_bringup``        passed  2         3,025
``top_trace_wrap_bringup``       passed  3         3,938
``top_trace_trig_bringup``       passed  1         1,153
``top_trace_filter_bringup``     passed  1         2,342
``top_trace_walk_bringup``       passed  4         4,492
``top_trace_sec_bringup``        passed  3         4,767
``top_trace_random_bringup_s1``  passed  4         7,316
``top_trace_types_bringup``      passed  6         3,390
``top_trace_fill_bringup``       passed  7         3,634
``top_trace_types_phone``        passed  44        5,201
``top_trace_fill_phone``         passed  136       20,637 (1,040 records wrapped, the 1,024 words
                                                   read back; 1,032 in stop mode, 64 read back)
``top_trace_burst_phone``        passed  37        2,420
``top_stats_sat_phone``          passed  439       9,139
``top_trace_walk_phone``         passed  299       6,286
``top_trace_random_phone_s1``    passed  662       11,704
``top_stats_res_phone``          passed  76        6,692 (four domains' counter sets; every
                                                   domain's before the sample was cut: 20,272
                                                   cycles, 269 s, run directly)
``top_trace_sec_phone``          passed  59        5,211 (four domains' blocks; every domain's
                                                   before: 17,498 cycles, 236 s, run directly)
===============================  ======  ========  ==========================================

With the trace model's types 11 and 12 and range 14 in the register model, every test of the
list was run again (``ARP_JOBS`` 2), with the droop tests (``top_droop_*``, whose throttle starts
the trace model took as a fault of a tied-off input before), ``top_apb_bringup`` and
``top_sec_map_bringup``: all passed on both configurations. ``top_trace_cmdroop_bringup`` took
18,846 aon_clk cycles (27 s), ``top_trace_cmdroop_phone`` 20,620 (280 s). Records read back: PLL
0's range fault count 1,600 (x = 1,600), the reference clock's 640 (x = 640), the fallback PLL's
1,280 at Bring-up (PLL 1) and 800 at Phone (PLL 7), each equal to CM_STATUS COUNT; the loss and
relock records of the fallback (loss count 0 to 1); the no-edge record with count 0; type 12: 11
records at Bring-up, 23 at Phone (three per domain, one per domain at once, one after the type's
enable, six of the 16 short pulses; at Bring-up each of the six held a rising aon_clk edge, as
the run with the edge rule inverted showed).

The burst figure, ``top_trace_burst_phone`` (seed 44, its ``BURST`` line): the move's command
loaded in cycle 1,051, all 24 domains ended in cycle 1,082, their records were written in cycles
1,084 to 1,107 to words 0 to 23 in domain order, none lost, each with timestamp 0x43A (cycle
1,082); read back, each is ON to OFF, DONE, cause SYS. With the planted overload the 24 domain
records were again all kept and 22 violation records were lost (TR_LOST 22, as the model counts).

With the register block's read hold (register section, "Access classes": a read executes no
earlier than the fifth cycle after the command before it), ``top_stats_flush_bringup`` failed its
own reach checks, no read and no class change with the domain's flush in ADD (reads in the four
stages 0 0 5 5, class changes 4 0 1 11; every read matched the model). The first read of each
group, right behind the ST_SEL write, executes at the write's hold, and the reads behind it follow
eight cycles apart, two steps of the flush (a read delays a flush's issue or write by a cycle
when it takes the port, never its ADD or INC), so a group meets the flush in the stage its first
read fixes, and with the new latency no group's first read met an ADD. That read now waits past
the hold by 0 to 3 cycles in turn; the checks are unchanged (they failed on the test before
the change). Run with the change: ``top_stats_flush_bringup`` passed (4,236 cycles; reads in the
stages 0 10 20 11, class changes 3 3 2 9, 8 clears on a flush in flight), and so did
``top_stats_res_bringup`` and ``top_stats_sat_bringup``. The test has no Phone run.

What is not covered
-------------------

The ABORTED result is written to the trace by ``top_trace_types_*`` but not counted by the
statistics model in any test (the statistics unit is off there); the ABORTED ends are cancelled in
the device entry and the isolation delay only (the abort sweep and the cluster tests reach the
other stages without the trace); a PLL loss while the clocks move back onto the PLL, a lock
error (type 2 with ERROR), a critical sensor record and an emergency started by a sensor or ended
by the trip timeout are not written by a test; ``top_trace_fill_*`` reads the whole ring back in
wrap mode but only its first and last 32 words in stop mode (the model checks every record write
at the RAM port); the trace's Phone random test and the statistics tests at Phone take the
largest share of the list's run time.
