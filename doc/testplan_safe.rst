Test plan: full-queue stall bound and droop throttle
====================================================

Top-level tests of the full-queue stall bound (:doc:`units_qbound`) and of the droop throttle
(:doc:`units_droop`), with their registers and interrupt sources in the test bench's register map
(QSTALL_LIMIT 0x078, PD_QOVF 0x07C, source 23 QOVF; DVFS_DROOP 0x14 and DVFS_DROOP_CNT 0x18 in each
DVFS domain's block, DVFS_STATUS [24], DVFS_EVT [2]), and the droop inputs driven by the test bench
(``droop`` of the pin interface, one bit per DVFS domain, low unless a test raises it). They run
on the top-level environment of the main test plan (:doc:`testplan`: pin monitor, reference model,
scoreboard, protocol assertions, clock monitors, cycle watchdog) in both configurations, with
assertions on. Expected values come from those sections, not from the design. The tests are
listed in ``dv/tests/safe/tests.txt``.

Register map
------------

The register model (``arp_reg_model``) decodes the new registers with their access class, reset
value and read-back mask: QSTALL_LIMIT RW, reset 0x0010_0000, [23:0] stored, secure only; PD_QOVF
W1C, split by power domain as PD_DONE; DVFS_DROOP RW, reset 0x0040_0000, [31:16] and [0] stored;
DVFS_DROOP_CNT RO; both follow the DVFS domain's attribute. Interrupt source 23 (QOVF, instance d
in the bank of PD d) and source 24 (CLKMON, instance p in the bank of PLL p, the reference clock's
instance secure, from :doc:`units_clkmon`) are in IRQ_RAW, IRQ_EN and IRQ_STATUS. The register
range of the clock monitors (range 14) is not in the bench's map. With these the existing
register-map and security tests (reset sweeps, sec_map, sec_irq, sec_random, apb) check the new
registers' reset values, masks, classes and attributes in every sweep. PD_QOVF and
DVFS_DROOP_CNT are predicted zero by the reference model (no request is dropped and no droop input
rises in those tests); the tests below read them with their own expectations.

Full-queue stall bound
----------------------

``qbound_hold`` (``arp_test_qbound_hold``): domain D (the last one) is held ON by its debug power
request and given QDEPTH requests (OFF and MEM_RET in turn, MEM_RET last), which fill its queue;
every further request (FULL_RET, a mode no queued request has) is a raw posted write the
reference model does not see, so a request that was not dropped shows at the pins as a transition
the model does not expect, and as the wrong final mode. QSTALL_LIMIT is read at its reset value
and written with L = 40 to 64 (seeded) and the reserved byte set (read back without it). IRQ_EN
holds only bit 23.

- One request to the full queue with the FIFO empty: the secure line rises no sooner than L + 1
  and no later than L + 8 aon_clk cycles after the write's APB completion (the write executes
  within five aon_clk edges of its push, :doc:`uarch_regs`, "Latency"; the line is high from the
  cycle after the drop; one cycle of sampling). PD_QOVF reads bit D alone, IRQ_RAW bit 23 is set,
  PD_STATUS still shows QDEPTH requests queued and mode ON; the write had no wait state.
- Three requests to the full queue, then a read of ID: it returns the identification value and
  completes no sooner than 3 (L + 1) and no later than 3 (L + 1) + 33 cycles after the first of
  them (the bound per command, the FIFO's drain, a read's latency of at most 19 apb_clk cycles,
  the first request's crossing). Then a write and a read of PD0's PD_WEIGHT (another range) read
  back the value written; PD_QOVF and the queue are unchanged.
- A write of one to PD_QOVF bit D clears it and leaves the QOVF pending bit (and the line) set;
  clearing the pending bit leaves PD_QOVF clear and the line falls.
- QSTALL_LIMIT = 0: a request to the full queue is dropped in its first execute cycle (the line
  within 1 to 8 cycles of the write); a request of PD0, whose queue has room, is posted with no
  wait state, brings PD0 ON and sets no PD_QOVF bit.
- QSTALL_LIMIT back at its reset value, the debug request falls: D goes through its queued
  requests and settles at MEM_RET; PD_STATUS (reference model) shows an empty queue; PD_QOVF is
  zero.

Not covered: a PD_REQ of the non-secure world to a secure domain under a full queue (dropped by
the attribute check, never waiting); PD_QOVF read and cleared from the non-secure world with a
pending bit set (the sweeps of the security tests only see it zero); the QOVF source in the
non-secure bank; a full queue other than under the debug hold (a parent waiting for its
children, a domain in FAULT); the longest bound.

Droop throttle
--------------

Every droop test puts every clock of DVFS domain 0 on the reference clock (4 ns), powers their
domains ON, reads DVFS_DROOP at its reset value and writes EN with HOLD = 8. The test records every
rising and falling edge of each of those clocks (``gclk_o``) and checks, per pulse, that every high
and every low phase is a whole phase of ratio N or of T(N) = min(2 N, 16) (floor(N / 2) high and
ceil(N / 2) low source cycles for N > 1 as in :doc:`uarch_clk`, half a source cycle for ratio 1;
min(N, 8) each for T(N)): no runt pulse, no glitch. The clock monitors of the environment
(``arp_gclk_mon``, shortest phase of the configured ratio) run as in every test.

``droop_ratio`` (``arp_test_droop_ratio``): N = 1 to 16, max(N, 2) pulses per ratio whose rise
falls j source cycles (j = 0 to N - 1) plus a random fraction after an output rising edge (every
input phase over the output period), each held for several throttled periods:

- the first output period of ratio T(N) starts within 4 source cycles plus one output period
  (N source cycles) of the input's rise, and the periods stay at T(N) while the input is high
  (the specification's figure; the test prints the worst case as ``DROOP LATENCY``);
- after the fall the clocks return to ratio N no sooner than HOLD + 1 aon_clk cycles and no later
  than HOLD + 6 aon_clk cycles plus 4 source cycles plus one throttled period, and stay there;
- at ratio 16 the clocks never change;
- DVFS_STATUS [24] is high while the input is high (first pulse of each ratio) and low after the
  hold; DVFS_EVT [2] is set after each ratio's pulses and clears by a write of one;
  DVFS_DROOP_CNT equals the number of pulses.

``droop_short`` (``arp_test_droop_short``): ratios 2, 5, 8 and 13, 24 pulses each of 0.1 to 3.9 ns
(shorter than a source cycle and an aon_clk cycle) at random phases: whole phases only; the clocks
back at ratio N after each pulse; DVFS_DROOP_CNT grows by at most one per pulse; DVFS_STATUS [24]
low after the hold. The number of pulses that started a throttle is printed.

``droop_change`` (``arp_test_droop_change``): a ratio sent by the clock controller (CLK_CFG) while
throttled, pairs (3, 6), (6, 3), (1, 4), (8, 2), (16, 5), (2, 1), (5, 16): whole phases of N1,
T(N1), N2 or T(N2); the last periods with the input high at T(N2), those after the hold at N2;
CLK_STATUS shows ratio N2 with BUSY low.

Not covered (the specification's test list asks for them): a droop during a DVFS controller's
divider change, during a PLL fallback (a mux switch) and during a voltage step; the DVFS
frequency-change figure with the throttle idle is measured only by the existing
``pdt_dvfs_meas`` tests, which were not run against this bench change; the trace buffer's droop
record; the THROTTLE event on the DVFS interrupt source; DVFS domains other than 0; the
throttle disabled (EN = 0) with the input high; the count's saturation.

Results
-------

Run by ``dv/run_tests.py`` (ARP_JOBS=2, a loaded machine; wall time of the simulation, the build
not included):

=========================  =========  ========  =============================================
Test                       Config.    Time      Figures printed
=========================  =========  ========  =============================================
top_qbound_hold_bringup    Bring-up   1-3 s     L = 51: line 55 cycles after the write; ID
                                                read behind 3 waits 164 cycles; L = 0: 4
top_qbound_hold_phone      Phone      33 s      L = 61: line 65 cycles; ID read behind 3
                                                waits 194 cycles; L = 0: 4 cycles
top_droop_ratio_bringup    Bring-up   16-32 s   137 pulses on 6 clocks; first slowed period
                                                at most 2.739 source cycles beyond one
                                                output period (ratio 1), figure 4
top_droop_ratio_phone      Phone      242 s     137 pulses on 6 clocks; first slowed period
                                                at most 2.380 source cycles beyond one
                                                output period (ratio 1), figure 4
top_droop_short_bringup    Bring-up   8-15 s    41 of 96 short pulses started a throttle
top_droop_short_phone      Phone      104 s     40 of 96 short pulses started a throttle
top_droop_change_bringup   Bring-up   5 s
top_droop_change_phone     Phone      25 s
=========================  =========  ========  =============================================

The droop latency (``DROOP LATENCY`` lines of ``top_droop_ratio_phone``, the specification's
figure, and of ``top_droop_ratio_bringup``): worst first slowed period per ratio, in source cycles
after the input's rise, against the bound 4 + N. Phone: ratio 1 3.380, 2 3.405, 3 4.236, 4 5.527,
5 6.643, 6 7.267, 7 8.523, 8 9.887, 9 10.902, 10 11.775, 11 12.906, 12 13.825, 13 14.793,
14 15.856, 15 16.580. Bring-up: ratio 1 3.739, 2 3.468, 3 4.773, 4 5.935, 5 6.695, 6 7.989,
7 8.926, 8 9.798, 9 10.829, 10 11.701, 11 12.867, 12 13.719, 13 14.875, 14 15.324, 15 16.821.
Ratio 16 is not slowed (T(16) = 16). An earlier version of ``top_droop_ratio_phone`` that checked
the same bound without printing it passed in 383 s.
