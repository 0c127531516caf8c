Features after release 2.0: shared definitions
==============================================

The statistics unit, the transition trace buffer, the clock frequency monitors, the droop
throttle and the full-queue stall bound come after release 2.0. This section fixes what they
share: register ranges, interrupt sources, the RAM wrapper, and the signals that pass between
them and the units of release 2.0. Each unit's own section gives its function, registers and
cycle behaviour. Every one of them is disabled at reset except the stall bound, so every test of
release 2.0 runs with them idle.

Register ranges and global registers
------------------------------------

=====  ===========  ==============  ==================================================
Range  Base         Name            Contents
=====  ===========  ==============  ==================================================
12     ``0x5000``   STATS           statistics unit (split: a domain's counters follow
                                    its power domain's attribute)
13     ``0x5400``   TRACE           trace buffer (secure only)
14     ``0x5800``   CLKMON          clock frequency monitors (split: a PLL's monitor
                                    follows its PLL's attribute; the ref_clk monitor is
                                    secure only)
=====  ===========  ==============  ==================================================

Global registers of the full-queue stall bound: ``QSTALL_LIMIT`` at ``0x078`` (RW, secure
only) and ``PD_QOVF`` at ``0x07C`` (W1C, bit per power domain, split as ``PD_DONE``). A range or
interrupt source decodes as unmapped, and is never set, until its unit is served.

Interrupt sources
-----------------

======  ========  ===========================================================================
Source  Name      Set by, and its class
======  ========  ===========================================================================
23      QOVF      a ``PD_QOVF`` bit set; power domain class (bank of the domain's attribute)
24      CLKMON    a clock monitor fault; instance class reported by the CLKMON range
                  (monitor p of PLL p follows PLL p's attribute; the ref_clk monitor secure)
25      TRACE     the trace buffer stopped (trigger or stop when full); secure only
======  ========  ===========================================================================

The droop throttle's events are DVFS events (``IRQ_DVFS``, the DVFS range's event register).

RAM wrapper
-----------

``arp_ram_sp`` (``rtl/common``) is the only RAM of the block: ``DEPTH`` words of ``WIDTH``
bits, one port, one access a cycle (``req_i``), whole-word writes (``we_i``), read data in
``rdata_o`` the cycle after a read and held until the next read. Arrays of at most 4,096 bits are
flops; larger ones are tiles of the ASAP7 one-port macro ``fakeram7_128x64`` (128 words of 64
bits), rows of tiles by the address bits above the seventh, columns of 64 bits. The contents
after reset are unknown: every user clears its RAM by a hardware walk after reset, with a status
bit that says when the walk is done, and reads no word before. Synthesis, elaboration and the
layout see the macro as a black box with its Liberty timing; simulation uses the project's own
model of the macro (``dv/models``).

Signals between the units
-------------------------

* Policy unit status (``arp_pd_sts_t``) carries ``cause`` (``arp_pd_cause_e``): what asked for the
  transition in progress, taken from the effective target's source in the cycle the transition
  starts and held until the next starts (emergency, debug hold, dependency raise, system state,
  cluster hold, dynamic mode, software, in that precedence).
* The statistics unit takes every policy unit's status and event pulses (settled mode, busy,
  ``clk_idle``, results) and no other input but its registers; it drives nothing but its range.
* The trace buffer takes, at the top level, the event pulses and status of the units whose
  records it keeps, and the low 32 bits of the wake-up timer's timestamp. It never holds up a
  source: each source has a pending flag, and a record arriving while its flag is set is counted
  lost. Record format: ``[63:32]`` timestamp, ``[31:28]`` type, ``[27:22]`` source instance,
  ``[21:0]`` payload. Types: 0 power domain transition end, 1 DVFS point reached, 2 PLL lock,
  3 PLL loss, 4 PLL relock, 5 thermal level change, 6 thermal emergency, 7 system state move,
  8 sleep entry, 9 wake, 10 security violation, 11 clock monitor fault, 12 droop throttle. The
  trace section gives each type's payload.
* Clock monitor to PLL manager: per PLL a one-cycle ``mon_fault`` pulse (aon_clk), sent only when
  the monitor's fallback enable is set; the PLL manager treats it as a filtered lock loss
  (fallback of the PLL's clocks to the reference clock, relock, loss counter). PLL manager to
  clock monitor: per PLL a ``judged`` level, high only while the PLL is locked and monitored
  (not off, powering up or relocking); a monitor does not judge its PLL while it is low.
* Droop throttle: top-level input ``droop_i[k]`` per DVFS domain (asynchronous). Each output clock
  generator of a clock in DVFS domain k (the ``CLK_DVFS`` table) takes ``droop_i[k]`` and
  synchronizes it in its source clock; the DVFS controller of domain k sees the throttle in its
  status. A clock with no DVFS domain is never throttled.
* Full-queue stall bound: in the register block's dispatcher; a request dropped at the bound sets
  the domain's ``PD_QOVF`` bit and is not pushed; the queue's contents are unchanged.
