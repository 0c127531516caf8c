PLL manager: microarchitecture
==============================

Behaviour at the ports and the registers: :doc:`units_pll_dvfs_thermal`; the PLL pins:
:doc:`integration`. Everything runs in aon_clk and is reset by the block's power-on reset only.

Modules (``rtl/pll/``, file list order as below):

==================  ===========================================================================
Module              Function
==================  ===========================================================================
``arp_pll_fsm``     state machine of one PLL: requests, counters, pins, relock response, loss
                    count, status, events
``arp_pll_mgr``     unit top: ``arp_sync2`` on every ``pll_lock_i``, one ``arp_pll_fsm`` per PLL
``arp_pll_regs``    register file of the PLL range behind ``arp_sub_req_t`` / ``arp_sub_rsp_t``
==================  ===========================================================================

Parameter: ``NUM_PLL`` (1 to 8; Phone 8, Bring-up 2), checked at elaboration in both
``arp_pll_mgr`` and ``arp_pll_regs``.

Ports
-----

``arp_pll_mgr`` (per PLL p, packed, PLL 0 in the low bits):

==================  ===  ======================  ==============================================
Port                Dir  Type                    Connection
==================  ===  ======================  ==============================================
``timing_i``        in   ``arp_pll_timing_t``    ``arp_pll_regs.timing_o`` (PLL_TIMING, shared)
``sw_req_i[p]``     in   ``arp_pll_sw_req_t``    ``arp_pll_regs.sw_req_o``: valid one cycle per
                                                 PLL_CTRL write, with the value after it
``loss_clr_i[p]``   in   1                       ``arp_pll_regs.loss_clr_o``: PLL_CMD bit 0
``sts_o[p]``        out  ``arp_pll_sts_t``       ``arp_pll_regs.sts_i`` (PLL_STATUS)
``evt_o[p]``        out  ``arp_pll_evt_t``       ``arp_pll_regs.evt_i``: one-cycle pulses
``cfg_req_i[p]``    in   ``arp_pll_cfg_req_t``   DVFS domain k with ``DVFS_PLL[k] = p``, else 0
``cfg_rsp_o[p]``    out  ``arp_pll_cfg_rsp_t``   to that DVFS domain
``cfg_cur_o[p]``    out  ``PLL_CFG_W``           setting in use (``pll_cfg_o[p]``), to it
``fb_req_o[p]``     out  1                       ``arp_clk_ctrl.pll_fallback_req_i``
``fb_ack_i[p]``     in   1                       ``arp_clk_ctrl.pll_fallback_ack_o``
``pll_en_o[p]``     out  1                       pin, flop
``pll_cfg_o[p]``    out  ``PLL_CFG_W``           pin, flop
``pll_lock_i[p]``   in   1                       pin, asynchronous
==================  ===  ======================  ==============================================

``arp_pll_regs``: ``sub_req_i`` / ``sub_rsp_o`` to the register block (``evt[0]`` sets IRQ_PLL,
``evt[3:1]`` are zero) and the mirror of the first five rows above.

State machine (``arp_pll_fsm``)
-------------------------------

Registers: state (``arp_pll_st_e``), ``en_q`` (``pll_en_o``), ``cfg_q`` (``pll_cfg_o``, the setting
in use), ``fb_q`` (fallback request), the relock target of FB_ENTER (setting, and whether it ends in
OFF), a "new setting still to drive" flag of OFF_WAIT, the off-time down counter (8 bits), the lock
wait counter (16 bits, from 1), the retry counter (4 bits), the lock-low run counter (4 bits), the
pending software request (flag, enable, setting), the DVFS serving flag, the relock acknowledge
and ok flops, the saturating loss count (8 bits) and the event flops. After reset: OFF, enable
low, setting 0, fallback requested.

============  =========================================  ========================================
State         Pins                                       Leaves when (at the next edge)
============  =========================================  ========================================
OFF, ERROR    enable low, fallback requested             DVFS request: setting driven (enable
                                                         stays low) and acknowledged, ok high in
                                                         OFF, low in ERROR. Software enable:
                                                         its setting driven, OFF_WAIT, retries
                                                         cleared. Software disable: OFF.
OFF_WAIT      enable low                                 software disable pending: OFF. Else,
                                                         first the new setting is driven if one
                                                         is still to drive (one cycle after
                                                         enable fell), then ``min_off`` cycles
                                                         (0 as 1) with it; then, once the
                                                         synchronized lock is low: enable high,
                                                         LOCKWAIT. Lock still high
                                                         ``lock_timeout`` (non-zero) cycles
                                                         after the off time started: the off
                                                         time again if fewer than ``retries``
                                                         retries were made, else ERROR
LOCKWAIT      enable high, fallback requested            software disable pending: enable low,
                                                         OFF. Lock seen and fallback
                                                         acknowledged: fallback request low,
                                                         FB_EXIT. ``lock_timeout`` (non-zero)
                                                         cycles without lock: enable low, and
                                                         OFF_WAIT if fewer than ``retries``
                                                         retries were made, else ERROR
FB_EXIT       enable high, fallback request low          fallback acknowledge low: LOCKED
                                                         (event ``locked``)
LOCKED        enable high                                lock loss (of this cycle, or held from
                                                         FB_EXIT): fallback requested, FB_ENTER
                                                         (event ``loss``, count + 1). Else a DVFS
                                                         request, then a software request: same
                                                         setting (enable 1): answered at once;
                                                         other setting or disable: fallback
                                                         requested, FB_ENTER
FB_ENTER      enable high, fallback requested            fallback acknowledged: enable low; OFF
                                                         for a disable, else OFF_WAIT with the
                                                         target setting (retries cleared)
============  =========================================  ========================================

The lock wait counter is 1 in the first LOCKWAIT cycle, so enable is high for exactly
``lock_timeout`` cycles of a failed attempt. The same counter restarts at 1 at each start of the
off time (entry to OFF_WAIT, the cycle the new setting is driven, a retry) and bounds the wait for
the previous lock to fall. The loss filter: a loss is taken in the cycle where
the synchronized lock is low for the ``loss_filter``-th consecutive cycle (0 counts as 1); the run
is counted in FB_EXIT and LOCKED. A run that reaches the filter length in FB_EXIT sets a held-loss
flop (cleared outside FB_EXIT and LOCKED), and LOCKED takes the loss in its first cycle even if the
lock has returned, so no loss during the switch back onto the PLL is dropped: FB_EXIT to LOCKED
(event ``locked``, a DVFS relock answered), then FB_ENTER at the next edge (event ``loss``).

Requests. A software request (PLL_CTRL write) is held in one register; a later write replaces it.
A DVFS request is pending while its request is high, its acknowledge low and it is not being
served. Requests are taken only in OFF, LOCKED and ERROR (a lock loss in LOCKED goes first, then a
DVFS request, then the software request), one per edge; a DVFS relock marks the DVFS request as
served until the PLL reaches LOCKED (ok high), ERROR (ok low) or OFF (ok high, a software disable
during the relock). The acknowledge rises in that edge and falls in the edge after the request
falls. A software disable is also taken in OFF_WAIT and LOCKWAIT (to OFF at once).

Cycle counts (from the edge a request is taken): enable from OFF, ``min_off`` cycles to enable
high; lock at the pin seen 2 to 3 edges later; FB_EXIT at the next edge; LOCKED one edge after the
clock controller's acknowledge falls. A relock from LOCKED adds the fallback entry (the clock
controller's switch time, ``ACK_TIMEOUT`` plus the switch if the PLL has stopped) and one cycle for
the setting. A PLL_CTRL write strobe in cycle w is a request from w + 1 and pending from w + 2.

Readings of the specification
-----------------------------

- OFF_WAIT waits for the synchronized lock to be low before enable rises, so LOCKWAIT never takes
  the lock of the previous enable (after a relock with a short ``min_off`` the lock of the old
  enable can still be high in the synchronizer). A PLL whose lock never falls after enable falls
  makes each attempt fail after ``lock_timeout`` cycles, then ERROR (event ``lock_err``, a DVFS
  relock answered with ok low); with ``lock_timeout`` 0 it holds OFF_WAIT.
- FB_ENTER and FB_EXIT wait for the clock controller's acknowledge with no counter of their own;
  the bound is the clock controller's (forced release after ACK_TIMEOUT), none with ACK_TIMEOUT 0.
- ``pll_cfg_o`` never changes in the edge where enable falls: after FB_ENTER the new setting is
  driven one cycle later, so OFF_WAIT lasts 1 + ``min_off`` cycles there (``min_off`` from OFF,
  ERROR and after a retry).
- A software disable written during OFF_WAIT or LOCKWAIT is taken at once ("go to OFF at once");
  a DVFS relock being served is then answered with ok high (PLL off, setting stored).
- A DVFS request in OFF or ERROR drives its setting on ``pll_cfg_o`` (enable is low), so PLL_STATUS
  and ``cfg_cur_o`` show it; the next software enable drives the setting of its own write.
- PLL_STATUS bit 4 (clocks on the reference clock) is the clock controller's fallback
  acknowledge; bit 6 (pending) is the software request or a DVFS request not yet taken.
- A loss-count clear in the cycle of a loss leaves the count at 1.

Register file (``arp_pll_regs``)
--------------------------------

PLL_TIMING (byte enables honoured), PLL_CTRL per PLL (bit 0 and bits 15:8 stored, byte lanes 0
and 1; the rest reads zero), PLL_EVT (bits [p], [8+p], [16+p]; write one to clear per byte lane;
a bit set by hardware in the cycle of a clear stays set), PLL_STATUS (``sts_i`` as read), PLL_CMD
(reads zero). Every PLL_CTRL write, whatever its value, registers a one-cycle ``sw_req_o`` with the
register's value after the write. ``sub_rsp_o.evt[0]`` is a flop: any event pulse of any PLL in
the cycle before. Read data: one registered mux stage, loaded on ``rd`` and held.

Timing
------

Per PLL the longest paths are the 16-bit lock-wait compare and the 8-bit setting compares into
the next-state logic, a few gate levels each; the read mux of the register file is 26 words deep
into one register. The held-loss flop adds one gate to the loss condition. Synthesis (see the
synthesis section): ``arp_pll_mgr`` alone at 8 PLLs, slow corner, worst setup slack +2854.4 ps of
the 5000 ps aon_clk period, ``arp_pll_regs`` +3679.1 ps; the whole Phone design, wired, has no
negative aon_clk slack. Those runs predate the held-loss flop, which was not synthesized.

Assertions
----------

Pins: the setting changes only while enable is low and was low in the cycle before; enable falls
only with the fallback requested, never from LOCKED or FB_EXIT, and from FB_ENTER only with the
fallback acknowledged; enable high in LOCKED; fallback request low only with enable high.
Fallback hook: the request changes only once the acknowledge has followed it; it falls only with
the lock seen. Loss filter (with its own run counter, simulation only): once the synchronized lock
has been low for the filter length in FB_EXIT or LOCKED, the next LOCKED edge goes to FB_ENTER.
OFF_WAIT (with a non-zero lock timeout) lasts at most ``(retries + 1) x (lock_timeout + min_off +
2)`` consecutive cycles.
Relock request: held with its setting until acknowledged; the acknowledge rises only after a
request and falls only after the request fell; one DVFS request served at a time.
State encoding valid; known values on every output. Register file: no read and write in one
cycle, writes only to writable registers, reads only of mapped registers, known outputs.

What was run
------------

Verilator ``--lint-only -Wall`` (with ``lint/verilator.vlt``) of ``arp_pll_mgr`` at NUM_PLL 1, 2
and 8 and of ``arp_pll_regs`` at 1, 2 and 8; slang; Yosys ``read_slang -D SYNTHESIS``,
``hierarchy``, ``proc``, ``flatten``, no latch, ``check -assert`` at 2 and 8; Verible format check.
A designer's smoke simulation outside the repository (two PLLs, a lock model with a fixed lock
time or no lock, a fallback acknowledge four cycles after the request): enable and lock; lock
timeout with two retries to ERROR; DVFS relock to a new setting and to the setting in use; a lock
low pulse shorter than the filter (no loss) and a longer one (loss, relock, count 1); disable
from LOCKED; DVFS requests in OFF and ERROR; disable during LOCKWAIT; a DVFS and a software
request pending together (DVFS first). A second bench with the DVFS controller and the clock
controller and generators of the repository ran relocks up and down, lock losses with the PLL clock
running and stopped, and 24 random seeds of mixed DVFS, lock-loss and software traffic (see the
DVFS controller's section) with no assertion failure. The held loss of FB_EXIT: a scratch replay
outside the repository of one state machine with a fallback acknowledge 10 cycles after the
request and a lock drop of the filter length starting one cycle after FB_EXIT is entered; the state
machine before the change fails ``a_loss_taken`` at its first LOCKED cycle, the changed one takes
the loss one edge after the ``locked`` event. These are not tests of the specification; the unit's
tests are written separately from the specification.
