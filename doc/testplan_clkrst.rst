Test plan: clock and reset outputs at the top level
===================================================

Top-level tests of the clock controller, the clock generators and the reset controller, seen at
the pins of ``arp_pmu_phone`` and ``arp_pmu_bringup``. They are written from the specification
(:doc:`units_clock_reset`, :doc:`sequences`, :doc:`registers`, :doc:`integration`,
:doc:`architecture`) and the top-level port list only; expected values come from the
specification's rules and from the environment's reference model, never from the design. Each
test runs in the top-level environment (APB4 agent, device, switch and clock-device models,
reference model, scoreboard with its per-cycle ordering invariants, protocol assertions and a clock
monitor on every ``gclk_o``), has the environment's aon_clk cycle watchdog, and ends with
``TEST PASSED`` or ``$fatal``. Tests are listed in ``dv/tests/clkrst/tests.txt`` as
``clkrst_<test>_phone`` and ``clkrst_<test>_bringup`` with fixed seeds; the test bench top is
``tb_arp_pmu`` and ``+TEST=<name>`` selects the test.

Timing method. The test bench clocks are aon_clk 5 ns, reference clock 4 ns (52.084 ns, the 19.2
MHz reference clock of a phone, in the tests run with ``+REF_PS=52084``), PLL outputs 1.6,
2.0, 2.5 and 3.2 ns (repeating over the PLLs); every edge falls on a whole picosecond, so equality
checks on clock edges use a tolerance of 2 ps. Outputs driven from aon_clk flops are sampled 1 ns
after each rising edge of aon_clk and timed at that edge; ``gclk_o`` and ``rst_no`` edges are
timed exactly by event controls. The device models change their outputs at the falling edge of
aon_clk, so a QACCEPTn edge at the pin is timed at that falling edge.

Clock gate and idle auto-gating (clkrst_gate_*)
-----------------------------------------------

Two domains ON (Phone: 10, outside every DVFS domain, and 3; Bring-up: 2 and 0). For every source
and ratio whose output period is at most one aon_clk period (Phone 17 settings, Bring-up 6), twice
with different clock-device accept latencies (0 to 3 aon_clk cycles), on the clocks of both
domains in turn: CLK_CFG with auto-gating on and a hysteresis of 6 cycles, QACTIVE low.

+--------------------------------+--------------------------------+--------------------------------+
| Check                          | How                            | Specification statement        |
+================================+================================+================================+
| gate latency at most 4 aon_clk | from the clock device's        | target "a clock gate closes    |
| cycles                         | QACCEPTn falling at the        | within 4 aon_clk cycles of the |
|                                | pin (t0) the last rising edge  | last QACCEPTn falling", met    |
|                                | of ``gclk_o`` must come no     | on sources of 200 MHz and      |
|                                | later than t0 + 4 aon_clk      | faster (these settings are)    |
|                                | periods (the edge at which the |                                |
|                                | registered enable falls still  |                                |
|                                | passes and is inside that      |                                |
|                                | window, so this is a necessary |                                |
|                                | condition of the target); the  |                                |
|                                | clock must then stay stopped   |                                |
|                                | for 10 more cycles; each       |                                |
|                                | figure and the worst one are   |                                |
|                                | printed                        |                                |
+--------------------------------+--------------------------------+--------------------------------+
| gate only after quiescence     | at t0 the clock has risen      | clock controller: "gate only   |
|                                | within its period, and it runs | after QACCEPTn falls"          |
|                                | during the hysteresis          |                                |
+--------------------------------+--------------------------------+--------------------------------+
| hysteresis                     | QREQn falls no earlier than 6  | "QACTIVE low for hyst          |
|                                | cycles after QACTIVE fell at   | consecutive aon_clk cycles     |
|                                | the pin; a QACTIVE low pulse   | starts a stop"                 |
|                                | of hyst - 8 cycles (hyst 24)   |                                |
|                                | stops nothing                  |                                |
+--------------------------------+--------------------------------+--------------------------------+
| status while gated             | CLK_STATUS gate open 0, QREQn  | CLK_STATUS fields              |
|                                | 0                              |                                |
+--------------------------------+--------------------------------+--------------------------------+
| wake                           | QACTIVE high: QREQn rises only | "QACTIVE high ... opens the    |
|                                | after a rising edge of         | gate and exits at once"; "exit |
|                                | ``gclk_o`` later than the      | ungates first, then raises     |
|                                | wake; QACCEPTn then rises and  | QREQn"                         |
|                                | the clock keeps running        |                                |
+--------------------------------+--------------------------------+--------------------------------+
| auto-gating disabled           | QACTIVE low for 84 cycles:     | idle auto-gating only when     |
|                                | QREQn stays high and the clock | ``autogate_en`` is set         |
|                                | runs every cycle               |                                |
+--------------------------------+--------------------------------+--------------------------------+
| deny                           | the clock device denies the    | "on QDENY high the controller  |
|                                | stop: the clock runs through   | ... raises QREQn ... the clock |
|                                | QREQn low, QDENY, QREQn high,  | never stopped"; "a deny        |
|                                | QDENY low; QACCEPTn stays      | restarts the hysteresis count" |
|                                | high; the retry comes at least |                                |
|                                | a full hysteresis after QDENY  |                                |
|                                | rose and, accepted, gates      |                                |
|                                | within the latency             |                                |
+--------------------------------+--------------------------------+--------------------------------+
| clock-gated idle               | every clock of a domain        | PD_STATUS clock-gated idle;    |
|                                | idle-gated: PD_STATUS bit 12   | ``dom_rsp.idle``               |
|                                | set and the mode still ON;     |                                |
|                                | cleared after the wake         |                                |
+--------------------------------+--------------------------------+--------------------------------+
| no runt pulse                  | the clock monitor holds each   | clock generator: no pulse      |
|                                | clock to the shorter phase of  | shorter than allowed           |
|                                | its setting through gating and |                                |
|                                | ungating                       |                                |
+--------------------------------+--------------------------------+--------------------------------+

Clock and reset order around power transitions (clkrst_order_*)
---------------------------------------------------------------

Three domains (Phone: 0, 13, 20; Bring-up: 0, 1, 2), every clock of each on a different source
and ratio 1 to 3, clock devices answering in 1 to 3 cycles, every step delay 2 ticks and the
STEP_ISO delay 3; OFF -> ON -> OFF twice per domain.

=====================================  ============================================  ==============================
Check                                  How                                           Specification statement
=====================================  ============================================  ==============================
OFF: clocks stopped before isolation   every clock's QREQn and QACCEPTn fell before  power sequences, going down:
                                       isolation rose, and each ``gclk_o``'s next    1 clocks stop, 2 isolation on
                                       edge (last edge + period) was due no later
                                       than isolation rose and never came
OFF: gate latency of the domain stop   for each clock on a source of 200 MHz or      target "a clock gate closes
                                       faster (any ratio), no rising edge later      within four cycles of the last
                                       than 4 aon_clk periods after its QACCEPTn     QACCEPTn falling"; the clock
                                       fell; on a slower source, 4 source periods    generator's limit on slower
                                       (figures printed)                             sources
OFF: clock stop after quiescence       at each clock QREQn fall every device slot    "quiescence comes first"
                                       is quiescent (Q-Channel QREQn and QACCEPTn
                                       low, P-Channel not ON, no handshake open)
OFF: reset after isolation             every reset domain of the domain asserts      2 isolation on, then the
                                       once, at least the STEP_ISO delay after       STEP_ISO delay; 4 reset
                                       isolation rose, and does not release          asserted
OFF: switch steps last                 the first segment enable falls after          5 the switch steps
                                       isolation, after every reset assertion and
                                       after the last ``gclk_o`` edge
ON: clocks after power                 first ``gclk_o`` edge of every clock after    going up: 1 steps, 2 clocks
                                       the last segment enable rose                  on
ON: gate before QREQn                  each clock toggles before its QREQn rises     "CLKD_OPEN (gates open, each
                                                                                     clock's QREQn still low)"
ON: reset after clocks                 every reset domain releases once, after       4 reset release after 2
                                       every clock of the domain toggled
ON: clock exit after reset             every clock QREQn rises after the last        5 clock Q-Channels exit after
                                       reset release                                 4
ON: isolation off after reset          isolation falls at least the STEP_ISO delay   5 "the STEP_ISO delay followed
                                       after the last reset release                  by isolation off"
ON: device exit last                   the first device exit (Q-Channel QREQn rise,  6 "when both are done ... exits
                                       P-Channel PSTATE ON) after isolation off and  the devices"
                                       after every clock QACCEPTn rose, with every
                                       clock toggling
=====================================  ============================================  ==============================

Divider and source changes while running (clkrst_change_*)
----------------------------------------------------------

Phone: the three clocks of domain 9 (outside every DVFS domain), 10 changes each. Bring-up: the
clocks of domain 2 and of domain 0 (DVFS domain 0; the register drives every clock until the DVFS
controller is built, so these clocks move to a non-DVFS domain when it is), 12 changes each. The
clocks change in parallel threads while their domain is ON with its devices running. Each change
is ratio only, source only or both, ratio 1 to 16, source the reference clock, any PLL, or 15
(above NUM_PLL: the reference clock).

=====================================  ============================================  ==============================
Check                                  How                                           Specification statement
=====================================  ============================================  ==============================
no runt pulse                          before each write the clock monitor's limit   "no output pulse (high or low
                                       is set to the shorter phase of the old and    phase) is shorter than the
                                       the new setting; after the change it is the   shorter phase of the old and
                                       new setting's shorter phase; any shorter      the new setting"; target 5's
                                       phase fails the test                          clock monitor
change completes                       CLK_STATUS polled until change in flight 0,   CLK_STATUS; "a source value
                                       source in use and ratio in use as written     above NUM_PLL is sent as the
                                       (source above NUM_PLL reads 0), at most 200   reference clock"
                                       reads; then read once more against the
                                       reference model
period and duty                        three periods edge by edge: period = ratio x  divider: ratio div_m1 + 1;
                                       source period, high phase N/2 (even N, and    "even ratios and ratio 1 have
                                       half a source period for N = 1) or (N-1)/2    a 50 % duty cycle; an odd
                                       source periods (odd N)                        ratio N > 1 has a high phase
                                                                                     of (N - 1) / 2"
=====================================  ============================================  ==============================

A source switch pauses the output clock (the current period ends, the mux releases the old
source in its own domain, then enables the new one). While such a change is in flight the test
widens the environment's run window of that clock (the window its scoreboard uses for "gated
while its Q-Channel is in RUN") to the old output period, three old and three new source periods,
two new output periods and one aon_clk cycle, and restores it afterwards; the clock monitor's
phase check is not widened. The longest gap between rising edges during a change is printed.

Not checked here: the 16-cycle completion of a DVFS frequency change (the DVFS controller is not
built); the forced release of a stopped source (``clkrst_stop_*`` and ``clkrst_frel_*`` below).

Forced release on running clocks (clkrst_frel_*)
------------------------------------------------

Run with the 19.2 MHz reference clock (``+REF_PS=52084``): a ratio-16 period on it is 833 ns, 167
aon_clk cycles, so a ratio change or a switch onto it waits longer than a short ``ACK_TIMEOUT``
and the channel's forced release rises while the source still runs. The first clock outside every
DVFS domain (Phone: clock 8 in domain 8; Bring-up: clock 2 in domain 2), its domain ON, idle
auto-gating off, its device busy. For each ``ACK_TIMEOUT`` of the list 1, 2, 4, 8, 12, 15, 16, 18,
21, 25, 30, 40, 50, 62, 75, 90 on Bring-up, 1, 15, 16, 21, 62, 90 on Phone, whose simulation is
slower (``+FREL_T=<a>,<b>,...`` gives the list), starting from the
reference clock at ratio 16: eight ratio changes 8 <-> 16 on the reference clock, each written
once CLK_STATUS shows the previous one complete; reference clock at ratio 16 to PLL 0 at ratio 1
and back; reference clock at ratio 8 to PLL 0 at ratio 16 and back to ratio 8, then 16; PLL 0 at
ratio 1, then stopped high or low just after an output edge, and a switch to the reference clock
at ratio 16.

=====================================  ============================================  ==============================
Check                                  How                                           Specification statement
=====================================  ============================================  ==============================
no phase outside the two settings      every ``gclk_o`` phase (exact edge times,     divider: "no output pulse ...
                                       2 ps) during a change is a whole phase (high  shorter than the shorter phase
                                       or low as it is) of the old or the new ratio  of the old and the new
                                       on the old or the new source, and at least    setting", "a new ratio takes
                                       the shorter phase of the two settings; for a  effect at an output period
                                       source change one phase may span the mux's    boundary"; ACK_TIMEOUT: "any
                                       gap, at most the longest such phase plus 5    value is safe for running
                                       periods of each source (the mux's enable      clocks"; forced release "acts
                                       chains: two to three edges and a falling one  only on a source seen
                                       of each source, plus the select's arrival);   stopped"
                                       a ratio change alone allows no exception
steady after completion                from the first rising edge after CLK_STATUS   CLK_STATUS; divider duty rule
                                       shows the change complete, every phase is
                                       the new setting's exactly, until the next
                                       write (at least three periods)
clock runs with its Q-Channel in RUN   every aon_clk cycle with QREQn and QACCEPTn   requirements: no domain loses
                                       high, the time since the last edge is at      its clock while a device still
                                       most the longest phase allowed then (the new  has work; clock controller
                                       setting's low phase once complete), so a      (gate only after QACCEPTn)
                                       clock that stops fails without another edge;
                                       the environment's scoreboard also checks its
                                       run window
change completes                       CLK_STATUS change in flight 0, source and     clock controller, forced
                                       ratio in use as written within 200 reads      release
                                       (400 after the stopped PLL)
switch away from a stopped PLL         the switch to the reference clock completes;  forced release: "a switch away
                                       every phase at least the shorter phase of     from a stopped source"
                                       both settings, the new setting's exactly
                                       once complete; the PLL restarts after
=====================================  ============================================  ==============================

Per timeout the test prints the phases checked, the shortest phase over the shortest one allowed
then and the longest over the longest allowed (a phase of a completed change against its exact
value), and the failed phase checks (the first three of each timeout in full, the rest counted).

Run (registered seed, the runner's arguments): on the generator before its source activity detectors
clkrst_frel_bringup fails at every timeout of its list (at 21: a 100 ns high phase against 208 ns,
no edge for 417 ns with the Q-Channel in RUN, then high phases of 30 to 47 ns repeating with the
change complete; 13 to 408 failed phase checks per timeout) and clkrst_frel_phone at each of its six
(shortest phase 0.05 to 1.0 of the shortest allowed, longest up to 33 times the longest allowed).
With the detectors clkrst_frel_bringup passes: 16 timeouts, 257 changes, 39,403 phases, every one
within its bounds. clkrst_frel_phone was not run on that design (its build did not finish in the
time available).

Reset sources (clkrst_rstsrc_*)
-------------------------------

Phone: domains 0, 1, 9, 16 and 23 ON (reset domains 0, 1, 9, 16, 23, 24, 25), the others OFF.
Bring-up: domains 0 and 2 ON (reset domains 0, 2, 3), domain 1 OFF. Release stages (3 r) mod 4.

=====================================  ============================================  ==============================
Check                                  How                                           Specification statement
=====================================  ============================================  ==============================
power-on reason                        RST_REASON reads 0x01 after power-on          "reset only by power-on (POR
                                                                                     value: por bit set)"
system resets assert every output      warm pin, watchdog pin, both pins in the      "System reset (warm, watchdog,
                                       same cycle (each held 10 cycles), SYS_RST     software system ...): every
                                       key: every released reset domain asserts;     reset domain output asserts"
                                       with a pin held, ``rst_no`` is all zero and
                                       RST_STATUS reads 0
reset reason                           RST_REASON 0x02, 0x04, 0x06, 0x08: exactly    "the reason register loads the
                                       the causes of the last reset                  causes seen (replacing the
                                                                                     previous value)"
release and held domains               after the source is gone every reset domain   "after the source is gone the
                                       of an ON domain releases once, in stage       reset domains release in stage
                                       order; reset domains of OFF domains never     order"; held =
                                       release; no domain changes its power state;   ``pd_rst_req`` of an OFF
                                       RST_STATUS against the model                  domain; "the PMU's own
                                                                                     registers are not reset"
wrong key                              SYS_RST 0x5AFE0002, 0x00000001 and the key    SYS_RST: "value other than the
                                       with PSTRB 0111: PSLVERR, no reset edge in    key: PSLVERR"; CMD class
                                       60 cycles, RST_REASON unchanged               PSTRB rule
software per-domain reset              RST_CFG sw_assert on a reset domain of an ON  "held = ... OR sw_assert ..."
                                       domain: only it asserts; RST_STATUS and the
                                       released bit of RST_CFG against the model;
                                       RST_REASON unchanged; clearing releases it
                                       and nothing else moves. On a reset domain of
                                       an OFF domain: no edge at all
power-up after resets                  the OFF domain then goes ON and releases its  sequences, reset release
                                       reset domains
=====================================  ============================================  ==============================

Staged release (clkrst_stage_*)
-------------------------------

Random release stages (seeded), with the stage order unlike the index order; the power domain
with two reset domains (Phone: domain 2 with reset domains 2 and 26; Bring-up: domain 0 with 0 and
3) gets stage 6 on the lower index and 1 on the higher. Phone: every domain but 5 and 17 ON;
Bring-up: domains 0 and 2 ON.

+----------------------------------+----------------------------------+----------------------------+
| Check                            | How                              | Specification statement    |
+==================================+==================================+============================+
| staged release after a system    | software system reset, then warm | "r may release when it is  |
| reset                            | reset: for every reset domain    | not held and every reset   |
|                                  | that releases, every reset       | domain of a lower stage    |
|                                  | domain not held (ON domain, no   | that is not held is        |
|                                  | software reset) of a lower stage | released and acknowledged" |
|                                  | released strictly earlier; each  |                            |
|                                  | not-held one releases exactly    |                            |
|                                  | once; held ones never            |                            |
+----------------------------------+----------------------------------+----------------------------+
| held reset domain does not block | the reset domain of the lowest   | same ("that is not held")  |
|                                  | stage held by its software reset |                            |
|                                  | during a warm reset: the others  |                            |
|                                  | release in order; clearing the   |                            |
|                                  | software reset releases it       |                            |
+----------------------------------+----------------------------------+----------------------------+
| power-up of many domains         | within each power domain the     | same; sequencers release   |
|                                  | reset domain of the lower stage  | their reset domains in     |
|                                  | releases first                   | stage order                |
+----------------------------------+----------------------------------+----------------------------+
| OFF -> ON of the                 | its reset domains release in     | same                       |
| two-reset-domain power domain    | stage order, with both stage     |                            |
|                                  | assignments (6/1, then 0/7); no  |                            |
|                                  | reset domain of another power    |                            |
|                                  | domain moves                     |                            |
+----------------------------------+----------------------------------+----------------------------+

Across power domains that power up together the rule is not checked: whether a reset domain of
another domain is still held by its sequencer is not visible at the pins.

Software reset of an ON domain (clkrst_rstswon_*)
-------------------------------------------------

The power domain with two reset domains (Phone: domain 2 with reset domains 2 and 26; Bring-up:
domain 0 with 0 and 3) is ON, its reset domains at stages 1 (lower index) and 4; another domain
(Phone 3, Bring-up 2), whose reset domains get stage 6, is powered up and down as traffic. Every
case runs twice: with the domain's devices and clocks idle (QACTIVE low, no idle auto-gating),
then with traffic (device and clock QACTIVE toggling at random, idle auto-gating with a
hysteresis of 4 on the reset domains' target clock, the other domain moving).

===================================  ==================================  ===========================
Check                                How                                 Specification statement
===================================  ==================================  ===========================
assertion                            RST_CFG [8] written 1: the reset    "held = ... OR sw_assert";
                                     domain falls once, within 10        assertion: ``assert_q`` at
                                     aon_clk cycles of the write's APB   the edge after ``held``,
                                     completion (its latest arrival, 8,  ``rst_no`` with it
                                     plus two); RST_STATUS and RST_CFG
                                     right behind it against the model
held under traffic                   40 to 200 cycles: the domain stays  "held = ..." (no other
                                     ON at the pins (no transition       cause moves); "quiescence
                                     record, isolation off), no other    first" (the scoreboard's
                                     reset domain moves (the traffic     checks)
                                     domain's own excepted)
release                              RST_CFG [8] written 0: one rise,    release rule; latency of a
                                     after the write, within the         release: ``assert_q`` at
                                     release latency (the reference      the next edge, ``rst_no``
                                     model's bound: latest arrival,      at the second (third)
                                     three cycles, three target clock    target edge
                                     edges); the scoreboard holds the
                                     edge to the same bound and the
                                     domain powered ON; RST_STATUS
                                     right behind the write (the model
                                     allows the bit low until release
                                     and acknowledge) and after 60
                                     cycles against the model
both, lower stage released first     both asserted, the stage-1 release  "r may release when it is
                                     written first: the stage-4 reset    not held and every reset
                                     domain rises strictly after the     domain of a lower stage
                                     stage-1 one                         that is not held is
                                                                         released and acknowledged"
both, higher stage released first    the stage-4 release written first:  same ("that is not held")
                                     each rises once within its bound
                                     (the stage-1 one held when the
                                     stage-4 one executes)
===================================  ==================================  ===========================

Not done here: a transition of the domain while its reset domain is held by software (going up,
the sequencer's reset acknowledge never falls: a FAULT, the acknowledge timeout's case; going down
to FULL_RET, the save would come under a reset already asserted, which the scoreboard's save rule
refuses).

Run on its registered seed (random initial values) on both configurations: passes; releases
seen 5.6 to 6.2 aon_clk cycles after the release write's APB completion for one reset domain, 8.8
to 9.8 for the stage-4 one behind the stage-1 one, against the scoreboard's bound of 14 (8 of
them the command's arrival window); Phone powered domain 3 up and down six times meanwhile. Each of its checks and the scoreboard's was shown to fail once on a copy outside
the repository: the exemption ended at the register write (the earlier rule: every release of an
ON domain fails the sequencer's reset release check), the release bound shortened by 10 cycles,
the powered-ON condition inverted, the stage comparison inverted, an assertion limit of one
cycle.

What was run
------------

Each test was compiled with the project's Verilator command (``--binary --timing --assert
--x-assign unique --x-initial unique``) for each configuration and run on its registered seed, in
two ways:

- with the runner's arguments (``+verilator+rand+reset+2``, random initial values): all ten fail.
  The failures come from the design assertions (asynchronous FIFO, APB slave, divider, reset
  synchronizer) and from the scoreboard (gated clocks of OFF domains toggling right after the
  power-on reset; on Bring-up a clock that never runs after its domain powers up), not from
  the checks of these tests; they are listed as known issues;
- without random initial values: all ten pass. Measured there: auto-gating gate latency, worst
  2.93 aon_clk cycles on Phone (36 measurements) and 2.70 on Bring-up (14); domain-stop gate
  latency, worst 2.36 (Phone) and 2.06 (Bring-up) aon_clk cycles; 30 (Phone) and 60 (Bring-up)
  clock changes with no runt pulse.

Each check was also shown to fail on purpose once (a gate limit of half a cycle, a longer
STEP_ISO delay, a wrong ratio, a wrong reset reason, a reversed stage comparison), on test copies
outside the repository.
