Clock frequency monitors (arp_clk_mon)
======================================

One monitor per PLL output (``pll_clk_i[p]``, Phone 8, Bring-up 2) and one for the reference
clock (``ref_clk_i``). Each counts the edges of its monitored clock over a window timed in
aon_clk, compares the count with a programmed low and high limit, and reports a fault when the
count is out of range for a programmed number of consecutive windows, or at once when the
monitored clock gives no answer in a window (a stopped clock). A fault of a PLL's monitor can,
if enabled, make the PLL manager treat it as a lock loss. Every monitor is disabled at reset.
Types are in ``arp_pkg``, addresses in ``arp_reg_pkg``; the register range is 14 (CLKMON,
``CLKMON_BASE`` 0x5800). The shared definitions (range, interrupt source 24, the signals to and
from the PLL manager) are in :doc:`units_after_2_0`.

Modules (``rtl/clkmon/``): ``arp_clk_mon`` (one monitor: the aon_clk window timer and judgement,
the counter in the monitored clock, the two crossings), ``arp_clkmon_regs`` (the range's register
file). ``arp_pmu_top`` instantiates ``NUM_PLL + 1`` monitors: monitor p (p < NUM_PLL) on
``pll_clk_i[p]``, and the reference clock's monitor on ``ref_clk_i``.

Measurement
-----------

Each monitor has two clock domains: aon_clk (window timer, judgement, status) and its monitored
clock (a counter). Two ``arp_hs_cdc`` cells carry the window's start from aon_clk to the
monitored clock (the sample request, 2 bits: a tag) and the count back (22 bits: the tag and a
20-bit count). The monitored domain's flops are reset by the block's aon reset through an
``arp_rst_sync`` in the monitored clock (asynchronous assertion, release two monitored edges after
the aon reset is released; a stopped clock keeps its domain in reset, which is harmless: it
answers nothing either way).

- The sample request. At the first cycle of each window (below) the aon side offers a sample
  request with a new tag (the previous tag plus one, modulo 4) to the request crossing. It is sent
  only if the crossing is ready in that cycle (the previous request has been taken by the
  monitored domain and its handshake has completed); otherwise no request is sent for that window
  and the tag is not advanced.
- The counter. In the monitored domain a 20-bit counter counts rising edges of the monitored
  clock. When a sample request is presented there and the answer crossing is ready (a monitored
  edge called the capture edge), the counter's value and the request's tag are loaded into the
  answer crossing and the counter restarts at 1. So the count carried by an answer is the number
  of rising edges of the monitored clock after the previous capture edge up to and including this
  one, that is the number of monitored periods between the two capture edges. The counter holds at
  2^19 (0x80000) once it reaches it (it stops at its most significant bit), so a count is at most
  0x80000 and a clock too fast for the window never wraps into range.
- The answer. The aon side always takes an answer in the cycle it arrives (``dst_valid`` of the
  answer crossing). An answer is the current window's answer if it arrives in a cycle of the
  window other than its first, a request was sent at the window's start, and its tag equals that
  request's tag. Any other answer (the late answer of a request of an earlier window, for instance
  one that a stopped clock delivers when it restarts) is discarded.

The capture edge is the fourth or fifth rising edge of the monitored clock after the request
crossing's request rises (at the aon_clk edge that ends the window's first cycle): two or three
edges of its synchronizer, one of its load, one of the capture. So the count of window k covers the
monitored clock between the capture edges of windows k - 1 and k: W aon_clk cycles, shifted by
that latency. For a monitored clock of constant period T_mon, aon_clk period T_aon, and windows
k - 1 and k both answered with W at or above the minimum below, the count N of window k satisfies

    floor(x) - 1 <= N <= ceil(x) + 1,  x = W x T_aon / T_mon

(the edges in W aon_clk periods, plus or minus one edge of synchronizer resolution at each of the
two captures). A reference model predicts x from the clocks it drives and accepts that range.

Minimum window: every handshake of a window (request, capture, answer, and the return of both
crossings to ready) completes inside the window when W >= 16 + 12 x ceil(T_mon / T_aon), where
T_mon is the longest period the clock has while running correctly (for a monitored clock at or
above 200 MHz: 28; for a 19.2 MHz reference clock: 16 + 12 x 11 = 148). Software sets W at or
above it; a window below it for the clock it monitors gives no-answer faults (the answer arrives
after the window) or captures delayed by the answer crossing (counts outside the bound above),
never a hang. The hardware takes a CM_WIN value below 32 as 32.

Windows and judgement (aon_clk, cycle by cycle)
-----------------------------------------------

Per monitor, with EN = CM_CTRL[0] and W_eff = max(CM_WIN[15:0], 32):

- Enable. CM_CTRL written with EN = 1 in execute cycle w (the register reads 1 from w + 1): while
  EN was 0 the window counter is zero, so cycle w + 1 is S_0, the first cycle of window 0. A
  CM_CTRL write that leaves EN at 1 does not restart the windows.
- Window counter ``win_cnt``: zero in the first cycle of a window, plus one each cycle. The last
  cycle of a window is the first cycle c in which win_cnt(c) >= W_eff(c) - 1 (W_eff of that cycle:
  a CM_WIN write takes effect in the window in progress, and a value below the count reached ends
  the window at once); S_{k+1} = c + 1. So with CM_WIN unchanged window k is the cycles S_k to
  S_k + W_eff - 1.
- In S_k: the sample request of window k is offered (sent if the request crossing is ready), and,
  for k >= 1, window k - 1 is decided (next item) from the state registered up to the end of
  S_k - 1, the last cycle of window k - 1. The decision's results (status, events, the run count,
  the fault pulse) are flops loaded at the end of S_k.
- Disable. CM_CTRL written with EN = 0 in execute cycle w: from w + 1 no window runs, the window
  in progress is abandoned with no decision, the run count and the window state are cleared; the
  status register keeps its last value. A request or answer still in a crossing completes later and
  its answer is discarded (its tag is no current window's).

Decision of window k (in cycle S_{k+1}), with

- J(k): the monitor's ``judged`` input was high in every cycle of window k (for the reference
  clock's monitor the input is tied high; for PLL p it is the PLL manager's ``judged[p]``, high
  only while PLL p is LOCKED). J(-1) = 0: the window before an enable does not exist; and
  J(0) = 0: window 0 after an enable is never taken as judged, because the monitored domain's
  clock is ungated only once EN has crossed into it (two or three monitored edges), so window 0's
  capture comes late and window 1's count is short.
- A(k): window k had its answer (above), with count N(k). A(-1) = 0.

in this order:

1. Not judged: J(k - 1) = 0 or J(k) = 0. No fault; the run count is cleared. (A PLL that is off,
   powering up or relocking is not judged, nor is the first window after it is LOCKED again: a
   request the monitor sent while the PLL's clock was stopped may still hold the request crossing
   for a few monitored cycles after the clock starts. Windows 0 and 1 after an enable are never
   judged, by J(-1) = J(0) = 0.)
2. No answer: J(k - 1) = J(k) = 1 and A(k) = 0. A no-edge fault at once, whatever the run count
   and the limits: the monitored clock did not complete one handshake in the window, so it is
   stopped (or far too slow for the window). The run count is cleared. This is the first judged
   window with no edge: a clock that stops during window k - 1 or k gives this fault at the
   decision of window k at the latest, so within two windows of stopping (a clock stopped at the
   enable: at the decision of window 2); a stopped clock gives it again every window (each window
   offers no request, or one that is not answered, since the request crossing is still busy).
3. Not valid: J(k - 1) = J(k) = 1, A(k) = 1 and A(k - 1) = 0 or A(k - 2) = 0 (the first two
   windows answered after a no-answer window, or after window 0 or 1 had no answer). The count
   is reported but not compared; the run count is cleared. A window with no answer (a stopped
   clock, or an answer that came late with an earlier window's tag and was discarded) may leave
   the answer crossing busy into the next window, whose capture then comes late, so the count of
   the window after that may be short: two answered windows are needed before a count covers two
   captures made on time.
4. Judged: J(k - 1), J(k), A(k - 2), A(k - 1) and A(k). Out of range if N(k) < LOW or N(k) > HIGH
   (CM_LOW, CM_HIGH; both limits inclusive in range). Out of range: the run count plus one; if that
   reaches RUN_eff = max(CM_CTRL.RUN, 1), a range fault and the run count is cleared, else it is the
   new run count. In range: the run count is cleared.

After a fault the monitor goes on: the next windows are decided the same way, so a condition that
persists faults again (every window for a stopped clock, every RUN_eff windows for a count out of
range), unless the PLL manager's relock (below) stops judging it.

Recovery when a stopped clock restarts: the monitored domain's reset is released two edges after the
clock starts (if it was held), the pending sample request is captured and answered, and that answer,
whose tag belongs to an earlier window, is discarded. The request crossing is then ready, the next
two windows' requests are sent and answered (rule 3: reported, not compared), and the window after
them is judged normally (rule 4). No state needs to be cleared by software, and no handshake is left half
done.

Registers (range 14, 0x5800)
----------------------------

Monitor m's block of six words: PLL p's monitor at offset 0x20 x p (p < NUM_PLL), the reference
clock's monitor at offset 0x100. Blocks of PLLs at or above NUM_PLL, every other offset of the
range, and every offset of a block not listed below are UNMAPPED (PSLVERR). Offsets inside a
block:

=======  ==========  =====  ===========  ==========================================================
Offset   Name        Class  Reset        Fields
=======  ==========  =====  ===========  ==========================================================
0x00     CM_CTRL     RW     0            [0] EN: monitor enabled; [1] FB_EN: a fault is sent to the
                                         PLL manager as a lock loss (PLL monitors only: in the
                                         reference clock's block the bit reads 0 and is not
                                         stored); [7:4] RUN: consecutive out-of-range windows that
                                         make a range fault (0 as 1). Other bits read 0.
0x04     CM_WIN      RW     0x0000_0400  [15:0] window length W in aon_clk cycles (below 32 taken
                                         as 32). Reset 1024.
0x08     CM_LOW      RW     0            [19:0] low limit: a count below it is out of range
0x0C     CM_HIGH     RW     0x000F_FFFF  [19:0] high limit: a count above it is out of range
0x10     CM_STATUS   RO     0            the last decision: [19:0] COUNT: N of the last decided
                                         window, 0 if it had no answer; [20] NO_ANS: it had no
                                         answer; [21] OOR: it was judged (rule 4) and out of range;
                                         [22] JUDGED: its count was compared (rule 4); [27:24]
                                         RUN: the run count after it. [23] JUDGE: the monitor's
                                         ``judged`` input now (1 for the reference clock's
                                         monitor). [31:28] 0.
0x14     CM_EVT      W1C    0            [0] RANGE: a range fault; [1] NO_EDGE: a no-edge fault.
                                         Sticky; a fault in the cycle of a clear leaves its bit set.
=======  ==========  =====  ===========  ==========================================================

Byte enables are honoured on every RW register. A write of CM_LOW, CM_HIGH or CM_CTRL.RUN takes
effect at the next decision. CM_STATUS fields [22:0] and [27:24] are loaded at the end of each
decision cycle S_{k+1} (a read executed in S_{k+1} + 1 or later sees the decision of window k); [23]
follows the input with no delay of its own (a read samples it in its execute cycle). The status
after a no-answer window (rule 2) reads COUNT 0, NO_ANS 1, OOR 0, JUDGED 0; after rule 1 COUNT is
N(k) if A(k), else 0, NO_ANS is not A(k), OOR and JUDGED 0; after rule 3 COUNT N(k), NO_ANS 0, OOR
0, JUDGED 0.

Events and interrupt: a fault of monitor m is a one-cycle pulse in cycle S_{k+1} + 1 (a flop
loaded at the end of the decision cycle); it sets the CM_EVT bit at the end of that cycle and the
pending bit of interrupt source 24 (CLKMON), instance m, at the end of the same cycle (both
visible from S_{k+1} + 2). Instances: instance p is PLL p's monitor, instance NUM_PLL the
reference clock's monitor; the range reports each instance's attribute (``range_ns`` of range
14: PLL p's attribute for instance p, secure for instance NUM_PLL), so PLL p's monitor's pending
bit is in the bank of PLL p's attribute and moves with it, and the reference clock's is secure.
Clearing CM_EVT does not clear the pending bit, nor the reverse.

Security: PLL p's block (every register in it) belongs to PLL p (attribute SEC_PLL_NS bit p): a
non-secure access reaches it only while PLL p is non-secure, otherwise it reads zero or has no
effect and is a violation. The reference clock's block is secure only. The range has no split
register and no global register.

Interaction with the PLL manager
--------------------------------

Signals (aon_clk, per PLL p, :doc:`units_after_2_0`, "Signals between the units"):

- ``judged[p]`` (PLL manager to monitor p, level): high exactly while PLL p's state machine is in
  LOCKED (``st_q == PLL_ST_LOCKED``), low in OFF, OFF_WAIT, LOCKWAIT, FB_EXIT, FB_ENTER and
  ERROR. It is the monitor's J input: a PLL that is off, powering up or relocking is not judged.
- ``mon_fault[p]`` (monitor p to PLL manager, one-cycle pulse): the fault pulse of monitor p
  (range or no-edge), sent only while CM_CTRL.FB_EN of monitor p is set (in the pulse's decision
  cycle). The reference clock's monitor has no such output: its fault is reported only (status,
  event, interrupt), with no fallback.

The PLL manager takes ``mon_fault[p]`` as a lock loss in the cycle it is high, if PLL p's state is
LOCKED in that cycle: the same transition as a filtered lock loss (event ``loss``, PLL_EVT bit
8 + p, the saturating loss count plus one, fallback of every clock on PLL p to the reference clock,
FB_ENTER and a relock at the setting in use: OFF_WAIT, LOCKWAIT, FB_EXIT, LOCKED), with the lock
loss's priority over a DVFS or software request taken in the same cycle. A lock loss and a monitor
fault in the same cycle are one loss (count plus one). A pulse in any other state is ignored: the
PLL is then already leaving LOCKED (a loss, a DVFS relock or a software request taken in the
cycle between the decision and the pulse) or not locked, and the relock or disable under way
serves it. Judged is low from the cycle after the PLL leaves LOCKED, so the monitor stops
judging; after the PLL is LOCKED again the first window wholly in LOCKED is not judged (rule 1),
and the next is decided by rules 2 to 4.

Timing of a fault with fallback, from the decision cycle S_{k+1} of monitor p: ``mon_fault[p]`` high
in S_{k+1} + 1; the loss count plus one at the end of that cycle (PLL_STATUS shows it from S_{k+1} +
2); PLL p in FB_ENTER with the fallback requested and ``judged[p]`` low from S_{k+1} + 2; the loss
event flop high in S_{k+1} + 2, so PLL_EVT bit 8 + p is set at its end and IRQ_PLL's pending bit one
cycle later (the PLL range's registered event). The clocks move to the reference clock as for any
lock loss (the clock controller's switch, bounded by ACK_TIMEOUT when the PLL's clock has stopped).

Ports
-----

``arp_clk_mon`` (one monitor):

====================  ===  ==================  ================================================
Port                  Dir  Type / width        Function
====================  ===  ==================  ================================================
``aon_clk_i``         in   1                   aon clock
``aon_rst_ni``        in   1                   aon reset (power-on), also the monitored
                                               domain's reset request
``mon_clk_i``         in   1                   monitored clock
``dft_test_en_i``     in   1                   reset synchronizer bypass in test
``cfg_i``             in   ``arp_cm_cfg_t``    EN, FB_EN, RUN, W, LOW, HIGH (registers)
``judged_i``          in   1                   J: PLL locked (tied high for ref_clk)
``sts_o``             out  ``arp_cm_sts_t``    CM_STATUS fields [22:0], [27:24]
``evt_o``             out  ``arp_cm_evt_t``    range and no-edge fault pulses (flops)
``mon_fault_o``       out  1                   fault pulse while FB_EN (flop)
====================  ===  ==================  ================================================

Parameter ``HAS_FB`` (1 for a PLL's monitor, 0 for the reference clock's: no FB_EN, no
``mon_fault_o``).

``arp_clkmon_regs``: ``sub_req_i`` / ``sub_rsp_o`` of range 14 (``evt[m]`` is instance m of
IRQ_CLKMON, passed from the monitors' event flops with no further delay), the configuration of
every monitor out, the status and events of every monitor in.

``arp_pll_mgr`` gains ``mon_fault_i[NUM_PLL]`` and ``judged_o[NUM_PLL]``; ``arp_pll_fsm``
``mon_fault_i`` and ``judged_o``. With every monitor disabled ``mon_fault_i`` is low and the PLL
manager behaves as before.

At the top level the fault pulses of every monitor (``cm_evt[m]``, ``arp_cm_evt_t``: the range
and no-edge pulses of monitor m) and its status (``cm_sts[m]``, with the count of the faulting
window in the cycle of the pulse) drive the trace buffer's clock monitor record (type 11; the
trace section gives its payload).

Clock domains and crossings
---------------------------

========================================  ==================  ======================================
Signal                                    Cell                From -> to
========================================  ==================  ======================================
EN (CM_CTRL[0]), the clock gate's enable  ``arp_sync2``       aon_clk -> monitored clock (ungated)
sample request (tag, 2 bits)              ``arp_hs_cdc``      aon_clk -> monitored clock
answer (tag, count: 22 bits)              ``arp_hs_cdc``      monitored clock -> aon_clk
monitored domain's reset                  ``arp_rst_sync``    aon reset -> monitored clock
========================================  ==================  ======================================

No other signal crosses (the clock gate's enable is the synchronized EN, a flop of the monitored
clock). The monitored clocks are the source clocks ``pll_clk_i[p]`` and
``ref_clk_i`` themselves (not a mux or divider output), each an asynchronous clock group of the
timing constraints; the monitor's flops in it are timed at that clock's 625 MHz. The crossings
are of the kinds the constraints already treat (the handshake crossing and the reset synchronizer
between asynchronous groups), so the timing constraints need no new entry.

Clock gate: the monitored domain's logic (the counter and the monitored ends of both crossings)
runs on the monitored clock through the common clock gate (``arp_clk_gate``, the ASAP7 integrated
clock gate in synthesis), enabled by EN after a two-flop synchronizer on the ungated clock, so a
disabled monitor's counter does not toggle. The reset synchronizer and the enable synchronizer
run on the ungated clock. A handshake in flight at a disable freezes with the domain and
completes after the next enable; its answer then carries an earlier window's tag and is
discarded.

Timing of the monitored domain (625 MHz, 1.6 ns): the 20-bit counter's next value is an
increment, a hold on its most significant bit and a load of 1 on the capture edge; the capture is
the AND of two flops (the request crossing's valid and the answer crossing's ready); the answer
crossing's holding register loads the counter's flops. Nothing else is clocked there but the two
synchronizers.

Measured with a quick run by hand, not the flow and not a make target: Yosys ``read_slang -D
SYNTHESIS`` of ``arp_clk_mon`` with the package and the common cells it uses (the ASAP7 clock
gate as a library cell), ``synth -flatten``, ``dfflibmap`` and ``abc -D 1600`` on the ASAP7 RVT
slow-corner libraries (SEQ, SIMPLE, INVBUF, AO, OA), then OpenSTA with ideal clocks (aon_clk
5000 ps, the monitored clock 1600 ps propagated through the clock gate, asynchronous to each
other) and no wire load: 733 cells; worst setup path in the monitored clock 546.0 ps (slack
+1011.1 ps, between two of its flops), the clock gate's enable slack +1446.9 ps, worst setup path
in aon_clk 1798.3 ps (slack +3152.0 ps). The monitored domain's synchronized reset reaches its 53
flops unbuffered in that run (the flow buffers it). The whole design with the monitors has not
been through ``make synth``.

Assertions
----------

In ``arp_clk_mon``: the sample request is offered only in the first cycle of a window with EN;
the window counter stays below W_eff; a fault pulse only from a decision with J; at most one fault
kind per decision; ``mon_fault_o`` only with FB_EN and a fault; at most three answers owed (one
in the answer crossing, one in the request crossing's destination register waiting for the answer
crossing, one in its source), so the 2-bit tag of a late answer never equals the current
window's; the current window's answer at most once per window; in the monitored domain the counter never exceeds 0x80000 and the
capture loads a known count. In ``arp_pll_fsm``: ``judged_o`` equals LOCKED in every cycle; a
``mon_fault_i`` pulse in LOCKED leads to FB_ENTER at the next edge with the loss event. The
crossings carry their own assertions (``arp_hs_cdc``).

Software
--------

``sw/arp_pmu_regs.h``: ``ARP_CLKMON_BASE``, the block offsets and strides, the field positions and
reset values, ``ARP_IRQ_CLKMON``. Driver (``sw/arp_pmu_drv.h``): ``arp_pmu_clkmon_setup``
(window, limits, run, fallback enable, then enable), ``arp_pmu_clkmon_disable``,
``arp_pmu_clkmon_status`` and ``arp_pmu_clkmon_evt_take`` (read CM_EVT and clear the bits
returned). The monitor index is p for PLL p and ``ARP_CLKMON_REF`` for the reference clock; the
non-secure view refuses the reference clock's monitor with ``ARP_PMU_ERR_WORLD``.

Choosing the limits: with the expected count x = W x T_aon / T_mon, LOW = floor(x) - 2 - m and
HIGH = ceil(x) + 2 + m, where m is the tolerated frequency error in counts (for instance x / 100
for 1 %); the window's resolution is one count in x.
