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
modes, targets, busy bits and sleep acknowledge that the records take. ``arp_trace_model``
forms every record of the section's types 0 to 10 from them (the per-domain start and end
tracking, the PLL relock flag, the timestamp of the event's cycle), and follows the capture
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
records of types 0 to 10 written, a wrap, a trigger, a stop when full and by the trigger, a
lost record, and a fetch that held a record write back. Types 3 to 6 are written by
``top_trace_types_*`` only (ABORTED is counted by the statistics model only with its unit on, which
that test leaves off, so the results stay as above); types 11 and 12 come from units not in the block (their
inputs are tied off, and the trace model fails on a pulse there).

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
