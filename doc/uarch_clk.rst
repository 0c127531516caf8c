Clock controller and clock generator: microarchitecture
=======================================================

Behaviour at the ports: :doc:`units_clock_reset`. Background: the clock controller of the paper
"Low Power Design Using Arm Low Power IP Components", Section 6.5 (gate a clock only after its
device is quiescent; supply the clock again before the device leaves the low-power state).

Modules and files
-----------------

=====================  ===============================  =========================================
Module                 Clock                            Function
=====================  ===============================  =========================================
``arp_clk_ctrl``       aon_clk                          target source and ratio per clock (PLL
                                                        fallback, DVFS ratio), per power domain
                                                        aggregation, DVFS and PLL hooks; one
                                                        ``arp_clk_chan`` per clock
``arp_clk_chan``       aon_clk                          Q-Channel machine, idle auto-gating,
                                                        configuration offers, forced release
``arp_clk_gen``        aon_clk, mux output, divider     configuration sequencer (aon), source mux,
                       output                           divider, output gate, crossings
``arp_clk_div``        mux output                       integer divider 1 to 16
=====================  ===============================  =========================================

File list order: ``rtl/clk/arp_clk_chan.sv``, ``rtl/clk/arp_clk_ctrl.sv``,
``rtl/clk/arp_clk_div.sv``, ``rtl/clk/arp_clk_gen.sv``.

Clock of every flop
-------------------

==========================================  ====================================================
Flops                                       Clock
==========================================  ====================================================
everything in ``arp_clk_ctrl`` and          aon_clk (reset ``aon_rst_ni``)
``arp_clk_chan``; the generator's
configuration sequencer, mux select,
ratio in use, completion-toggle and
enable synchronizers, ``gate_open``
synchronizer; source side of the ratio
crossing
mux enable chains (inside ``arp_clk_mux``)  each source's own clock (reset ``aon_rst_ni``, plus
                                            ``force_rel``)
divider (``arp_clk_div``: phase counter,    mux output, rising edge (reset ``aon_rst_ni``
registered compares, divided level,         released by an ``arp_rst_sync`` on the mux output)
bypass flag, phase lengths, completion
toggle); destination side of the ratio
crossing
gate-arm and QACCEPTn synchronizers, the    divider output ``clk_free_o``, rising edge (reset
registered gate enable                      ``aon_rst_ni`` released by an ``arp_rst_sync`` on
                                            the divider output)
==========================================  ====================================================

The gate enable is on the divider output, not on the mux output: the integrated clock gate
captures its enable while its own clock (the divider output) is low. A mux-output flop changes
at mux edges where the divider output may be rising, a same-edge race into the gate's latch
that would cut a pulse; a divider-output flop launches at the divider output's rising edge and
is captured half a divider period later. The divider runs on the mux output because its phases
are counted in source cycles.

Clock controller channel (per clock, aon_clk)
---------------------------------------------

Inputs QACCEPTn, QDENY and QACTIVE pass one ``arp_sync2`` (reset values low: devices reset
accepted). ``req`` is the request of the clock's power domain (``CLK_PD``).

================  =======  =========  ==========================================================
State             QREQn    gate_arm   Meaning
================  =======  =========  ==========================================================
RUN               1        0          gate open, device running
STOPPING          0        1          waiting for QACCEPTn low and the gate reported closed, or
                                      QDENY
STOPPED           0        1          gate closed (reset state)
OPENING           0        0          waiting for the gate reported open
OPEN              0        0          gate open, device still stopped
EXITING           1        0          waiting for QACCEPTn high and QDENY low
================  =======  =========  ==========================================================

OPENING is the wait that the specification describes inside "Open (STOPPED -> OPEN)"; after a
deny the specification's "raises QREQn, waits for QDENY low and QACCEPTn high" is EXITING.

Transitions (evaluated every aon_clk cycle, first match wins):

- RUN -> STOPPING: ``req`` is STOP or OPEN and no deny is recorded; or idle auto-gating: ``req``
  RUN, ``autogate_en``, QACTIVE (synchronized) low and the idle counter at or above ``hyst``
  (the idle flag is set). QREQn falls and gate_arm rises at the same edge.
- STOPPING -> EXITING: QDENY high (QREQn rises, gate_arm falls; a domain stop records a deny).
- STOPPING -> STOPPED: QACCEPTn low and ``gate_open`` low.
- STOPPED -> OPENING: ``req`` OPEN, or ``req`` RUN unless the clock is idle-gated and still idle
  (idle flag set, QACTIVE low, ``autogate_en`` set).
- OPENING -> OPEN: ``gate_open`` high. An OPENING clock completes the opening even if ``req``
  turns to STOP meanwhile: a disarm shorter than the generator's synchronizer may or may not
  reach it, so the gate state is made known before re-arming.
- OPEN -> STOPPING: ``req`` STOP (gate re-armed; QACCEPTn is already low, so the generator closes
  the gate and STOPPING ends on ``gate_open`` low).
- OPEN -> EXITING: ``req`` RUN (the gate is reported open in OPEN).
- EXITING -> RUN: QACCEPTn high and QDENY low.

Every QREQn change waits for the previous handshake to complete, so a request that changes in
the middle of a transition is followed once the current handshake ends (for example STOP during
EXITING: RUN first, then STOPPING).

Flags: the idle flag is set by an idle stop and cleared when ``req`` is not RUN or RUN is
reached; while it is set the clock counts as RUN for its domain. The deny flag is set by QDENY
during a stop that is not an idle stop and cleared when ``req`` is RUN; while set the clock stays
in RUN (no retry). The idle counter counts consecutive cycles of QACTIVE low in RUN with ``req``
RUN and ``autogate_en`` (saturating at 255) and is zero otherwise, so a deny restarts the
hysteresis. With ``hyst`` = h the stop starts in the first cycle in which QACTIVE has been seen
low for the h previous cycles (h = 0: at once).

Source and ratio (per clock, aon_clk): IDLE (target equals the configuration in use) -> OFFER
(``cfg_valid`` high with the captured target, until ``cfg_ready``) -> BUSY (until ``cfg_ready``
returns, then the configuration in use is updated) -> IDLE. ``settled`` = IDLE and target equal
to in use. Forced release: a counter of consecutive ``sw_busy`` cycles; ``force_rel`` (a flop)
rises when the count reaches ``ack_timeout_i`` (not when it is 0) and falls the cycle after
``sw_busy`` falls.

Clock controller (aon_clk)
--------------------------

- Target source of clock c: ``cfg_i[c].src``, a value above NUM_PLL mapped to 0; 0 while the
  PLL it selects is in fallback (``pll_fallback_req_i``).
- Target ratio: ``cfg_i[c].div_m1``; for a clock of DVFS domain k (``CLK_DVFS``) the ratio last
  set by the DVFS hook once k has made a request (from then on the DVFS controller owns the
  ratio; before that, and while the hooks are tied idle, the register drives every clock).
- DVFS hook k: a request with the acknowledge low captures ``dvfs_div_m1_i[k]``; the acknowledge
  rises one cycle after every clock of k is settled on it and falls the cycle after the request
  falls.
- PLL hook p: the acknowledge rises one cycle after every clock configured on p is settled on the
  reference clock, and falls one cycle after every such clock is settled back on p.
- Domain response (registered, per power domain with static clock masks from ``CLK_PD``): state
  = the request once every clock of d has reached it (STOP: STOPPED; OPEN: OPEN; RUN: RUN or
  idle flag), otherwise the last state reached (so a denied stop keeps reporting RUN);
  ``denied`` = any clock of d has the deny flag; ``idle`` = request RUN and every clock of d
  STOPPED with the idle flag. A domain with no clock answers the request in the next cycle and
  reports neither denied nor idle. The reductions (up to 64 clocks) fit one aon_clk cycle and
  end in the response register.

Clock generator (per clock)
---------------------------

Configuration sequencer (aon_clk), ``cfg_ready`` = state IDLE (a flop):

- IDLE: on ``cfg_valid``: capture source (mapped into range) and ratio. A ratio increase with a
  source change goes DIV_REQ first; a source change goes SW_START (after the ratio for a
  decrease); a ratio change alone goes DIV_REQ; no change goes DONE.
- DIV_REQ: the ratio is offered to ``arp_hs_cdc``; on its ready -> DIV_WAIT (expected completion
  toggle inverted).
- DIV_WAIT: when the synchronized completion toggle of the divider equals the expected value
  (the ratio has been applied) -> SW_START if the source still differs, else IDLE.
- SW_START: waits for ``force_rel`` low, then drives the new mux select -> SW_WAIT.
- SW_WAIT (``sw_busy``): the select is held until the synchronized mux enables are one-hot at the
  selected source -> DIV_REQ if the ratio still differs, else IDLE.
- DONE: one cycle, then IDLE.

The order (increase before a switch, decrease after) keeps the intermediate frequency below both
the old and the new one: source first gives new source / old ratio < new source / new ratio
when the ratio falls; ratio first gives old source / new ratio < old source / old ratio when it
rises.

The mux select is an aon_clk register, not a destination register of the crossing: the mux's
enable chains synchronize it into each source's own domain, and a select held in the mux output
domain could never be changed once that output has stopped (a PLL that stopped before the
fallback request). The ratio crosses through ``arp_hs_cdc`` into the mux output domain. Because
``arp_hs_cdc`` acknowledges when its destination register is loaded, not when the ratio is in
use, completion returns separately: the divider flips a toggle flop at each applied ratio, and
the sequencer compares its ``arp_sync2`` image with the value it expects.

Divider (mux output clock)
--------------------------

Ratio N = ``div_m1`` + 1. N > 1: high phase H = floor(N/2), low phase L = ceil(N/2) source
cycles (even N: 50 %; odd N: (N-1)/2 high, (N+1)/2 low). Registers: divided level ``div_q``,
3-bit phase counter (cycles left minus one), registered compares ``cnt == 0`` and ``cnt == 1``,
H-1 and L-1 of the ratio in use (and ``L-1 == 0``), bypass flag ``byp_q``, completion toggle.
N = 1: ``div_q`` stays low and the mux output passes through an integrated clock gate enabled by
``byp_q``. Output = bypass gate output OR ``div_q``; at any time one of the two is low.

Ratio-change rule: a pending ratio is taken only at an output period boundary.

- Divided -> divided: at the rising edge that ends a low phase (boundary); the new period starts
  high with the new H.
- Bypass -> divided: at any edge E_a (every bypass edge is a boundary); ``byp_q`` falls at E_a,
  so the gate passes the high phase starting at E_a and blanks from the falling edge on; the
  counter is set so that the next edge E_b is a divided boundary and ``div_q`` rises there.
- Divided -> bypass: decided at the edge that starts the last low cycle of a period; ``byp_q``
  rises there, the gate's latch opens in that cycle's low half, and the first bypass pulse starts
  at the boundary edge.

Proof of no runt pulse. Every output phase is one of: a divided phase of the old or the new
setting (the counter always runs a whole phase: a new ratio changes the phase lengths only when
a new period starts); the last bypass period before leaving bypass (its high half passes the gate
whole because the gate's latch holds the enable through the high phase, its low half lasts until
E_b, one source cycle after E_a: a whole bypass low phase); the last divided low phase before
bypass (whole L cycles, as ``div_q`` stays low and the gate output is low until the boundary);
a bypass phase. The OR never combines two active inputs: ``div_q`` is low whenever the gate
enable is high (checked by an assertion) and changes only at rising edges, while the gate output
changes only with the source. So every phase is a whole phase of the old or the new setting and
none is shorter than the shorter phase of the two. A source switch does not shorten a phase
either: the mux output has no pulse shorter than a phase of either source, and the divider counts
its cycles.

Crossings
---------

==============================  ========================  =======================================
Signal                          From -> to                Cell
==============================  ========================  =======================================
QACCEPTn, QDENY, QACTIVE        pin -> aon                ``arp_sync2`` (channel)
QACCEPTn                        pin -> divider output     ``arp_sync2`` (generator)
gate_arm                        aon -> divider output     ``arp_sync2``
mux select                      aon -> each source        ``arp_clk_mux`` enable chains
ratio                           aon -> mux output         ``arp_hs_cdc``
ratio applied (toggle)          mux output -> aon         ``arp_sync2``
mux source enables              each source -> aon        ``arp_sync2`` (switch done)
gate enable (``gate_open``)     divider output -> aon     ``arp_sync2``
``force_rel``                   aon -> source chains      ``arp_clk_mux`` asynchronous clear
``aon_rst_ni``                  aon -> mux output,        ``arp_rst_sync`` (two)
                                divider output
==============================  ========================  =======================================

Forced release: the mux hazards applied here
--------------------------------------------

- Both sources running: the old enable falls in the old domain's low phase, the new one rises in
  the new domain's low phase once the old one is off; the mux output has a gap, no runt. The
  select changes only when the previous switch is complete (enables one-hot at the select), so
  the source that is on is seen on by every other chain when the select changes; a decode
  glitch of the select cannot turn a third source on.
- Old source stopped low: its enable cannot fall, ``sw_busy`` stays high, after ``ACK_TIMEOUT``
  cycles ``force_rel`` clears every chain but the selected one. The mux output was low, no pulse
  is cut.
- Old source stopped high: the mux output has been high since the source stopped, at least the
  timeout; clearing the enable ends that phase, longer than any normal phase. The divider counts
  that stretched cycle as one source cycle.
- Old source restarting while ``force_rel`` is high stays cleared; ``force_rel`` falls the cycle
  after the switch completes, and the sequencer does not start another switch until it is low.
- ``ack_timeout_i`` = 0: no forced release; a switch away from a stopped source then waits until
  that source runs again.

Latency
-------

Figures from the smoke bench named below (device models answering at once), counted in aon_clk
cycles from the request change to the response seen, with the output clock at 625 MHz unless
stated.

============================================  ============================================
Path                                          Cycles
============================================  ============================================
gate enable low after the last QACCEPTn       2 to 3 output-clock edges after the pin
falls (flop count)                            edge (synchronizer) + 1 (register), at most
                                              4 with a late-resolving synchronizer: at an
                                              output clock at or above aon_clk at most 3
                                              aon_clk cycles (4 with late resolution);
                                              seen 0.8 to 0.9 (625 MHz), 2.0 to 2.1
                                              (208 MHz)
domain RUN -> STOP                            7 (625 MHz), 8 (208 MHz): QREQn 1, QACCEPTn
                                              synchronizer 2, gate closure and
                                              ``gate_open`` synchronizer, response 1
domain STOP -> OPEN                           7 (625 MHz); 16 with a 50 MHz output clock
domain OPEN -> RUN                            6
ratio change (register to in use)             8 to 11 (ratio 1 to 16 at 625 MHz source)
DVFS hook (request to acknowledge)            11 (ratio 3 -> 6); from the divider switch:
                                              toggle synchronizer 2 to 3, sequencer 1,
                                              channel 1, acknowledge 1, about 6
source switch, both running                   14 (625 MHz PLL -> 400 MHz PLL with a ratio
                                              change), 31 to 49 with the 50 MHz reference
PLL fallback with the PLL stopped             82 (``ACK_TIMEOUT`` 64 plus the switch)
============================================  ============================================

Errors
------

The clock controller reports no errors of its own. A device that never answers leaves the
channel in STOPPING or EXITING and the domain response unchanged; the switch sequencer's
acknowledge timeout turns that into a domain FAULT. A source that stops with no forced release
(``ACK_TIMEOUT`` 0) leaves ``cfg_busy`` set. A source value above NUM_PLL selects the reference
clock.

Assertions
----------

Channel: QREQn falls only with QACCEPTn high and QDENY low, rises only with QACCEPTn low or
QDENY high, rises only with the gate reported open (or on a deny); QREQn and gate_arm change
together on a stop; no QDENY with QACCEPTn low while stopping; the configuration offer holds
until taken; the source sent is in range. Controller: request and response encodings valid; DVFS
and PLL requests held until acknowledged, acknowledges rise only with the request. Generator: the
configuration offer holds, ready drops after a transfer, the select changes only at the start of
a switch, ``force_rel`` only during a switch, source in range. Divider: ready only with valid;
``div_q`` low in bypass; bypass entered and left with ``div_q`` low; the registered compares match
the counter; the counter within its phase. Known-value checks on the outputs.

What was run
------------

Verilator ``--lint-only -Wall``, slang and Yosys elaboration (``read_slang -D SYNTHESIS``, the
ASAP7 sequential Liberty read with ``read_liberty -lib``, ``hierarchy``, ``proc``,
``check -assert``) on each module and on the controller with the Phone and Bring-up parameters
and topology tables; Verible format check. A designer's smoke simulation of the controller with
three generators (domain requests, deny, idle auto-gating, ratio changes over every pair of
ratios 1 to 16 with a phase-width check, source switches, the DVFS hook and a PLL fallback with
the PLL stopped). It is not a test of the specification; the unit testbench with its pulse-width
monitor and the top-level latency measurements are separate.
