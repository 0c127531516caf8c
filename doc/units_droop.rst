Droop throttle
==============

A supply-droop detector beside each DVFS domain raises ``droop_i[k]`` when the domain's supply
dips. While the throttle is enabled, every output clock of DVFS domain k (the clocks whose
``CLK_DVFS`` entry is k) then runs at twice its divider ratio, at most 16, until a programmed
number of aon_clk cycles after the input has fallen. The throttle acts in each clock generator's
own source clock, so that it slows the clock within a few source cycles; the aon side holds it
after the fall, counts the throttles and reports them. Disabled at reset (``DVFS_DROOP.EN`` = 0):
``droop_i`` is then ignored everywhere. A clock with no DVFS domain is never throttled.

Ports and cells
---------------

``droop_i[k]`` (input, ``NUM_DVFS``, asynchronous, active high). It enters the block twice:

* in aon_clk, through an ``arp_sync2`` of the domain's throttle unit ``arp_droop`` (below);
* in each output clock generator of the domain, through an ``arp_sync2`` on the generator's source
  mux output clock, reset by the generator's mux output reset.

The unit ``arp_droop`` (one per DVFS domain, aon_clk) gives each generator of its domain two aon
levels, ``thr_en`` (``DVFS_DROOP.EN``) and ``thr_hold`` (the hold, below), which the generator
synchronizes on its mux output clock (``arp_sync2``, one flop pair per level). In the generator:

   throttle = thr_en_sync AND (droop_sync OR droop_stretched OR thr_hold_sync)

where ``droop_stretched`` is ``droop_sync`` held for 16 more source cycles after it falls, or
until ``thr_hold_sync`` is seen high, whichever comes first (a 5-bit count on the mux output
clock, cleared while ``thr_en_sync`` is low). The hold reaches the generator up to four aon_clk
cycles and a synchronizer after the input's rise (14 source cycles at 625 MHz, the highest source
frequency); the stretch bridges that time, so a short pulse seen by both synchronizers gives one
throttle, from the fast path's rise to the hold's end, never a return to the ratio and a second
slowing. The throttle rises with the first of the synchronized copies and falls only when the
input, the stretch and the hold have all ended.

Hold (aon_clk)
--------------

``droop_s`` is ``droop_i[k]`` after the unit's synchronizer. ``thr_hold`` is a register:

* set in the cycle after a cycle with ``EN`` and ``droop_s`` high, with the hold counter loaded
  with ``DVFS_DROOP.HOLD``;
* while ``droop_s`` is low and ``thr_hold`` is high, the counter counts down by one per cycle;
  ``thr_hold`` clears in the cycle after the counter was 0 (so it stays high for ``HOLD`` + 1
  cycles after the first cycle with ``droop_s`` low);
* cleared at once, with the counter, when ``EN`` is 0.

A throttle starts in a cycle in which ``thr_hold`` rises. Each start sets ``DVFS_EVT`` bit 2
(THROTTLE, write one to clear) and adds one to ``DVFS_DROOP_CNT`` (saturating at 2^32 - 1).
``DVFS_STATUS`` bit 24 (THROTTLE) is ``thr_hold`` (the DVFS controller's status carries it). The
throttle's time in the output clocks follows the generators' synchronized copies, so it starts
up to three source cycles earlier (the fast path) and ends up to three source cycles later than
``thr_hold`` as seen in aon_clk.

A pulse of ``droop_i`` shorter than a synchronizer's sampling may be seen by neither synchronizer
(no throttle), by the aon one only (a throttle of the hold's length), or by a generator's only (a
throttle of that generator alone, from its synchronized rise to 16 source cycles after its
synchronized fall). In every
case the generator changes ratio only at an output period boundary (below): no runt pulse.

Divider under the throttle
--------------------------

Let N be the ratio the DVFS controller and the clock controller last sent to the divider (1 to
16). Throttled, the divider's ratio is T(N) = min(2 N, 16): high and low phases of min(N, 8) source
cycles each. Not throttled, it is N. The divider moves between the two only as it moves between
any two ratios: at an output period boundary (the rising edge that ends a low phase; for ratio 1,
from the start of the last low cycle, as a change to ratio 1 always is), so every output phase is
a whole phase of the old or the new ratio. A ratio sent while throttled is applied at the next
boundary in its throttled form T(N), and its completion is reported as for any ratio (the clock
controller's handshake sees N applied). After a forced release (a source that stopped, ratio 16
in the hold state) the throttle changes nothing until the clock controller has sent the ratio
again.

Latency: with ``EN`` set, a rise of ``droop_i`` reaches the divider after the generator's two
synchronizer flops (2 to 3 source cycles); the first slowed output period starts at the next
output period boundary. So the first slowed period starts within four source-clock cycles plus
one output period of the input's rise (the specification's figure, Phone). While the throttle is
idle the divider's timing is that of release 2.0: the frequency change at fixed voltage still
completes within 16 aon_clk cycles after the divider switch.

Registers (DVFS range, per DVFS domain k at ``DVFS_K_STRIDE`` * k)
------------------------------------------------------------------

=============  =========  =====  ==============================================================
Offset         Name       Class  Fields
=============  =========  =====  ==============================================================
``0x14``       DROOP      RW     [0] EN (reset 0); [31:16] HOLD, aon_clk cycles (reset 0x0040)
``0x18``       DROOP_CNT  RO     [31:0] throttles started, saturating (reset 0)
``0x08``       STATUS     RO     as before; [24] THROTTLE: ``thr_hold``
``0x0C``       EVT        W1C    as before; [2] THROTTLE: a throttle started
=============  =========  =====  ==============================================================

Both registers follow the DVFS domain's security attribute, as the rest of the domain's block.
The THROTTLE event is an event of the DVFS controller's interrupt source (``IRQ_DVFS``, instance
k). A throttle start is also the trace buffer's droop record (type 12, instance k): payload
[15:0] is ``DVFS_DROOP_CNT`` bits 15:0 after the start.
