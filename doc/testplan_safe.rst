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
low after the hold. The number of pulses that started a throttle is printed. Then with
DVFS_DROOP.EN clear, the input high for 40 aon_clk cycles at ratio 5: no period changes,
DVFS_STATUS [24] low, DVFS_EVT [2] clear and DVFS_DROOP_CNT unchanged.

``droop_change`` (``arp_test_droop_change``): a ratio sent by the clock controller (CLK_CFG) while
throttled, pairs (3, 6), (6, 3), (1, 4), (8, 2), (16, 5), (2, 1), (5, 16): whole phases of N1,
T(N1), N2 or T(N2); the last periods with the input high at T(N2), those after the hold at N2;
CLK_STATUS shows ratio N2 with BUSY low.

Droop throttle with the DVFS controller and the PLL manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three tests on the environment of the PLL, DVFS and thermal tests (:doc:`testplan_pll_dvfs_thermal`:
its reference models, the checks of every status and event register, the voltage against the
frequency, and the source and ratio of every running clock against the models), sharing a base
(``arp_test_droop_mix``). Every DVFS domain (Phone 4, Bring-up 1) runs on its own PLL (PLL k:
625, 500, 400 and 312.5 MHz), its power domains ON, with a table of the test's ratios; the
throttle is enabled with HOLD = 8 on every domain; a clock of no DVFS domain runs on the
reference clock. Each pulse of ``droop`` is long (several throttled periods) and starts after
the previous hold has ended. The test records every edge of every clock of every DVFS domain and
of that clock, and checks each pulse on each clock of the pulse's domain at its pins, over
stable-source regions (a PLL fallback's two switches lie between them, below):

- a phase inside a region is a whole phase of N1, T(N1), N2 or T(N2) on the region's source (N1
  the ratio before the change, N2 after, T(N) = min(2 N, 16)); a phase across a source switch is
  no shorter than the shortest phase of those settings on either source (no runt pulse);
- every period inside a region is of one of those ratios; unthrottled up to the rise; throttled
  from 4 source cycles plus one output period after the rise (the specification's figure; the
  output period is the longest unthrottled period in progress within 4 source cycles of the rise,
  since the throttle reaches the divider 2 to 3 source cycles after it and takes effect at the
  next boundary, which with a ratio change in flight may end a period of the new ratio), or after
  the start of a region the rise preceded, to HOLD + 1 aon_clk cycles after the fall;
  unthrottled from HOLD + 6 aon_clk cycles plus 4 source cycles plus one throttled period after
  the fall; the first unthrottled period after the fall no sooner than HOLD + 1 cycles after it;
  no period of N1 or T(N1) once one of N2 or T(N2) has run (a ratio sent is applied once);
- the last periods of the recording are of N2; for a pulse held past the transition, the last
  ones before the fall are of T(N2) (the ratio in effect, throttled);
- a clock of another DVFS domain (Phone) and the clock of no DVFS domain keep their period;
- DVFS_STATUS [24] high with the input high and low after the hold; DVFS_DROOP_CNT equals the
  pulses of the domain; DVFS_EVT [2] set after each pulse and cleared by a write of one; each
  throttle start is an IRQ_DVFS event for the interrupt check of every status comparison (the
  power reference model places it within its slack of the rise); every status and event
  register against the models after each pulse.

The worst first slowed period beyond one output period over the rises inside a stable source is
printed as ``DROOP MIX LATENCY``.

``droop_div`` (``arp_test_droop_div``): a divider-only table (one voltage code, one PLL setting)
with ratios 3, 8, 1 and 5 at points 0 to 3 (no ratio twice another, so that every period names
its ratio; T(8) = 16 the cap; the other points 12), the 12 ordered pairs of points 0 to 3 walked
as one circuit. First with the throttle enabled and idle: each change's frequency-change figure
of :doc:`units_pll_dvfs_thermal` (the divider command's edge to the later of the status at the
target and every clock's first full period at the new ratio) at most 16 aon_clk cycles on DVFS
domain 0 (625 MHz, the specification's setting; printed for the other domains, whose PLLs are
slower), every period of the old or the new ratio. Then a pulse per change rising -4 to 16
aon_clk cycles plus a random fraction from the DVFS controller's divider command (timed from the
command's delay measured in the idle pass; the test prints how many rises came before the
command, up to its acknowledge and after), held until the domain has settled and several periods
of T(N2) ran: the checks above, and DVFS_STATUS with the target point, busy low and THROTTLE high
before the fall. Then the idle circuit again (the figure after throttles). Domain 0 walks the
droop circuit twice on Phone and three times on Bring-up, the other domains once.

``droop_vstep`` (``arp_test_droop_vstep``): points 0 to 3 with voltage codes 0x40 to 0x70 and
ratios 8, 5, 3 and 1, the regulator answering after 8 to 16 cycles with 30 settle cycles; moves
0, 1, 3, 2, 0, 2, 3, 1, 0 on every domain, a pulse rising 0, 4, 10, 20 or 35 aon_clk cycles plus a
random fraction after the regulator request of the move's voltage step rises at the pin (going up
before the divider step, going down after it). Held pulses last until the domain has settled,
with DVFS_STATUS busy and THROTTLE high read during the voltage step and the target points with
busy low and THROTTLE high at the end; the first up move and the fifth carry a short pulse instead
(12 cycles, rising 0 and 4 cycles after the request, inside the voltage step, so the throttle
returns to N1 before or while the divider step comes).

``droop_fb`` (``arp_test_droop_fb``): the divider-only table of ``droop_div``; at each of the
ratios 3, 8, 1 and 5 the PLL model drops its lock (6 cycles against a filter of 3, the PLL clock
running), so the PLL manager moves the domain's clocks to the reference clock, relocks (40
cycles) and moves them back. The pulse rises before the loss and falls once the clocks are back
(A); rises 0, 3, 7 or 12 aon_clk cycles after the fallback request (R: the switch to the
reference clock in flight); 10 cycles after the fallback acknowledge (L: on the reference clock
while the PLL relocks); 0, 4 or 9 cycles after the request falls (X: the switch back in flight);
or rises before the loss and falls 3 cycles after the request (E: the throttle ends during the
switch), each plus a random fraction. The regions are: up to a cycle before the fallback request
(the PLL), from its acknowledge to a cycle before the request falls (the reference clock), from
the acknowledge's fall (the PLL), the hook edges taken from the clock controller's hook probe.
Also: the PLL locked again at its setting with one loss counted and the DVFS domain at its point
(models). Domain 0 takes every case (two or three per ratio), the other domains one per ratio.

The unit checker's clock check (``arp_pdt_clk_check``, every PLL, DVFS and thermal test) expects
T(N) in place of N for a clock of DVFS domain k while DVFS_DROOP.EN of k (as written) is set and
k's droop input is high, with no expectation for 2 aon_clk cycles plus 20 source cycles after
that condition starts and for HOLD + 8 aon_clk cycles plus 36 source cycles after it ends (the
hold, the 16-cycle stretch, the synchronizers, a period boundary); with the input low, as in
every earlier test, it is unchanged. So every test of that environment that raises a droop input
checks the throttled ratio of every running clock of the domain; its interval count at a
throttled ratio is printed by the tests above. The clock monitors that every test runs
(``arp_gclk_mon``, the shortest phase allowed by the configuration) are unchanged: they do not
know the ratio in use, so the whole-phase check stays in the tests' own recorders.

Not covered: a droop during a DVFS relock (a change of the PLL setting: the clocks on the
reference clock meanwhile), during a PLL fallback whose PLL clock stops (the forced release and
the divider hold, after which the throttle waits for the ratio to be sent again), during a
source switch written by software (CLK_CFG) and during a clock gate's close or open; the
throttle disabled (EN = 0) with the input high other than in ``droop_short`` (DVFS domain 0,
ratio 5, the reference clock); a HOLD other than 8; the count's saturation. The trace buffer's
droop record is tested by ``top_trace_cmdroop_*`` (:doc:`testplan_obs`).

Results
-------

Run by ``dv/run_tests.py`` (ARP_JOBS=2, a loaded machine; wall time of the simulation, the build
not included):

=========================  =========  ==========  =============================================
Test                       Config.    Time        Figures printed
=========================  =========  ==========  =============================================
top_qbound_hold_bringup    Bring-up   1-3 s       L = 51: line 55 cycles after the write; ID
                                                  read behind 3 waits 164 cycles; L = 0: 4
top_qbound_hold_phone      Phone      33 s        L = 61: line 65 cycles; ID read behind 3
                                                  waits 194 cycles; L = 0: 4 cycles
top_droop_ratio_bringup    Bring-up   9-32 s      137 pulses on 6 clocks; first slowed period
                                                  at most 2.739 source cycles beyond one output
                                                  period (ratio 1), figure 4
top_droop_ratio_phone      Phone      185-267 s   137 pulses on 6 clocks; first slowed period
                                                  at most 2.380 source cycles beyond one output
                                                  period (ratio 1), figure 4
top_droop_short_bringup    Bring-up   4-15 s      41 of 96 short pulses started a throttle
top_droop_short_phone      Phone      71-114 s    40 of 96 short pulses started a throttle
top_droop_change_bringup   Bring-up   1-5 s
top_droop_change_phone     Phone      19-25 s
top_droop_div_bringup      Bring-up   6-8 s       36 pulses (216 clock pulses), rising -3.47 to
                                                  17.34 cycles from the divider command: 7
                                                  before it, 23 up to its acknowledge, 6 after;
                                                  first slowed period at most 2.856 source
                                                  cycles beyond one output period; idle figure
                                                  at most 12.00 cycles; 3870 intervals at a
                                                  throttled ratio in the clock check
top_droop_div_phone        Phone      305-406 s   60 pulses (360 clock pulses), rising -3.24 to
                                                  17.22 cycles from the command: 10 before it,
                                                  40 up to its acknowledge, 10 after; at most
                                                  2.825 source cycles beyond one output period;
                                                  idle figure at most 12.00 cycles on domain 0
                                                  (printed for domains 1, 2 and 3: at most
                                                  13.00, 12.00 and 15.00); 5880 throttled
                                                  intervals in the clock check
top_droop_vstep_bringup    Bring-up   2 s         8 pulses (48 clock pulses); at most 1.694
                                                  source cycles beyond one output period; 828
                                                  throttled intervals in the clock check
top_droop_vstep_phone      Phone      168-242 s   32 pulses (192 clock pulses); at most 1.851;
                                                  2874 throttled intervals in the clock check
top_droop_fb_bringup       Bring-up   2-3 s       10 pulses (60 clock pulses), 6 rising in a
                                                  fallback switch; 24 rises in a stable source,
                                                  at most 1.767 source cycles beyond one output
                                                  period; 128 throttled intervals in the clock
                                                  check
top_droop_fb_phone         Phone      133-174 s   22 pulses (132 clock pulses), 13 rising in a
                                                  switch; 54 rises in a stable source, at most
                                                  2.035; 391 throttled intervals in the clock
                                                  check
=========================  =========  ==========  =============================================

The droop latency (``DROOP LATENCY`` lines of ``top_droop_ratio_phone``, the specification's
figure, and of ``top_droop_ratio_bringup``): worst first slowed period per ratio, in source cycles
after the input's rise, against the bound 4 + N. Phone: ratio 1 3.380, 2 3.405, 3 4.236, 4 5.527,
5 6.643, 6 7.267, 7 8.523, 8 9.887, 9 10.902, 10 11.775, 11 12.906, 12 13.825, 13 14.793,
14 15.856, 15 16.580. Bring-up: ratio 1 3.739, 2 3.468, 3 4.773, 4 5.935, 5 6.695, 6 7.989,
7 8.926, 8 9.798, 9 10.829, 10 11.701, 11 12.867, 12 13.719, 13 14.875, 14 15.324, 15 16.821.
Ratio 16 is not slowed (T(16) = 16). An earlier version of ``top_droop_ratio_phone`` that checked
the same bound without printing it passed in 383 s.

Later runs of the six droop tests (the same seeds, the bench as it is now: three Bring-up and two
Phone runs, each passed, each figure the same in every run of a configuration) printed other
per-ratio figures for some ratios: Phone ratio 6 7.805, 7 8.918, 11 12.390; Bring-up ratio 12
13.778, 15 16.771; the others, and the worst beyond one output period (2.380, 2.739), as above.

The checks of ``droop_div``, ``droop_vstep`` and ``droop_fb`` and the clock check's throttled
ratio were shown to fail at Bring-up (seeds 75, 76 and 77), in one build of a scratch copy of the
bench with 18 temporary breaks selected by a run-time argument (not committed; the same build
passed the three tests with none selected), one break a run: T(N) taken as N + 1 in the
phase and period sets, the runt bound across a switch at four times the shortest phase, the
throttle due from the rise itself, the throttled window ending HOLD + 30 cycles after the fall,
the unthrottled window starting one cycle after it, the ratio order inverted, the last periods
expected at T(N2) and those before the fall at N2, the expected THROTTLE status inverted, the
THROTTLE bit read with the input high inverted, DVFS_DROOP_CNT expected plus one, the idle
figure's limit at 2 cycles, the kept period checked on a clock of the pulse's own domain, the
clock check expecting N with the throttle on, the rise time taken 1000 ns late, the return bound
at HOLD + 20 cycles, the loss count expected at 2, the throttle's IRQ_DVFS event left out of the
model. Each run failed with the broken check's message in every test that has the check (the
switch bound and the loss count only ``droop_fb``; the ratio order ``droop_div`` and
``droop_vstep``, ``droop_fb`` keeping one ratio; the idle limit ``droop_div``; the THROTTLE bit
with the input high ``droop_div`` and ``droop_vstep``), but for the IRQ_DVFS event left out:
``droop_div`` and ``droop_fb`` failed, ``droop_vstep`` passed (every pulse of it lies in a move
whose done event sets the same bit before the next read).
