Test plan: crossing cells and clock generator unit tests
========================================================

Unit benches for ``arp_async_fifo``, ``arp_hs_cdc``, ``arp_clk_mux`` (:doc:`common`) and
``arp_clk_gen`` (:doc:`units_clock_reset`, section "Clock generator"). They are written from the
specification and the port lists only; expected values come from models in the benches. Each
bench is plain SystemVerilog classes with virtual interfaces, runs under Verilator with
``--timing`` and ``--assert`` (the cells' own assertions are on), uses fixed seeds (``+seed=<n>``)
and has a simulated-time watchdog plus a progress or cycle bound per operation. Tests are listed
in ``dv/unit/common/tests.txt`` and ``dv/unit/clk_gen/tests.txt``. Times are measured in
picoseconds (1 ps precision); every source edge falls on a whole picosecond, so the equality
checks on pulse widths use a tolerance of 1 ps.

Asynchronous FIFO (tb_async_fifo)
---------------------------------

Three instances run at once: 8 x 8 (the defaults), 8 bits x 2 and 32 bits x 16. Each runs four
phases with new write and read clock periods: a ratio n:d with n and d from 1 to 7 (one phase in
three forced to 1:7 or 7:1), base period 1.6 to 3.2 ns, and an offset of up to 97 ps so that the
clocks drift against each other; ``+clk=apb_aon`` pins the first phase to write 400 MHz / read
200 MHz, ``+clk=aon_apb`` to the reverse. Writes have random gaps and reads random stalls, with the
probability changing every 16 to 300 cycles between back-to-back and sparse, so the FIFO runs
full and empty.

+---------------------------------+---------------------------------+------------------------------+
| Check                           | How                             | Specification statement      |
+=================================+=================================+==============================+
| no loss, duplication or         | scoreboard queue of accepted    | a FIFO under valid/ready     |
| reordering                      | writes; every read compared     | handshakes; "rdata_o is the  |
|                                 | with the head; counts per phase | head entry"                  |
|                                 | equal the writes issued         |                              |
+---------------------------------+---------------------------------+------------------------------+
| ``rdata_o`` is the head entry   | compared at every read-clock    | "rdata_o is the head entry   |
|                                 | edge with ``rvalid_o`` high,    | (first-word fall-through)"   |
|                                 | not only on a read              |                              |
+---------------------------------+---------------------------------+------------------------------+
| ``wready_o`` never lies         | no write accepted with the      | "wready_o is not full"       |
|                                 | model holding DEPTH entries     |                              |
+---------------------------------+---------------------------------+------------------------------+
| ``rvalid_o`` never lies         | ``rvalid_o`` never high with    | "rvalid_o is not empty"      |
|                                 | the model empty                 |                              |
+---------------------------------+---------------------------------+------------------------------+
| flags not pessimistic beyond    | ``wready_o`` low only if the    | "Gray-coded pointers         |
| the synchronizers               | occupancy counted with the      | synchronized with arp_sync2" |
|                                 | reads older than 2 read + 5     | (two to three destination    |
|                                 | write periods is DEPTH;         | edges)                       |
|                                 | ``rvalid_o`` low only if the    |                              |
|                                 | occupancy counted with the      |                              |
|                                 | writes older than 2 write + 5   |                              |
|                                 | read periods is zero (the       |                              |
|                                 | bench's bound)                  |                              |
+---------------------------------+---------------------------------+------------------------------+
| reset of both ends mid-traffic  | phase 1 asserts both resets     | "Both ends must be reset     |
|                                 | together at a random time with  | together"                    |
|                                 | data queued, releases each      |                              |
|                                 | synchronously to its own clock; |                              |
|                                 | the model is emptied; traffic   |                              |
|                                 | then runs again                 |                              |
+---------------------------------+---------------------------------+------------------------------+
| full and empty reached          | the test fails if the model was | (a check that can't run      |
|                                 | never full or never seen empty  | fails)                       |
+---------------------------------+---------------------------------+------------------------------+

Handshake crossing (tb_hs_cdc)
------------------------------

Two instances: 12 bits with ``RESET_VAL`` 0xa53, and 32 bits with the default. Four phases with new
random source and destination clock ratios (1:7 to 7:1) and phases, random valid gaps and
``dst_ready_i`` stalls; phase 1 resets both sides mid-traffic.

- Every transfer delivered exactly once, in order, with its data: scoreboard queue, each
  destination transfer compared with the head ("No data is lost, duplicated or reordered").
- ``dst_valid_o`` never high with nothing outstanding.
- Data stable while ``dst_valid_o`` is high: a transfer presented and not taken stays presented
  with the same ``dst_data_o`` at the next destination edge ("presents dst_valid_o with the held
  data until dst_ready_i").
- ``src_ready_o`` low at the source edge after an acceptance ("src_ready_o is low from then until
  the destination's acknowledge has returned").
- At most one transfer outstanding when the source accepts a new one (two after it): the source
  holding register and the destination register are the only storage the specification
  describes.
- After every reset ``dst_valid_o`` is low and ``dst_data_o`` equals ``RESET_VAL`` (also while in
  reset) ("dst_data_o is a destination register ... reset to RESET_VAL").

Clock mux (tb_clk_mux)
----------------------

Instances with ``NUM_SRC`` 2 and 9 (``+bench=n2`` or ``n9`` selects one). Sources: period 1.6 to
10 ns, duty cycle 40 % to 60 % (so high and low phases differ), random start phase. 80 select
operations per instance: a switch to a random other source (one in four with the old source
stopped), or the same select again; one reset in the middle.

- Clock monitor on ``clk_o`` (every high and low phase measured). Steady state: each high phase
  equals the selected source's high phase and each low phase its low phase (output frequency and
  duty match the selected source). During a switch from a to b: each high phase equals a whole
  high phase of a or of b (an output pulse is a source pulse, gated only while that source is
  low); each low phase is at least the shortest phase of a and b (hazard 1: "no pulse is shorter
  than a phase of either source"). Zero-width or unknown phases fail. Steady state starts at the
  first rising edge of ``clk_o`` after ``en_o`` is one-hot at b; at least 4 rising edges must
  follow in 5 periods of b.
- ``en_o``: never two enables on (the new source waits for every other enable to be seen off);
  in steady state one-hot at ``sel_i`` and unchanged ("sel_i must be held stable until en_o shows
  the switch complete"; the bench holds ``sel_i`` until then).
- Reset: in reset every enable is off and ``clk_o`` low; after release the source selected by
  ``sel_i`` turns on ("After rst_ni every enable is off and the source selected by sel_i turns
  on after its synchronizer").
- Stopped old source (hazards 2 to 4): the old source stops high or low either before the select
  changes or up to three of its periods after (mid-switch). After a timeout of 20 periods of the
  slowest source: if the old source stopped first, its enable must still be on and the new one
  off; if the switch has not completed, ``force_i`` rises and the switch must complete within
  10 periods of the new source; ``force_i`` falls once it has. Stopped high, the output high phase
  that ends at the forced release must last at least the timeout (hazard 3). In half of the forced
  switches the old source restarts while ``force_i`` is still high and its enable must stay off
  (hazard 4).
- Switch bound: en_o one-hot at the new source within 10 periods of old plus new source (the
  bench's bound; the specification gives no figure).

Clock generator (tb_clk_gen)
----------------------------

Instances with ``NUM_SRC`` 3 and 9 (``+bench=n3`` or ``n9``). aon_clk 200 MHz; reference clock
100 to 250 MHz, PLL 1 400 to 625 MHz, other PLLs 100 to 625 MHz, 50 % duty, random phases. The
aon side is driven as the clock controller would: ``cfg_valid``/``src``/``div_m1`` held until
``cfg_ready``; ``force_rel`` raised after ``sw_busy`` has been high for 200 aon_clk cycles and
held until ``sw_busy`` falls. 60 random operations per test: ratio changes (1 to 16) on the same
source, source changes, the same setting again, source changes with a stopped old source, and
gate sequences. ``+mix=run`` keeps every source running, ``+mix=stop`` stops the old source in
every other operation, ``+mix=all`` mixes both.

Divider model (from the specification): ratio 1 passes the source; even ratio N: high and low
N / 2 source periods; odd N > 1: high (N - 1) / 2, low (N + 1) / 2 source periods.

- Steady state: every ``clk_free_o`` high and low phase equals the model for the setting in use.
- Change: from the acceptance on, every phase is at least the shorter phase of the old and the
  new setting ("no output pulse ... shorter than the shorter phase of the old and the new
  setting"); for a ratio change on the same source every high phase is an old or a new high
  phase and every low phase an old or a new low phase ("a new ratio takes effect at an output
  period boundary"). Before the first change every phase is at least the shortest source phase.
  The first change is checked from the setting after power-on reset, source 0 at ratio 1 (the
  divider section: "after power-on the divider is in bypass (ratio 1, the ratio the aon side and
  the controller assume)"; the register section gives ``CLK_CFG`` reset value source 0, ratio 1).
- Power-on corner (``+por_stop``, tests ``clk_gen_*_porstop_*``): source 0 is held (high or low)
  from before power-on reset until the first change has completed, so it has not run since reset;
  the first change switches to PLL 1 at a ratio of 2 to 16 (forced release allowed). Every phase
  must be at least the shorter phase of source 0 at ratio 1 and of the new setting; the ratio-1
  phases of PLL 1 are shorter than both, so a divider left in bypass on the new source until the
  re-sent ratio applies fails the test. Then the random operations follow as for ``+mix``.
- Completion: ``cfg_ready`` low at the aon edge after the acceptance and back within 4,000
  aon_clk cycles (watchdog); the steady-state check applies from the first ``clk_free_o`` rising
  edge after ``cfg_ready`` is seen high (the period in flight may be the old one: "cfg_ready
  returns when the change is complete in the output clock domain"); at least 3 rising edges in
  the next 5 output periods.
- ``sw_busy`` low from 8 aon_clk cycles after a change completed until the next one; a switch
  with both sources running must never reach the forced-release timeout (the bench's 200 cycles,
  above every change on its sources; the forced-release sweep below allows it).
- Stopped source mid-switch: the old source stops high or low before the change is requested
  (then the change must need ``force_rel``) or up to three of its periods after the acceptance;
  the change must complete, with the pulse checks above.
- Stopped-source cases (``+stuck=<k>`` with ``+por_stop``, tests ``clk_gen_*_stuck*``; the
  configuration sequencer's bounded waits, "Bounded progress" and SW_PARK): the first change
  leaves source 0, stopped since before power-on reset, for source 1 stopped before the request
  with a ratio increase (k = 1), with the ratio unchanged (k = 2), or stopping 1 to 12 aon_clk
  cycles after the acceptance (k = 3); then, in random order from a running setting, a ratio
  change on a stopped source, a switch from a stopped source onto a stopped one without and with
  a ratio increase, a switch whose new source stops up to 40 aon_clk cycles after the acceptance
  with a ratio decrease, a parked ratio change and a parked switch whose source then runs again.
  Each of these changes must return ``cfg_ready`` within the specification's bound of 8
  max(T, 1024) plus 64 aon_clk cycles (T the timeout; 1024 covers the stopped-source decision and
  the longest change on running sources; the bench's release comes one cycle after its 200-cycle
  count, so 8 x 1024 + 64 = 8,256), and the driver's watchdog is 9,000 cycles; a parked change whose source runs again must resume (``sw_busy`` low again
  within 64 aon_clk cycles plus 40 of its slowest periods) and reach its setting, every phase then
  checked as steady; after each case a change onto a running source completes with the phase
  checks. While a source is stopped within such a change only the lower phase bound applies (a
  phase lasts as long as the stop, or ends at the forced release). On the RTL before the bounded
  waits every one of the six tests hangs (watchdog), at its first parked ratio change, ratio
  change on a stopped source, or switch from a stopped source onto a stopped one with a ratio
  increase.
- Gate, no cut pulse: every ``clk_o`` high phase is a whole ``clk_free_o`` high phase (``clk_o``
  never rises or falls inside a ``clk_free_o`` high phase).
- Gate close latency. Criterion: with ``gate_arm`` high (raised 0.5 to 20 aon_clk cycles before)
  and ``qacceptn_i`` falling at a random time t0, no rising edge of ``clk_o`` at a time later than
  t0 + 4 source periods (+1 ps), at any ratio: the specification's "the last rising edge that
  passes comes at most 3 source cycles after the pin (4 with a late-resolving synchronizer),
  whatever the ratio", which on a source at or above aon_clk is within the target of 4 aon_clk
  cycles. A rising edge at or before that time passes: it is the edge in flight at which the
  registered enable falls, and the pulse it starts completes. Two closes per test run on PLL 1
  (400 to 625 MHz) at a random ratio of 1 to 16; the largest latency on sources of 200 MHz and
  faster (in aon_clk cycles) and over every close (in source cycles) is printed. Also:
  ``clk_free_o`` keeps running while the gate is closed; ``gate_open`` falls after the close.
  (Changed with the gate enable moved to the mux output: before, the bound was 4 aon_clk cycles
  only with the output clock at or above aon_clk and 4 output periods otherwise, and the two
  closes ran at ratio 1 or 2. On the gate enable in the divided output clock the new bound fails,
  for example ``clk_gen_n3_run_s1``: a rising edge 28.2 ns after QACCEPTn fell on a 563 MHz
  source, bound 7.1 ns; on the mux-output gate enable every generator test passes.)
- Gate open: ``gate_arm`` falls with ``qacceptn_i`` still low: ``clk_o`` resumes within 6 output
  periods plus 6 aon_clk cycles (the bench's bound) and ``gate_open`` rises; ``qacceptn_i`` rises
  later (exit). With the open condition held that long, and for at least 6 ``clk_free_o`` rising
  edges (the gate enable and its synchronizers run on the mux output and load only at an edge
  after which ``clk_free_o`` is low, so after reset with a source that has not run the gate opens
  only once the source runs), every ``clk_free_o`` pulse must appear on ``clk_o``.
- Gate enable rule, negative cases: ``gate_arm`` high with ``qacceptn_i`` held high (a deny), and
  ``qacceptn_i`` low with ``gate_arm`` low: the clock never stops ("enable = NOT (synchronized
  gate_arm AND synchronized QACCEPTn low)").

- Forced release on running sources (``+frel``, tests ``clk_gen_n3_frel_*``): source 0 is the
  19.2 MHz reference clock (``+src0_ps=52084``), a ratio-16 period of 167 aon_clk cycles, and
  the aon side raises ``force_rel`` T cycles into any wait for source edges, as the channel
  does, with no error for a release on a running source (the specification: the generator acts
  on it only for a source seen stopped, "so any value is safe for running clocks"). For every T
  from ``+frel_lo`` to ``+frel_hi`` (1 to 45 and 46 to 90): eight ratio changes 8 <-> 16 on
  source 0; source 0 at ratio 16 to PLL 1 at ratio 1 and back; source 0 at ratio 8 to PLL 1 at
  ratio 16 and back, then ratio 16; then PLL 1 at ratio 1 stopped high or low and a switch to
  source 0 at ratio 16, which the forced release must complete. The monitor is strict: during
  a change with every source running each phase is, besides the lower bound and the
  same-source rule above, a whole phase (high or low as it is) of the old or the new ratio on
  the old or the new source; for a source change one phase may span the mux's gap, at most the
  longest such phase plus 5 periods of each source. With the steady check after ``cfg_ready``
  and the ``sw_busy`` check, a release that cuts or stretches a running clock, or a change given
  up and resumed on a running source, fails. Per T the test prints the forced releases, the
  phases, the shortest and longest phase, the shortest phase of a change over the shorter phase
  of its two settings and the failed checks (three of each kind in full, the rest counted).
  Run: on the generator before the source activity detectors each timeout run as a probe (1, 8, 15,
  16, 21, 40, 62, 90 and 120 cycles, one run each) fails: phases of 0.13 to 0.61 of the shorter
  setting's phase, low phases of 573 to 729 ns against 417 ns, ``sw_busy`` with no change in flight,
  at 21 also the generator's assertion that ``cfg_ready`` is never high with the hold flag set; 200
  passes. With the detectors both tests pass (811 forced releases raised over 1 to 45, 622 over 46
  to 90): no phase cut or stretched, every phase of a change at least the shorter phase of its
  settings.

Not covered: ``dft_test_en_i`` is held low (the clock generator section gives no behaviour for
it); the phases before the first change are not checked against the reset setting (only
against the shortest source phase); the source periods stay fixed within a test.
