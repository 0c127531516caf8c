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
``arp_clk_gen``        aon_clk, each source, mux        configuration sequencer (aon), source
                       output, divider output           activity detectors, source mux, divider,
                                                        output gate, crossings
``arp_clk_div``        mux output                       integer divider 1 to 16
=====================  ===============================  =========================================

File list order: ``rtl/clk/arp_clk_chan.sv``, ``rtl/clk/arp_clk_ctrl.sv``,
``rtl/clk/arp_clk_div.sv``, ``rtl/clk/arp_clk_gen.sv``.

Clock of every flop
-------------------

+--------------------------------------------+-----------------------------------------------------+
| Flops                                      | Clock                                               |
+============================================+=====================================================+
| everything in ``arp_clk_ctrl`` and         | aon_clk (reset ``aon_rst_ni``)                      |
| ``arp_clk_chan``; the generator's          |                                                     |
| configuration sequencer, mux select,       |                                                     |
| ratio in use, hold flag, registered        |                                                     |
| forced release ``frc_q``, power-on         |                                                     |
| marker ``pre_q``, completion-toggle and    |                                                     |
| enable synchronizers, ``gate_open``        |                                                     |
| synchronizer; source side of the ratio     |                                                     |
| crossing; the activity detectors' window   |                                                     |
| counter, pings, echo synchronizers and     |                                                     |
| activity and stopped flags                 |                                                     |
+--------------------------------------------+-----------------------------------------------------+
| activity detector echo synchronizer of     | that source's own clock (reset ``aon_rst_ni``)      |
| each source                                |                                                     |
+--------------------------------------------+-----------------------------------------------------+
| mux enable chains (inside ``arp_clk_mux``) | each source's own clock (reset ``aon_rst_ni``, plus |
|                                            | ``frc_q``)                                          |
+--------------------------------------------+-----------------------------------------------------+
| divider power-on group (``arp_clk_div``:   | mux output, rising edge (reset ``aon_rst_ni``       |
| bypass flag, settling shift, marker        | released by an ``arp_rst_sync`` on the mux output)  |
| synchronizer, completion toggle);          |                                                     |
| destination side of the ratio crossing;    |                                                     |
| gate-arm and QACCEPTn synchronizers, the   |                                                     |
| registered gate enable                     |                                                     |
+--------------------------------------------+-----------------------------------------------------+
| divider phase state (``arp_clk_div``:      | mux output, rising edge (reset ``aon_rst_ni`` or    |
| phase counter, registered compares,        | ``frc_q``, the divider hold, released by a          |
| divided level, phase lengths, run marker)  | second ``arp_rst_sync`` on the mux output)          |
+--------------------------------------------+-----------------------------------------------------+

The gate enable logic is on the mux output, the source clock in use, so QACCEPTn is
synchronized in source cycles and not in divided output periods (a divided clock would put two
to three output periods between the pin and the gate). The integrated clock gate captures its
enable while its own clock (the divider output) is low, so the registered enable is loaded only
at a mux output edge after which the divider output is low: the divider gives its next divided
level (``out_low_o``, the divided level after this edge is low), and the register holds at the
edges that start or continue a divided high phase. In a divided setting the enable therefore
never changes at an edge where the divider output rises (a same-edge race into the gate's
latch, the divided level being itself a flop of the mux output), and it has at least one source
cycle to reach the latch before the next rising edge. At ratio 1 the divider output is the mux
output through the divider's bypass gate: every edge qualifies, and the register and the gate's
latch form the usual flop-to-clock-gate path of one clock (the latch closes at the rising edge,
the new enable is taken in the following low phase). Latency: QACCEPTn falls at the pin, the
synchronizer shows it at the second (third, with late resolution) source edge, the register
takes it at the next qualifying edge; every output rising edge after the register has changed is
blocked, and no output rising edge lies between the synchronizer's output and the next
qualifying edge unless it is the one at which the register loads. So the last rising edge that
passes is at most the third (fourth) source edge after the pin.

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
to in use. Forced release: a counter of consecutive ``sw_busy`` cycles; ``force_rel`` (a flop, a
timeout only: the generator acts on it only for a source it sees stopped)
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
- PLL hook p: the acknowledge rises one cycle after every clock configured on p, and every clock
  whose channel reports p in use (``sts.src``) or offers or has in flight a change to p
  (``cfg_busy`` with the offered source p), is settled on its target (the reference clock, or
  the clock's new register source); it falls one cycle after every clock configured on p is
  settled back on p. An assertion checks that the acknowledge never rises while a channel reports
  p in use or in flight. (Before, only the clocks whose CLK_CFG selected p counted, so a clock
  moved off p by software while its generator still used p did not hold the acknowledge back.)
- Domain response (registered, per power domain with static clock masks from ``CLK_PD``): state
  = the request once every clock of d has reached it (STOP: STOPPED; OPEN: OPEN; RUN: RUN or
  idle flag), otherwise the last state reached (so a denied stop keeps reporting RUN);
  ``denied`` = any clock of d has the deny flag; ``idle`` = request RUN and every clock of d
  STOPPED with the idle flag. A domain with no clock answers the request in the next cycle and
  reports neither denied nor idle. The reductions (up to 64 clocks) fit one aon_clk cycle and
  end in the response register.

Clock generator (per clock)
---------------------------

Source activity detectors (aon_clk and each source). Per source i: a ping flop ``ping_q[i]``
(aon), an ``arp_sync2`` in source i's clock that takes it (the echo), an ``arp_sync2`` in
aon_clk that brings the echo back, an activity flag and a stopped flag ``stp_q[i]``. When the
synchronized echo equals the ping, the echo has returned: the ping is inverted at that edge
(the next round trip) and the activity flag is set. A free-running 6-bit aon counter ends a
window every 64 cycles; at the end of a window ``stp_q[i]`` takes "no echo returned in this
window" and the activity flag restarts. Round trip: the ping is taken by the second (third,
late resolution) source edge after it changes and comes back within 3 aon_clk cycles, at most 3
source cycles plus 3 aon_clk cycles; for the slowest source the specification allows (12.5 MHz,
16 aon_clk cycles) 51 cycles, so every window of 64 consecutive cycles has a return and a
running source is never seen stopped. A stopped source: its last echo returns within 4 cycles of
its last edge, the window in which it returned ends within 64 cycles more, and the next, empty
window sets ``stp_q`` within 136 cycles of the last edge. A restarted source clears ``stp_q`` at
the end of the first window with a return. A level handshake, not a sampled toggle: a source
faster than aon_clk cannot alias into a steady sample. The echo synchronizer is reset by
``aon_rst_ni`` (asynchronous assertion; its input is the ping, whose reset value is its own).

The release acted on. ``force_rel`` from the channel says only that a wait has lasted
``ack_timeout_i`` cycles; the sequencer acts on ``rel`` = ``force_rel`` AND the source the wait
depends on seen stopped: in DIV_REQ and DIV_WAIT the selected source ``sel_q`` (the old source
before a switch, the source in use otherwise); in SW_WAIT every source other than ``sel_q``
whose enable is seen on (the old source, whose enable has not fallen), or ``sel_q`` (the new
source) when no other enable is seen on. ``frc_q`` takes ``rel``, and once high stays high while
``force_rel`` does (the state, and with it the source ``rel`` looks at, changes under the
applied release: after the old enable is cleared the new source runs with the divider held).
A wait on a running source therefore never sees ``rel``, whatever ``ack_timeout_i`` is, and
ends by itself; ``force_rel`` stays high until the state changes (a restart, below). Below,
"forced" and "the release" mean ``rel``.

Configuration sequencer (aon_clk), ``cfg_ready`` = state IDLE (a flop):

- IDLE: on ``cfg_valid``: capture source (mapped into range) and ratio. A ratio increase with a
  source change goes DIV_REQ first; a source change goes SW_START (after the ratio for a
  decrease); a ratio change alone goes DIV_REQ; no change goes DONE.
- DIV_REQ (``sw_busy`` while the crossing is not ready): the ratio is offered to ``arp_hs_cdc``;
  on its ready -> DIV_WAIT (expected completion toggle inverted). ``rel`` (the crossing has
  not returned to ready for a timeout and the source in use is seen stopped: a transfer before it
  is stuck on it) -> SW_PARK.
- DIV_WAIT (``sw_busy``): when the synchronized completion toggle
  of the divider equals the expected value (the ratio has been applied) -> SW_START if the
  source still differs, else DIV_REQ if the divider was held since the transfer (hold flag),
  else IDLE. With a switch still to do and ``rel`` high (the old source is seen stopped, so
  the ratio cannot be applied on it) the transfer stays in the crossing and the switch starts
  at once, in one of two orders chosen by the old source's synchronized enable:

  - enable seen on (a source that ran and stopped): the new select is driven at that edge ->
    SW_WAIT, ``sw_busy`` stays high, so ``force_rel`` stays high and ``frc_q`` rises one edge after
    the select (``rel`` then looks at the old source, whose enable is still on); it clears the old
    enable, which was keeping the new source off. One timeout in all.
  - enable seen off (the old source never ran since power-on reset, so nothing keeps the new
    source off): ``frc_q`` rises first, with the mux output stopped (hold and power-on marker)
    -> SW_START. Had the select gone first, the new source could start within two of its edges,
    before ``frc_q`` and the hold arrive.

  With no switch to do (a ratio change alone, or a transfer left in flight by a completed
  switch) and ``rel`` high with ``frc_q`` low, the ratio was not applied for a timeout and the
  source in use is seen stopped -> SW_PARK (the registered release then holds the divider, with the
  mux output stopped).
- SW_START: waits for ``force_rel`` and ``frc_q`` low, then drives the new mux select ->
  SW_WAIT.
- SW_WAIT (``sw_busy``): the select is held until the synchronized mux enables are one-hot at the
  selected source -> DIV_WAIT if a transfer is still in flight, else DIV_REQ if the ratio still
  differs or the hold flag is set, else IDLE. If ``rel`` arrives with ``frc_q`` low while no enable
  is seen on (the new source seen stopped before its enable rose: a PLL that lost lock during the
  switch, after the old enable fell normally or after an old source that never ran) -> SW_PARK. If
  ``rel`` finds the old enable still on (the old source seen stopped), ``frc_q`` clears it; once
  every enable has been seen off with ``frc_q`` high for 32 cycles (a running new source of 50 MHz
  or faster turns its enable on within that: three of its edges and the synchronizers, so such a
  switch keeps one timeout in all; a slower one may take the restart), ``sw_busy`` drops (restart,
  below), the release falls, and the new source has a whole timeout of its own: then it either turns
  on (the switch completes) or the next ``rel`` finds every enable off, the new source seen stopped
  and ``frc_q`` low -> SW_PARK. So a switch from a stopped source onto a stopped source takes two
  timeouts.
- SW_PARK (``cfg_ready`` high, ``sw_busy`` low): the change is given up with the select kept on the
  stopped source. A configuration offered now is taken as in IDLE, with the hold flag set (the
  divider was held), so the ratio is always sent again and, the ratio in use being taken as 16, a
  source change goes first (the PLL manager's fallback to the reference clock completes this
  way); a configuration for the same source goes DIV_REQ, where a transfer still stuck in the
  crossing is one more bounded wait. If the stopped source runs again with no new configuration,
  the change resumes as from SW_WAIT once every event it waits for has come: the selected
  enable on, the completion toggle at its expected value (a transfer in flight applied) and the
  crossing ready. Each needs edges of the selected source, and SW_PARK is entered only with one
  of them missing (assertion), so the resume never comes from a source that is still stopped.
  An offer has priority over that resume, so an offer made while ``cfg_ready`` is high is always
  taken.
- DONE: one cycle, then IDLE.

``sw_busy`` (a flop): high in SW_WAIT, DIV_WAIT and DIV_REQ with the crossing not ready, the states
that only edges of a source can end, so the channel's forced release bounds each of them. Waits that
follow one another with no restart count as one (the channel's count runs on). A timeout shorter
than a change with its sources running only raises ``force_rel`` early: no ``rel`` comes while the
awaited source runs, so the change completes at its own pace, and the first state change restarts
the count. ``sw_busy`` is low for one cycle (a restart of the channel's count) when the state
changes with ``force_rel`` high, except at the forced switch of a ratio increase (DIV_WAIT ->
SW_WAIT, which needs the release kept applied), and in SW_WAIT once ``frc_q`` has been high with
every enable seen off for 32 cycles, until ``frc_q`` falls. A restart lets a release left high by
the previous wait fall, so its hold does not keep the divider from applying the ratio of the next
wait.

Bounded progress. With a non-zero ``ack_timeout_i`` T, and every source stopped or running at
12.5 MHz or faster: SW_START ends once ``force_rel`` and ``frc_q`` are low (at most three
cycles, as ``sw_busy`` is low there); DONE takes one cycle; each run of wait states either ends
by itself (on running sources within 1024 cycles: a ratio applied at the next boundary, at most
17 source cycles after the crossing's 3, or the 8-cycle held low phase and a ratio-16 period
after a hold, and the synchronizers back; a switch within six source cycles of the two sources)
or, max(T, 136) cycles after its (re)start or after its source stopped, sees ``rel`` and leaves
(DIV_REQ and DIV_WAIT: parked or the switch forced, checked by an assertion; SW_WAIT: switch
forced and restarted once, then parked or done), so no run lasts more than about 2 max(T, 1024).
A
change passes at most seven waits (ratio offer and application before a switch, the switch, a
transfer left in flight, the ratio sent again and applied) and no state is entered twice in one
change except through SW_PARK, which is ready. So ``cfg_ready`` returns within 8 max(T, 1024) +
64 aon_clk cycles of a change being taken (a loose bound: the forced cases above take one to
three max(T, 136)); the channel checks it by an assertion. Every case of a stopped
source (old, new, or the one in use; stopped before, during or after the switch; the old one
never run since power-on reset) therefore completes or is given up.

Registered forced release. The generator registers ``rel`` into ``frc_q``, which is what
clears the mux chains and holds the divider. ``frc_q`` follows ``rel`` one edge later (and then
``force_rel``, above),
except at an edge that drives a new select, where it stays low: the select never changes while
``frc_q`` is high or at the edge where it changes (the chains' resets combine ``frc_q`` with the
select's decode, which must not move under an applied release).

Forced switch and the divider hold. ``frc_q`` also holds the divider: it drives, together
with ``aon_rst_ni``, the asynchronous reset of a second ``arp_rst_sync`` on the mux output, whose
output resets the divider's phase state to ratio 16 at the start of a low phase. Without it a
ratio increase left in the crossing by a forced switch would be applied only on the new source,
after some periods at the old ratio on the new source, which may be shorter than every phase of
both settings (a ratio 1 setting on a slow source followed by a ratio 11 setting on a faster one,
for example). A ratio-16 phase on the new source is at least as long as every phase of the new
setting, so the phases on the new source before the ratio applies are not runts. The hold acts
at the aon edge where ``frc_q`` rises, the edge that also clears the old source's enable
chain: the mux output is stopped then (the old source has stopped, and the new source's enable
rises only after the old one is off and two to three of its own edges), so the asynchronous
reset changes nothing at a clock edge. The hold ends two mux output edges after ``frc_q``
falls, two cycles after the switch is done. The completion toggle is outside the hold, so
``tgl_exp_q`` stays in step.

Bookkeeping: while ``frc_q`` is high the ratio in use (``div_cur_q``) becomes 16. The hold flag
is set at the edge where ``frc_q`` rises and cleared by a transfer taken by the crossing after
that edge (a held divider takes no ratio, so such a transfer is applied after the hold; a
transfer taken before the hold may have been applied before it). A completion seen with the
flag set is not taken as the ratio in use, as that ratio may have been applied before the hold:
the target is sent again, and ``cfg_ready`` returns only after a transfer sent after the hold
has been applied. The ratio is re-applied after every forced switch, also when the target ratio
is unchanged; this costs one ratio transfer plus up to 16 new-source cycles in a path that has
already waited for the timeout, and keeps one rule for every forced switch.

The hold is driven by the one flop ``frc_q``, not by an AND with a sequencer state flop that
would limit it to a pending ratio increase: such an AND into an asynchronous reset is glitch-free
only if its inputs never change in opposite directions at one edge, which a write of
``ack_timeout_i`` to 0 during a forced switch (``force_rel`` falls) could break.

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
H-1 and L-1 of the ratio in use (and ``L-1 == 0``), bypass flag ``byp_q``, completion toggle,
``run_q`` (an edge since the phase state's reset), a 3-bit settling shift ``set_q`` (edges since
the power-on group's reset) and an ``arp_sync2`` of the generator's power-on marker. N = 1:
``div_q`` stays low and the mux output passes
through an integrated clock gate enabled by the bypass in force. Output = bypass gate output OR
``div_q``; at any time one of the two is low.

Two reset groups. The phase state (``div_q``, counter, compares, phase lengths, ``run_q``) is
reset by ``hold_ni``, power-on reset or the divider hold, to ratio 16 at the start of a low
phase (8 cycles left, none of the change points reached, so no ratio is taken while held). The
bypass flag, the settling shift, the marker synchronizer and the toggle are reset by power-on
reset only: after power-on the divider is in bypass (ratio 1, the ratio the aon side and the
controller assume); the phase state values are not used in bypass. The bypass in force is
``byp_q AND set_q[2] AND run_q``: a hold clears ``run_q``, so the bypass ends at once (with the
mux output stopped), and ``byp_q`` clears at the next edge. The gate's enable is this AND of
flops of the mux output: it settles within the high half after a rising edge, while the gate's
latch is closed, and its one asynchronous change (``run_q`` cleared by a hold) happens with the
mux output stopped.

Power-on settling. After the power-on group leaves reset the bypass waits three edges E1 to E3
(``set_q`` fills with ones), with the output low: the phase state, released at the same time or
one edge later by its own synchronizer, runs its ratio-16 low phase meanwhile and reaches no
change point, and ``byp_q`` keeps its power-on value. At E3 the bypass is kept, or dropped if the
synchronized marker is set. The marker (``pre_q``, aon, reset by power-on only) is set one aon
edge after ``frc_q`` first rises, that is after a forced release. It matters only for a forced
switch away from a source that has not run since power-on reset: the divider's power-on group
is still in reset when the new source brings the first edges (its synchronizer on the mux output
never saw an edge), the marker was set before the new select was driven, the synchronizer
samples it at E1 and shows it at E2, and at E3 ``byp_q`` clears. The divider then starts on the
new source from the hold state, exactly as after any forced switch, instead of at ratio 1. In
every other case the power-on group has settled long before any forced release, and a later
release acts through the hold only. The three edges cost nothing visible: after power-on reset
the output gate is closed, and the gate enable logic needs a few mux output edges and a low
divider output to open it.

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
none is shorter than the shorter phase of the two.

A source switch: the mux output has no pulse shorter than a phase of either source, and the
divider counts its cycles, so the phase in flight at the switch is at least a whole phase (it
spans the gap, or the stopped time of a stopped source). After it, with both sources running,
the divider runs at the ratio in use on the new source: the new ratio (an increase is applied
before the switch), or for a decrease the old, larger ratio, whose phases on the new source are
at least those of the new setting (H and L do not fall as N grows; ratio 1 phases are half a
source period). After a forced switch the divider starts on the new source from the hold state:
the held low phase lasts the stopped time plus 8 new-source cycles, then ratio-16 periods run
until the re-sent ratio is applied at a boundary; ratio-16 phases on the new source are at least
every phase of the new setting. The hold's assertion ends a divided high phase (or the bypass
gate output) that has lasted at least the stopped time, longer than any phase.

Power-on corner (a forced switch away from a source that has not run since power-on reset):
the divider's first edges come from the new source and it starts from the hold state (settling
above), so the phases before the re-sent ratio applies are the held low phase and ratio-16
periods on the new source, at least every phase of the new setting, as after any forced switch.

Crossings
---------

=====================================  ======================  =====================================
Signal                                 From -> to              Cell
=====================================  ======================  =====================================
QACCEPTn, QDENY, QACTIVE               pin -> aon              ``arp_sync2`` (channel)
QACCEPTn                               pin -> mux output       ``arp_sync2`` (generator)
gate_arm                               aon -> mux output       ``arp_sync2``
mux select                             aon -> each source      ``arp_clk_mux`` enable chains
ratio                                  aon -> mux output       ``arp_hs_cdc``
ratio applied (toggle)                 mux output -> aon       ``arp_sync2``
mux source enables                     each source -> aon      ``arp_sync2`` (switch done)
gate enable (``gate_open``)            mux output -> aon       ``arp_sync2``
activity ping                          aon -> each source      ``arp_sync2`` (one per source)
activity echo                          each source -> aon      ``arp_sync2`` (one per source)
``frc_q``                              aon -> source chains    ``arp_clk_mux`` asynchronous clear
``frc_q`` (divider hold)               aon -> mux output       ``arp_rst_sync`` (asynchronous reset
                                                               ``aon_rst_ni`` AND NOT ``frc_q``)
``pre_q`` (power-on marker)            aon -> mux output       ``arp_sync2`` (in ``arp_clk_div``)
``droop_i``, throttle enable and hold  pin, aon -> mux output  ``arp_sync2`` (one flop pair per
                                                               level; :doc:`units_droop`)
``aon_rst_ni``                         aon -> mux output       ``arp_rst_sync`` (two: power-on and
                                                               hold)
=====================================  ======================  =====================================

Forced release: the mux hazards applied here
--------------------------------------------

- Both sources running: the old enable falls in the old domain's low phase, the new one rises in
  the new domain's low phase once the old one is off; the mux output has a gap, no runt. The
  select changes only when the previous switch is complete (enables one-hot at the select), so
  the source that is on is seen on by every other chain when the select changes; a decode
  glitch of the select cannot turn a third source on.
- Old source stopped low: its enable cannot fall, ``sw_busy`` stays high, after ``ACK_TIMEOUT``
  cycles and once the old source is seen stopped ``frc_q`` clears every chain but the selected
  one. The mux output was low, no pulse is cut.
- Old source stopped high: the mux output has been high since the source stopped, at least the 64
  cycles of the stopped decision; clearing the enable ends that phase, longer than any normal phase.
  The divider counts that stretched cycle as one source cycle.
- Forced release during a ratio increase (DIV_WAIT, old source still selected), old enable on:
  the new select is driven first and ``frc_q`` follows one edge later, so the same release
  clears the old enable. Between the two edges the new source is kept off by the old enable
  (its chain requests only with every other enable off), so the mux output is stopped when
  ``frc_q`` rises. The select changes with ``frc_q`` low (assertion), so no chain reset sees
  the decode move.
- Same, old enable off (a source that never ran since power-on reset): nothing would keep the
  new source off, so ``frc_q`` rises first, with the old source still selected and the mux
  output stopped, and the select follows in SW_START once ``force_rel`` and ``frc_q`` are low.
  The hold's synchronizer sees no mux edge in between and keeps the divider held until the new
  source runs; the new source's chain turns on with nothing else on, as in a normal switch.
- Divider hold: asserted at the same edge as the forced clear, with the mux output stopped, and
  released synchronously in the mux output clock once ``frc_q`` falls. An old source that
  restarts between the forced release and the switch releases the hold on its own edges; the
  divider then runs at ratio 16 on it, whose phases are at least those of the old setting, and
  the ratio is sent again after the switch.
- The hold, like the forced clear, relies on ``rel`` rising only while the mux output is
  stopped: ``rel`` needs the source that drives the mux output (or, in a switch, the old source
  whose enable keeps the new one off) seen stopped, so no value of ``ack_timeout_i`` lets a
  release reach a running source of 12.5 MHz or faster. A ``force_rel`` that rises early (a
  timeout shorter than the change) is not acted on and falls at the next state change. The one
  race left: a source seen stopped that restarts in the few aon_clk cycles between its last
  unseen edges and the release (the detector needs up to 4 cycles to see an echo): the release
  then acts on a phase that has lasted at least the 64 stopped cycles, and may cut the first
  pulse after the restart. A source that stops for 64 cycles or more and restarts is outside
  what a stopped-source decision can tell apart.
- Old source restarting while ``frc_q`` is high stays cleared; ``force_rel`` falls the cycle
  after the switch completes (or after the restart once every enable is seen off), ``frc_q`` one
  cycle later, and the sequencer does not start another switch until both are low. An old source
  restarting after ``frc_q`` fell is not selected and another enable may be on or about to turn
  on, so its chain stays off (it requests only when selected).
- Ratio wait given up (SW_PARK from DIV_WAIT or DIV_REQ): the forced release comes only after a
  timeout without the ratio applied or the crossing ready and with the source in use seen
  stopped, so the mux output has stopped with it. The registered release clears every other
  chain (already off, the switch being complete) and holds the divider: its asynchronous reset
  acts with the mux output stopped, ending a high phase that has lasted at least the stopped
  decision, as after a forced switch. The select does not change.
- New source stopping during a switch (SW_PARK): the forced release finds every enable off and
  the new source seen stopped, so the mux output has been stopped since the old enable fell in
  its own low phase; the new source's chain has not turned on. A slow new source that still runs
  is not seen stopped: its enable turns on and the switch completes. Giving
  the switch up changes no clock: the select stays, the registered release clears the other
  chains (already off) and holds the divider, with the mux output stopped. The next select change
  comes from a configuration taken in SW_PARK, through SW_START with ``force_rel`` and ``frc_q``
  low, while the select's source is still stopped or has just turned on its enable: in both cases
  the new source's chain waits for every other enable to be off, as in a switch with both
  running. A source that restarts while parked turns on through its own chain, with nothing else
  on, and the held divider starts from the hold state. The status reports the parked
  configuration as in use until the next one completes.
- ``ack_timeout_i`` = 0: no forced release; a switch away from a stopped source, onto a source
  that stops during the switch, or a ratio change on a stopped source, then waits until that
  source runs again.

Latency
-------

Figures from the smoke bench named below (device models answering at once), counted in aon_clk
cycles from the request change to the response seen, with the output clock at 625 MHz unless
stated; the forced-switch row is from the top-level test named in it.

+----------------------------------------------+------------------------------------------------+
| Path                                         | Cycles                                         |
+==============================================+================================================+
| last ``clk_o`` rising edge after the last    | at most the third source edge after the pin    |
| QACCEPTn falls (flop count)                  | (the fourth with a late-resolving              |
|                                              | synchronizer), any ratio: at most 3 (4) aon    |
|                                              | cycles on a 200 MHz source, 1.0 (1.3) on       |
|                                              | 625 MHz; on a slower source the target of 4    |
|                                              | aon_clk cycles is missed (19.2 MHz: 31.2       |
|                                              | (41.6))                                        |
+----------------------------------------------+------------------------------------------------+
| domain RUN -> STOP                           | 7 (625 MHz), 8 (208 MHz): QREQn 1, QACCEPTn    |
|                                              | synchronizer 2, gate closure and               |
|                                              | ``gate_open`` synchronizer, response 1         |
+----------------------------------------------+------------------------------------------------+
| domain STOP -> OPEN                          | 7 (625 MHz); 16 with a 50 MHz output clock     |
+----------------------------------------------+------------------------------------------------+
| domain OPEN -> RUN                           | 6                                              |
+----------------------------------------------+------------------------------------------------+
| ratio change (register to in use)            | 8 to 11 (ratio 1 to 16 at 625 MHz source)      |
+----------------------------------------------+------------------------------------------------+
| DVFS hook (request to acknowledge)           | 11 (ratio 3 -> 6); from the divider switch:    |
|                                              | toggle synchronizer 2 to 3, sequencer 1,       |
|                                              | channel 1, acknowledge 1, about 6              |
+----------------------------------------------+------------------------------------------------+
| source switch, both running                  | 14 (625 MHz PLL -> 400 MHz PLL with a ratio    |
|                                              | change), 31 to 49 with the 50 MHz reference    |
+----------------------------------------------+------------------------------------------------+
| PLL fallback with the PLL stopped            | 82 (``ACK_TIMEOUT`` 64 plus the switch),       |
|                                              | measured before the divider hold; the hold     |
|                                              | adds a ratio change (row above; its first      |
|                                              | boundary comes 8 new-source cycles after the   |
|                                              | hold ends), not measured                       |
+----------------------------------------------+------------------------------------------------+
| switch from a stopped PLL to the reference   | one ``ACK_TIMEOUT`` plus the switch and the    |
| clock, register write to the change complete | re-sent ratio: with ``ACK_TIMEOUT`` 200, 232   |
| (top-level test ``clkrst_stop_phone``)       | to 234 at ratio 1 and 240 to 243 with a ratio  |
|                                              | increase to 3 (PLL stopped high or low, before |
|                                              | or just after the write); the ratio increase   |
|                                              | took 441 (two timeouts) before the forced      |
|                                              | release selected the new source at once        |
+----------------------------------------------+------------------------------------------------+
| power-on: first divider output edge          | 3 mux output edges later than the mux output's |
|                                              | own reset release (power-on settling); the     |
|                                              | output gate is closed then                     |
+----------------------------------------------+------------------------------------------------+

Errors
------

The clock controller reports no errors of its own. A device that never answers leaves the
channel in STOPPING or EXITING and the domain response unchanged; the switch sequencer's
acknowledge timeout turns that into a domain FAULT. A source that stops with no forced release
(``ACK_TIMEOUT`` 0) leaves ``cfg_busy`` set. A source value above NUM_PLL selects the reference
clock.

Assertions
----------

Channel: QREQn falls only with QACCEPTn high and QDENY low, rises only with QACCEPTn low or QDENY
high, rises only with the gate reported open (or on a deny); QREQn and gate_arm change together on a
stop; no QDENY with QACCEPTn low while stopping; the configuration offer holds until taken; the
source sent is in range; a change is not ready for at most 8 max(``ack_timeout_i``, 1024) + 64
cycles (non-zero timeout). Controller: request and response encodings valid; DVFS and PLL requests
held until acknowledged, acknowledges rise only with the request. Generator: the configuration offer
holds, ready drops after a transfer, the select changes only at the start of a switch and never with
``frc_q`` high now or at the previous edge, ``force_rel`` only during a wait for source edges,
``sw_busy`` high in SW_WAIT and DIV_WAIT outside a restart, ``rel`` in DIV_REQ or DIV_WAIT leaves
the state, ``frc_q`` rises only with the awaited source seen stopped, the gate enable register
changes only at an edge after which the divider output is low, SW_PARK entered only with an awaited
event missing, ``cfg_ready`` never high with the hold flag set, source in range. Divider: ready only
with valid; ``div_q`` low in bypass; bypass entered and left with ``div_q`` low; the registered
compares match the counter; the counter within its phase; no ratio taken in the hold state; no ratio
taken, no bypass and ``div_q`` low while the power-on group settles. Known-value checks on the
outputs.

What was run
------------

Verilator ``--lint-only -Wall``, slang and Yosys elaboration (``read_slang -D SYNTHESIS``, the ASAP7
sequential Liberty read with ``read_liberty -lib``, ``hierarchy``, ``proc``, ``check -assert``) on
each module and on the controller with the Phone and Bring-up parameters and topology tables;
Verible format check. A designer's smoke simulation of the controller with three generators (domain
requests, deny, idle auto-gating, ratio changes over every pair of ratios 1 to 16 with a phase-width
check, source switches, the DVFS hook and a PLL fallback with the PLL stopped), run before the
divider hold was added. It is not a test of the specification; the unit testbench with its
pulse-width monitor and the top-level latency measurements are separate. With the divider hold:
every clock generator and common-cell unit test and the top-level bring-up tests of the clock gate
and on/off sequences pass; the generator unit bench also passes on seeds 6 to 45 of each instance
and mix, run as a probe outside the test list. With the registered forced release, the switch-first
order, the power-on settling and the parked switch: every clock generator and common-cell unit test
passes except the four power-on-corner tests (``clk_gen_*_porstop_*``), which pass their phase
checks but fail the bench's gate check (it expects the gate open at the first divider pulse,
although no divider edge came since reset and the gate enable logic runs on the divider output);
with that check skipped for the first 8 pulses, as a probe outside the repository, the four pass. A
probe outside the repository added to the unit bench a switch whose new source stops right after the
change is taken, followed by a change back to the old source (four seeds, three and nine sources):
it hangs without SW_PARK (the watchdog after 4000 aon_clk cycles) and passes with it, every phase
checked.

With the bounded waits (``sw_busy`` in every wait, restarts, SW_PARK from the ratio waits, the
resume condition): the same lint checks; every clock generator unit test passes (17 of 17). A
designer's scratch bench outside the repository (one generator, three sources, the channel's
forced-release counter, timeout 64) ran nine stopped-source cases: old never ran with a ratio
increase and the new source stopping before its enable; old never ran, switch only, new stopping;
old never ran, new source running a few cycles after its enable rose and then stopping; ratio
change on a stopped source; switch from a stopped source onto a stopped one, with and without a
ratio increase; switch done and the new source stopping before the ratio decrease applies; a
parked ratio change and a parked switch whose source then restarts (both resume and apply the
ratio). Before the change five of them left ``cfg_ready`` low for good (the third, fourth, fifth,
sixth and seventh); with it every one completes or is given up (one to two timeouts each) and
the next change is taken. That bench checks progress only, not phase widths.

With the source activity detectors and the gate enable on the mux output (the design as it is
now): ``make lint`` (both configurations) passes; every clock generator unit test (23) and every
common-cell unit test (15) passes. A designer's scratch bench outside the repository (the channel
and one generator, three sources: 19.2 MHz reference, 625 MHz and 250 MHz PLLs, random start
phases) measured:

- ratio changes 8 -> 16 -> 8 ... (eight changes, each after the previous one completed) on the
  19.2 MHz reference with ``ack_timeout_i`` 0 to 90, 100, 200, 1000 and 4096, four seeds each (380
  runs): every high and low phase of ``clk_o`` 4.000 to 8.000 source periods (208.3 to 416.7 ns),
  every change complete;
- source switches between the 19.2 MHz reference and the 250 MHz PLL with ratio pairs 16/16,
  16/2, 2/16, 5/11 and 1/1, ``ack_timeout_i`` 1 to 90 (300 runs): no phase shorter than the
  shorter phase of the two settings;
- a PLL stopped, then a switch to the reference clock: complete after 119 to 333 aon_clk cycles
  (``ack_timeout_i`` 1, 21, 64, 200; written 0, 100 or 300 cycles after the stop);
- gate closes with idle auto-gating (40 per setting, QACCEPTn 0 to 3 aon_clk cycles after QREQn
  plus a random fraction): the last ``clk_o`` rising edge at most 0.96 aon_clk cycles after
  QACCEPTn fell at 625 MHz (ratios 1, 2, 3, 4, 5, 8, 11, 16), 2.40 at 250 MHz (same ratios),
  31.2 on the 19.2 MHz reference (same ratios: the limit of 4 source cycles is above the target);
  every high phase of ``clk_o`` the whole high phase of its setting.

Top-level tests on this design: on Bring-up every ``clkrst_*``, ``top_clkgate``, ``top_droop_*``,
``pdt_dvfs_*``, ``pdt_pll_*`` and ``pdt_emerg_dvfs_timeout`` test passes (26 of 27) except
``clkrst_gate_bringup``: its scoreboard reports clock 5 "gated while its Q-Channel is in RUN"
during a source switch from the 500 MHz PLL at ratio 2 to the 250 MHz reference at ratio 1 (a
15 ns gap between rising edges, the mux's switch gap, the same length as before this change,
against a run window of two periods plus one aon_clk cycle, 14.6 ns; the earlier design passed
only by the sampling phase of the check); seeds 2 to 4 pass, seed 5 fails the same way. On Phone
``top_clkgate_phone`` (gate closed 0.74 to 3.06 aon_clk cycles after QACCEPTn fell, ratio 1 on
250, 500 and 625 MHz) and ``pdt_dvfs_meas_phone`` pass. ``make elab`` passes.
