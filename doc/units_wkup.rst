Wake-up timer (arp_wkup_timer)
==============================

This section specifies the wake-up timer of the release after the next: a free-running 64-bit
timestamp and ``NUM_WKUP_CMP`` comparators, each of which raises a wake event for the power
domains its mask names, a match pulse for the system power-state controller and an interrupt when
the timestamp reaches its value, once or periodically. It gives the interface, the cycle
behaviour, the registers with their attributes, the timing and the errors, then the
microarchitecture. There is one instance, in ``arp_pmu_top``; it runs on aon_clk and is reset by
the block's power-on reset only. Types are in ``arp_pkg``, addresses and reset values in
``arp_reg_pkg``.

Parameters: ``NUM_WKUP_CMP`` comparators, 1 to 8 (Phone 4, Bring-up 2, set in each wrapper);
``NUM_PD`` (1 to 32). Both are checked at elaboration.

Interface
---------

=================  ===  ====================================  ========================================
Port               Dir  Type                                  Meaning
=================  ===  ====================================  ========================================
``cfg_i``          in   ``arp_wkup_cfg_t [NUM_WKUP_CMP]``     comparator j's registers: enable,
                                                              periodic, value, interval, mask and
                                                              attribute (``arp_wkup_regs``)
``pd_ns_i``        in   ``[NUM_PD]``                          attribute of each power domain (1:
                                                              non-secure), the security split's
``upd_o``          out  ``arp_wkup_upd_t [NUM_WKUP_CMP]``     comparator j's hardware update in this
                                                              cycle: enable clear (one-shot match)
                                                              or value advance (periodic match)
``ts_lo_o``        out  32                                    timestamp bits 31:0 in this cycle
``ts_hi_o``        out  32                                    timestamp bits 63:32 in this cycle
``wkup_match_o``   out  ``[NUM_WKUP_CMP]`` (flops)            one-cycle match pulse of comparator j
                                                              (to the register file's events)
``late_o``         out  ``[NUM_WKUP_CMP]`` (flops)            with the match pulse: the timestamp
                                                              had passed the value
``wake_o``         out  ``[NUM_PD]`` (flops)                  one-cycle wake pulse per power domain
=================  ===  ====================================  ========================================

``arp_wkup_regs`` serves the timer range behind the register block's ``arp_sub_req_t`` /
``arp_sub_rsp_t`` port of range 10 (``RANGE_WKUP``), with the usual rules of a unit range: a
one-cycle write strobe for RW and W1C registers and a one-cycle read strobe in the register
block's execute stage, the offset inside the 1 KiB range, read data registered and valid in the
cycle after the read strobe; the class of every address is decided in apb_clk
(``arp_wkup_class``), so the register file never sees a write to a read-only or unmapped
address. ``sub_rsp_o.evt[j]`` is comparator j's match pulse (the cycle of ``wkup_match_o[j]``). Its
other ports: ``cfg_o`` (to ``cfg_i``), ``upd_i``, ``ts_lo_i``, ``ts_hi_i``, ``match_i``,
``late_i`` and ``cmp_ns_i`` (bit j: comparator j is non-secure, SEC_WKUP_NS bit j of the security
range, passed into ``cfg_o[j].ns``).

At the top level ``wake_o[d]`` is ORed into policy unit d's wake input, after the wake-input
mask: the policy unit sees ``pd_wake[d] | wake_o[d]`` exactly as it sees a masked wake input
(dynamic mode: a wake level high for one cycle, so the target is ON from that cycle and held for
the idle hysteresis; software mode: a wake event, PD_WAKE bit d and IRQ_WAKE at its rising edge).
``wkup_match_o`` leaves the timer as the vector of match pulses for the system power-state
controller (an unmasked wake source of hardware sleep); until that unit is at the top level the
vector's only load there is the timer's register file.

Timestamp
---------

``T(t)`` is the timestamp in aon_clk cycle t: 0 in the first cycle after the power-on reset is
released, plus one in every cycle, 64 bits unsigned (it does not wrap in practice: 2^64 cycles at
200 MHz are about 2,900 years). It cannot be written or cleared.

It is held split: a low half ``lo`` (32 bits) that adds one in every cycle and registers its carry
``c`` (``lo`` was all ones), and a high half ``hi`` (32 bits) that adds ``c`` in the next cycle, so
no add is wider than 32 bits in a cycle. In every cycle ``T = (hi + c) x 2^32 + lo``: in the cycle
after ``lo`` wraps, ``hi`` still shows the old high word and ``c`` is set. ``ts_lo_o`` is ``lo`` and
``ts_hi_o`` is ``hi + c``, which is the high half's next value (the counter's own incrementer), so
the pair is ``T(t)`` in every cycle.

Consistent read. A read of WK_TS_LO in cycle t returns ``T(t)[31:0]`` and loads the snapshot
``S(t+1) = T(t)[63:32]`` (``hi + c`` of cycle t, not ``hi``); a read of WK_TS_HI returns ``S``. So
the two words read LO first and HI second are the 64-bit timestamp of the LO read's cycle, whatever
the carry did in between or at the read itself. There are two such pairs, each with its own
snapshot: WK_TS_LO / WK_TS_HI for secure software and WK_TS_NS_LO / WK_TS_NS_HI for non-secure
software (all four words are public, read by both worlds), so a read by one world never changes the
high word the other world reads next. Reset: both snapshots 0.

Comparators
-----------

Comparator j has the fields of its registers: enable ``E``, periodic ``P`` (WK_CTRL_j), the 64-bit
value ``V`` (WK_VAL_HI_j, WK_VAL_LO_j), the interval ``I`` (WK_IVAL_j, 32 bits, 0 acts as 1), the
power-domain mask ``M`` (WK_MASK_j) and its attribute ``ns`` (SEC_WKUP_NS bit j). The rules, for
every comparator j and cycle t (a register written by a strobe in cycle w shows its new value from
cycle w + 1):

1. Compare. The compare in cycle t uses ``TP(t) = T(t-1)`` (``TP`` = 0 in the first cycle after
   reset): comparator j *hits* in cycle t when ``E(t)`` = 1 and ``TP(t) >= V(t)`` (unsigned).
2. Outputs. A hit in cycle t gives, in cycle t + 1 only: ``wkup_match_o[j]`` and the range's
   event bit j; ``late_o[j]`` when ``TP(t) > V(t)`` (the timestamp had passed the value); and
   ``wake_o[d]`` for every power domain d < NUM_PD with ``M[d]`` = 1 and (``ns`` = 0 or domain d
   non-secure):
   a non-secure comparator's mask has no effect on a secure domain. ``wake_o[d]`` is the OR over
   the comparators that hit.
3. One-shot (``P`` = 0). A hit in cycle t clears ``E``: ``E(t+1)`` = 0 (WK_CTRL_j [0] reads 0).
4. Periodic (``P`` = 1). A hit in cycle t advances the value: ``V(t+1) = V(t) + max(I, 1)``
   (64 bits), ``E`` stays 1. The next match is exactly ``max(I, 1)`` cycles later, with no drift;
   if the new value is still at or below the timestamp (the comparator was enabled late, or the
   interval is short), it hits again in the next cycle with ``late``, one interval per cycle, until
   it has caught up.
5. Software writes. A write of WK_CTRL_j in the cycle of a one-shot hit wins (its enable bit is
   taken). A write of WK_VAL_LO_j or WK_VAL_HI_j in the cycle of a periodic hit takes the written
   bytes (its byte strobes) onto the advanced value: every byte it does not carry, and the other
   word, take the advanced value. A value written while the comparator is enabled
   is compared from the next cycle, so software that changes both words of an enabled comparator
   may see a hit on a value made of one new and one old word: it writes the value with the
   comparator disabled, then enables it.
6. Past values. A comparator enabled (or given a value) at or below the timestamp hits in the
   first cycle it compares: a write strobe in cycle w gives ``wkup_match_o[j]`` in cycle w + 2, with
   ``late`` unless the value equals ``T(w)``.

Events and interrupt. A match sets WK_EVT_j [0] and, with ``late``, WK_EVT_j [1] in cycle t + 2
(write one to clear; a bit set in the cycle of a clear stays set), and sets the pending bit of
interrupt source 21 WKUP, instance j, in cycle t + 2; the pending bit is in the bank of comparator
j's attribute and moves with it (the interrupt block's rules), so IRQ_RAW bit 21 of a bank is the
OR of its comparators' pending bits.

Registers
---------

Range 10 (``RANGE_WKUP``), base 0x4800, 1 KiB. Addresses of a comparator j at or above
NUM_WKUP_CMP and offsets not listed are UNMAPPED.

Attributes (the security split's rules, in the form of its attribute table):

+--------------------------------------+---------------------------------------------------+
| Register                             | Attribute                                         |
+======================================+===================================================+
| WK_TS_LO, WK_TS_HI, WK_TS_NS_LO,     | public (read by both worlds)                      |
| WK_TS_NS_HI                          |                                                   |
+--------------------------------------+---------------------------------------------------+
| block of comparator j: WK_CTRL_j,    | comparator j: SEC_WKUP_NS bit j (0x014 of the     |
| WK_VAL_LO_j, WK_VAL_HI_j, WK_IVAL_j, | security range, reset secure, frozen by the lock) |
| WK_MASK_j, WK_EVT_j                  |                                                   |
+--------------------------------------+---------------------------------------------------+

Globals (0x4800):

=======  ============  =====  ==========  ============================================================
Offset   Name          Class  Reset       Fields
=======  ============  =====  ==========  ============================================================
0x00     WK_TS_LO      RO     0           timestamp bits 31:0 of the read's cycle; the read loads
                                          the secure snapshot of bits 63:32
0x04     WK_TS_HI      RO     0           the secure snapshot: bits 63:32 at the last WK_TS_LO read
0x08     WK_TS_NS_LO   RO     0           as WK_TS_LO, loading the non-secure snapshot
0x0C     WK_TS_NS_HI   RO     0           the non-secure snapshot: bits 63:32 at the last
                                          WK_TS_NS_LO read
=======  ============  =====  ==========  ============================================================

(WK_TS_LO's reset value is that of the timestamp, which counts from reset; a read returns the
cycle's count.)

Comparator j < NUM_WKUP_CMP at 0x4840 + 0x20 j:

=======  ============  =====  ==========  ============================================================
Offset   Name          Class  Reset       Fields
=======  ============  =====  ==========  ============================================================
0x00     WK_CTRL_j     RW     0           [0] enable (cleared by a one-shot match), [1] periodic
0x04     WK_VAL_LO_j   RW     0           value bits 31:0 (advanced by a periodic match)
0x08     WK_VAL_HI_j   RW     0           value bits 63:32 (advanced by a periodic match)
0x0C     WK_IVAL_j     RW     0           [31:0] interval of a periodic comparator, cycles (0 as 1)
0x10     WK_MASK_j     RW     0           bit d: wake power domain d at a match (bits at or above
                                          NUM_PD read 0)
0x14     WK_EVT_j      W1C    0           [0] match, [1] late (the timestamp had passed the value)
=======  ============  =====  ==========  ============================================================

Byte enables are honoured on the RW registers and on WK_EVT_j. Bits not listed read 0.

Interrupt: IRQ_RAW bit 21 (WKUP), one instance per comparator, each with comparator j's
attribute.

Timing
------

In aon_clk cycles, with ``t_V`` the cycle in which ``T = V`` for a value written ahead of time:
the compare hits in ``t_V + 1`` (it compares ``T(t_V)``), ``wkup_match_o``, ``wake_o`` and the event
bit pulse in ``t_V + 2``, the policy unit's wake input is high in ``t_V + 2``, WK_EVT_j and the
WKUP pending bit are set and the interrupt line rises in ``t_V + 3``. A value in the past: the
write strobe in cycle w, ``wkup_match_o`` in w + 2, the pending bit in w + 3. A periodic comparator
matches every ``max(I, 1)`` cycles (every cycle with an interval of 1). The timestamp read: the
LO word is the cycle of the read strobe in the register block's execute stage.

Errors
------

None of its own: the timer has no error state or error event. Accesses to unmapped addresses and
writes of read-only registers are refused by the register block (class check, PSLVERR), non-secure
accesses to a secure comparator's block by the security split. A late match (``late``) is reported,
not an error.

Microarchitecture
-----------------

Modules (``rtl/wkup/``):

=====================  ===========================================================================
Module                 Function
=====================  ===========================================================================
``arp_wkup_timer``     the split timestamp, the previous-cycle timestamp ``TP``, the comparators,
                       the periodic advance, the match, late and wake flops
``arp_wkup_regs``      the register file of range 10: comparator registers with the hardware
                       updates, the two snapshots, event registers, read data
=====================  ===========================================================================

Timestamp: ``lo`` (32 flops, an incrementer), ``c`` (a flop: ``lo`` all ones), ``hi`` (32 flops,
incremented by ``c``). ``TP`` needs no adder: ``hi(t) = hi(t-1) + c(t-1)`` is the true high word
of cycle t - 1, so ``TP(t) = {hi(t), lo(t-1)}`` with ``lo`` delayed by one register (32 flops).

Comparator j: a 64-bit unsigned compare of two flop vectors (``TP`` and ``V``), about 1.5 ns at
the slow corner, ANDed with the enable; the hit drives the update port (enable clear or the
advanced value) into the register file's muxes and, registered, the match, late and wake flops.
The advance ``V + max(I, 1)`` is a 32-bit add of the low word with a carry-select of the high
word's increment (about 1.3 ns), computed from flops in parallel with the compare. The wake flops
load the OR over comparators of ``hit[j] & M[j] & (~ns[j] | pd_ns)``. The snapshot loads ``hi + c``
(the counter's incrementer output, about 1 ns) through a two-way mux. Every path is well inside
the 5 ns of aon_clk at 200 MHz; not yet measured by synthesis.

Flops at Phone (4 comparators, 24 domains), about: timestamp 97, snapshots 64, comparators 4 x
(2 + 64 + 32 + 24 + 2) = 496, outputs and read data 64: some 720, no RAM.

Assertions: the timestamp pair moves by one each cycle (``{ts_hi_o, ts_lo_o}`` is the previous
value plus one); ``TP`` is the previous cycle's timestamp; a match only after a hit of an enabled
comparator; a one-shot match clears the enable; a periodic match advances the value by the
interval; a wake pulse only for a domain some matching comparator's effective mask names; a
non-secure comparator never wakes a secure domain; known outputs. The register file: no read and
write in one cycle, writes only to writable registers, reads only of mapped ones, known outputs.
Cover points: a one-shot match, a periodic match, a late match, a catch-up run (two periodic
matches in consecutive cycles), two comparators matching in one cycle, a wake masked by the
attribute, a software write in the cycle of a hardware update, a timestamp read in the cycle of a
carry.

Unit bench and what was run
---------------------------

``dv/unit/wkup/`` (tests in its ``tests.txt``): ``arp_wkup_timer`` and ``arp_wkup_regs`` connected
as at the top level, at 2 comparators and 3 power domains (``tb_wkup_c2``) and 4 comparators and
24 power domains (``tb_wkup_c4``), driven through the range port with strobes as the register
block's execute stage gives them (only mapped addresses, only RW and W1C writes), the comparator
and power-domain attributes driven directly. A reference model written from the rules of this
section (``wkup_model``) follows every cycle; in every cycle the bench compares the timestamp
pair, every match, late and wake output, the range's event bits, the read data and every
comparator's registers at the register file's outputs with it. Three cycles after reset the
counter flops are forced to a random high half and a low half 200 to 4,000 cycles below its carry
(2^32 cycles cannot be simulated; the timer's own step assertions are off for that edge), so every
test crosses a carry; a low-word read of a timestamp pair is placed in the cycle after the carry
(the high half lagging by the registered carry) and its high word read next.

Stimulus (30,000 cycles a test, random): comparators programmed with values in the past, near and
far ahead, one-shot and periodic with intervals 0 to 900, writes of any comparator register with
random byte enables also while it is enabled (so in the cycle of a hardware update), event clears
also in the cycle of their event, reads of every register and of both timestamp pairs with other
reads between the two words, attribute changes. ``+test=periodic`` keeps comparators periodic
with intervals 0 to 3 (catch-up runs, two comparators matching in one cycle); ``+test=past`` gives
mostly values in the past. Each test fails if a case it is meant to reach was not reached (a
one-shot, a periodic and a late match, a wake pulse, a mask bit dropped by the attribute, a read
at the carry, an event clear in its event's cycle; for ``periodic`` also a catch-up run, two
matches in one cycle and a software write over a hardware update), and its only wait (the
bench's service of the jump) has a watchdog.

Faults planted in copies of the RTL outside the repository, each run with ``rand``, ``periodic``
and ``past`` on ``tb_wkup_c4`` (every one failed all three, then the copy was removed):

====  ==========================================================  ====================================
No.   Fault (one line)                                            Failed by
====  ==========================================================  ====================================
W1    the snapshot and ``ts_hi_o`` take ``hi`` instead of         timestamp compare (in the cycle
      ``hi + c``                                                  after the carry)
W2    compare ``TP > V`` instead of ``TP >= V``                   match compare
W3    the wake OR takes the mask without the attribute gating     wake compare
W4    the periodic step takes the interval as written (0 not as   the timer's assertion
      1)                                                          ``a_adv_step``
W5    a one-shot match does not clear the enable                  comparator register compare
W6    an event clear wins over the event in the same cycle        read data compare (WK_EVT_j read
                                                                  the cycle after)
====  ==========================================================  ====================================

Run: the six tests of ``tests.txt`` in ``make test``. The top-level tests of the timer (through
APB, the policy units' wake path, the system state controller and the interrupt lines) are in the
wake-up timer and debug test plan (:doc:`testplan_wkup_dbg`), with what is not covered yet.
