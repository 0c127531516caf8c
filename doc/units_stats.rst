Statistics unit (arp_stats)
===========================

This section specifies the statistics unit: per power domain, the cycles spent in each state
class, the entries into each class, the counts of DENIED, ABORTED and FAULT results and the
longest transition up and down. It gives the cycle behaviour exactly, so that a reference model
can follow every counter cycle by cycle, then the registers, the ports and the
microarchitecture. Everything runs in aon_clk and is reset by the block's power-on reset only.
Types are in ``arp_pkg``, addresses and reset values in ``arp_reg_pkg``. The unit is disabled at
reset: it counts nothing until software sets STATS_CTRL.EN.

Overview
--------

- Per power domain d, fifteen counters, numbered by the index that ST_SEL takes:

  ======  =====================  =====  ====================================================
  Index   Counter                Bits   Counts
  ======  =====================  =====  ====================================================
  0 - 4   RES[c], c = 0 .. 4     48     counted cycles in state class c (``arp_en_cls_e``:
                                        0 OFF, 1 MEM_RET, 2 FULL_RET, 3 ON_RUN, 4 ON_IDLE)
  5 - 9   ENT[c], c = 0 .. 4     32     entries into class c (index 5 + c)
  10      DENIED                 32     DENIED results
  11      ABORTED                32     ABORTED results
  12      FAULT                  32     FAULT results (entries into FAULT: the pulses that
                                        set PD_FAULT)
  13      LONG_UP                32     longest transition up, in cycles
  14      LONG_DOWN              32     longest transition down, in cycles
  15      (none)                 -      reads zero
  ======  =====================  =====  ====================================================

  Counters 0 to 12 saturate at their top with a flag; 13 and 14 are maxima (they stop at
  2^32 - 1, with no flag).
- The residencies add up to the cycles counted: in every counted cycle exactly one of RES[0] to
  RES[4] of each domain gets one, so RES[0] + ... + RES[4] of d is the number of counted cycles
  since d's last clear (while no residency has saturated).
- Software reads a counter through its domain's block: ST_SEL names the counter, a read of ST_LO
  returns its bits 31:0 and takes a snapshot of its bits 47:32 and its flag, which ST_HI returns.
- STATS_CTRL.FREEZE stops every count of every domain, so that a set of counters read while it
  is set is consistent. A clear (ST_CMD of a domain, STATS_CMD for all) sets a domain's counters
  to zero.
- The counters live in a RAM (``arp_ram_sp``); after reset a hardware walk clears it and
  STATS_STATUS.INIT_DONE rises when it is done. Counting, flushes and reads of the RAM start
  after it. The RAM, the flush that keeps it up to date and the pending counters in flops are
  the microarchitecture's: a read returns the exact count whatever their state.

Definitions
-----------

Cycles are aon_clk cycles; "in cycle t" is the value between the edges that start cycles t and
t + 1; a register loaded at the end of cycle t shows its new value in cycle t + 1. A register
write or read of the unit is its write or read strobe (``arp_sub_req_t`` of range 12, in the
register block's execute stage): a write strobe in cycle t changes the register from cycle t + 1.
Cycle 0 is the first cycle after the power-on reset is released (the first cycle in which
``aon_rst_ni`` is high).

Inputs of domain d in cycle t, from the policy unit's status (``sts_o``, the fields PD_STATUS
shows) and event pulses (``evt_o``, the pulses that set PD_DENY and PD_FAULT):

==============  ====================================================================
Input           Value in cycle t
==============  ====================================================================
``k[d](t)``     state class: ``arp_en_cls(cur_mode, clk_idle)``: OFF, MEM_RET,
                FULL_RET by ``cur_mode``; ``cur_mode`` ON is ON_IDLE when ``clk_idle``
                is 1 (every clock of the domain idle-gated), else ON_RUN
``b[d](t)``     ``busy``: a transition or a fault clear is in progress (the clear's
                device entry and its wait at the sequencer included; a clear written
                during a faulted exit continues the exit's run)
``u[d](t)``     ``tgt_mode > cur_mode`` (numeric order ON > FULL_RET > MEM_RET > OFF)
``ed[d](t)``    ``evt.denied``: a DENIED result (a refused fault clear included)
``ea[d](t)``    ``evt.aborted``: an ABORTED result
``ef[d](t)``    ``evt.fault``: the domain entered FAULT (a FAULT result)
==============  ====================================================================

The settled mode ``cur_mode`` is the old mode while a transition is in progress and the mode
before the fault in FAULT. So a transition's cycles count in the old state until the
transition completes, a domain in FAULT counts in the class its status shows, and the class
changes in the cycle after the policy unit's settled mode (or ``clk_idle``) changes.

Registers of the unit used below: ``EN`` and ``FRZ`` (STATS_CTRL [0] and [1]), ``SEL[d]``
(ST_SEL of d), ``INIT`` (STATS_STATUS [0]).

Cycle behaviour
---------------

The unit follows these rules exactly, for every domain d < NUM_PD. Values after reset are given
with each rule.

1. Input registers. ``C[d](t+1) = k[d](t)``; ``X[d](t+1) = (k[d](t) != C[d](t))``;
   ``B[d](t+1) = b[d](t)``; ``U[d](t+1) = u[d](t)``; ``D[d](t+1) = ed[d](t)``,
   ``A[d](t+1) = ea[d](t)``, ``F[d](t+1) = ef[d](t)``. Reset: ``C[d]`` OFF, the others 0.
   Every rule below uses these registers, so the unit sees the status of cycle t - 1 in cycle t.
2. Initialization. ``INIT(t)`` is 0 in cycles 0 to NUM_PD - 1 and 1 from cycle NUM_PD on (the
   walk writes one RAM word per cycle; Phone: from cycle 24, Bring-up: from cycle 3).
3. Counted cycle. ``G(t) = EN(t) and not FRZ(t) and INIT(t)``. No counter counts in a cycle t
   with ``G(t)`` = 0 (a clear still clears, and the transition duration of rule 7 and the
   snapshots of rule 11 still follow their rules).
4. Clear. ``clr[d](t)`` is 1 in a cycle t with a write strobe of ST_CMD of d with bit 0 set, or
   of STATS_CMD with bit 0 set (every domain). In a cycle with ``clr[d](t)`` = 1, every counter
   of d (indices 0 to 14) and every saturation flag of d are 0 in cycle t + 1, and no increment
   of cycle t is applied to them (the cycle of a clear is not counted). A clear does not change
   the transition duration ``DUR[d]``, its direction, ``SEL[d]`` or the snapshot ``H[d]``.
5. Residency. In a cycle t with ``G(t)`` = 1 and ``clr[d](t)`` = 0: ``RES[C[d](t)]`` of d
   counts one. Each counted cycle counts once, in one class: a change of state, a clear, a
   freeze or a read never loses a counted cycle or counts one twice.
6. Entries and results. In a cycle t with ``G(t)`` = 1 and ``clr[d](t)`` = 0:
   ``ENT[C[d](t)]`` counts one when ``X[d](t)`` = 1 (the class of cycle t differs from that of
   cycle t - 1; a change in a cycle that is not counted is not an entry); DENIED counts one when
   ``D[d](t)``, ABORTED when ``A[d](t)``, FAULT when ``F[d](t)``.
7. Transition duration. ``DUR[d](t+1) = B[d](t) ? min(DUR[d](t) + 1, 2^32 - 1) : 0``; in every
   cycle, whatever ``EN``, ``FRZ`` and ``INIT``. Direction:
   ``UP[d](t+1) = (B[d](t) and DUR[d](t) = 0) ? U[d](t) : UP[d](t)``. Reset: 0. A transition is
   a run of consecutive cycles with ``B[d]`` = 1; its length is the number of those cycles, and
   it is up when the status's target mode was above its settled mode in its first cycle
   (``U[d]`` of that cycle), else down (a target equal to the settled mode, as in a fault clear
   from FAULT at OFF, is down). A deny's rollback or an abort's return is part of the transition
   that started it.
8. Longest. A cycle t with ``B[d](t)`` = 0 and ``DUR[d](t)`` > 0 ends a transition of
   ``DUR[d](t)`` cycles. If ``G(t)`` = 1 and ``clr[d](t)`` = 0, then
   ``LONG_UP(t+1) = max(LONG_UP(t), DUR[d](t))`` when ``UP[d](t)`` = 1, otherwise
   ``LONG_DOWN(t+1) = max(LONG_DOWN(t), DUR[d](t))``. A transition that ends in a cycle that is
   not counted is not recorded; one that started before the unit was enabled, or before a
   clear, is recorded with its whole length.
9. Saturation. Let ``T`` be the number of counts a counter with index 0 to 12 received since
   the last clear of its domain (or reset), without a bound. Its value is ``min(T, MAX)`` and
   its flag is ``T > MAX``, with MAX = 2^48 - 1 for RES, 2^32 - 1 for the others. So a
   saturated counter holds MAX, its flag stays set until a clear, and a count of exactly MAX is
   not saturated. LONG_UP and LONG_DOWN stop at 2^32 - 1 through ``DUR``.
10. Value read. ``V[d][i](t)`` is the value of counter i of d in cycle t (the counts of the
    cycles before t), ``S[d][i](t)`` its flag. A read strobe of ST_LO of d in cycle t returns
    ``V[d][SEL[d](t)](t+1)[31:0]``: the counts up to and including cycle t (index 15: zero).
    Before the walk is done (``INIT(t)`` = 0) it returns zero.
11. Snapshot. With i = ``SEL[d](t)``, a read of ST_LO of d in cycle t loads ``H[d](t+2)`` with
    the flag ``S[d][i](t+1)`` (zero for i = 13 to 15) and the high bits: bits 47:32 of
    ``V[d][i](t+1)`` for i = 0 to 4, zero for any other i; both zero when ``INIT(t)`` = 0. A
    read of ST_HI of d in cycle t returns
    ``H[d](t)``: [15:0] the high bits, [31] the flag. Each domain has its own snapshot. Reset: 0.
    The register block issues at most one read every four cycles, so a read of ST_HI after a
    read of ST_LO always returns that read's snapshot.

Rule 10 is exact whatever the RAM and its flush do: a read in cycle t includes every count up
to cycle t, also while the domain's flush is in flight, in the cycle of a state change, after a
clear in cycle t - 1, and in a frozen cycle. A reference model keeps the architectural counts of
rules 4 to 9 and needs nothing of the flush.

Registers
---------

One 1 KiB unit range at 0x5000 (range 12, ``RANGE_STATS``). Its access classes are decided in
apb_clk (``arp_stats_class``, called by ``arp_unit_class``), as for the other unit ranges.
Addresses of a domain at or above NUM_PD, and offsets not listed, are UNMAPPED.

Attributes (the security split's rules for the registers of the next release, in the form of its
attribute table):

=====================================================  =============================================
Register                                               Attribute
=====================================================  =============================================
block of power domain d: ST_SEL, ST_LO, ST_HI, ST_CMD  PD d
STATS_CTRL, STATS_CMD, STATS_STATUS                    secure only (shared by every domain)
=====================================================  =============================================

So a non-secure master reads and clears only the counters of non-secure domains; freeze,
enable and clear-all are secure. The unit has no interrupt source.

Power domain d at 0x5000 + 0x10 d
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ========  =====  =====  ===========================================================
Offset   Name      Class  Reset  Fields
=======  ========  =====  =====  ===========================================================
0x0      ST_SEL    RW     0      [3:0] counter index (the table of the overview); other bits
                                 read zero
0x4      ST_LO     RO     0      bits 31:0 of the selected counter (rule 10); the read takes
                                 the snapshot (rule 11)
0x8      ST_HI     RO     0      [15:0] bits 47:32 of the snapshot (zero for a 32-bit
                                 counter), [31] its saturation flag (zero for indices 13 to
                                 15), both as at the last ST_LO read of d
0xC      ST_CMD    CMD    -      [0] 1: clear every counter and flag of d (rule 4)
=======  ========  =====  =====  ===========================================================

Globals
~~~~~~~

=======  =============  =====  =====  ======================================================
Offset   Name           Class  Reset  Fields
=======  =============  =====  =====  ======================================================
0x300    STATS_CTRL     RW     0      [0] EN: count; [1] FREEZE: stop every count
0x304    STATS_CMD      CMD    -      [0] 1: clear every counter of every domain
0x308    STATS_STATUS   RO     0      [0] INIT_DONE (rule 2), [1] counting (``G``)
=======  =============  =====  =====  ======================================================

Byte enables are honoured on the RW registers. A counter's two words are read as ST_LO then
ST_HI; a consistent set of several counters is read with FREEZE set (set it, read, clear it:
the cycles in between are not counted).

Ports
-----

``arp_stats`` (one instance, in ``arp_pmu_top``):

===============  ===  ==========================  ==========================================
Port             Dir  Type                        Connection
===============  ===  ==========================  ==========================================
``sub_req_i``    in   ``arp_sub_req_t``           register block, range 12
``sub_rsp_o``    out  ``arp_sub_rsp_t``           register block; ``evt`` zero
``pd_sts_i``     in   ``arp_pd_sts_t [NUM_PD]``   policy units' ``sts_o`` (``cur_mode``,
                                                  ``tgt_mode``, ``busy``, ``clk_idle``)
``pd_evt_i``     in   ``arp_pd_evt_t [NUM_PD]``   policy units' ``evt_o`` (``denied``,
                                                  ``aborted``, ``fault``)
===============  ===  ==========================  ==========================================

Parameter: ``NUM_PD`` (1 to 32), checked at elaboration. The unit drives nothing but its range.

Microarchitecture
-----------------

Modules (``rtl/stats/``):

=====================  ===========================================================================
Module                 Function
=====================  ===========================================================================
``arp_stats``          the unit: input registers (rule 1), counted cycle, clear requests, the
                       modules below and the RAM
``arp_stats_pend``     one domain's pending counters (the counts since its last flush) and its
                       transition duration, direction and longest values (rules 7 and 8)
``arp_stats_sched``    the RAM port: clear walk, round-robin flush issue, the flush's stages and
                       the priority of a read's access
``arp_stats_flush``    the flush datapath (read-modify-write) and the read's value (rule 10)
``arp_stats_regs``     the range's registers, snapshots, read data and response
=====================  ===========================================================================

Storage. Counters 0 to 12 of domain d are one RAM word of 509 bits (``arp_ram_sp``, NUM_PD words):
RES[c] at bits [48c+47:48c], counter 5 + j (j = 0 to 7) at [240+32j+31:240+32j], the flag of
counter i at bit 496 + i. Phone: 24 words of 509 bits, over the wrapper's 4,096 bits, so eight
columns of the 128 x 64 macro (one row); Bring-up: 3 x 509 = 1,527 bits, in flops by the
wrapper's rule. LONG_UP, LONG_DOWN, the duration and the direction are flops.

Pending counters. Per domain, thirteen counters ``P[d][i]`` of PEND_W bits, one per RAM counter:
the counts since the domain's last flush issue (the counts of rules 5 and 6 go there, never to
the RAM directly). PEND_W = clog2(6 NUM_PD + 1): Phone 8, Bring-up 5. In a cycle t:
``P[d][i](t+1) = clr[d](t) ? 0 : (issue of d in t ? 0 : P[d][i](t)) + inc[d][i](t)``, with
``inc`` the count of rules 5 and 6 in cycle t. So the counts of the issue cycle go to the new
pending set, and a flush takes exactly the counts of the cycles before its issue.

RAM port. One access a cycle, in this priority: (1) the clear walk, in cycles 0 to NUM_PD - 1
(a zero write of word t in cycle t); (2) a read strobe of ST_LO with ``INIT`` = 1 (every such
read takes the port in its own cycle, whatever the counter selected); (3) the write of the flush
in flight; (4) a flush issue (a read). The flush of one domain is a pipeline of four stages:

::

   ISSUE (cycle i)     ADD (i+1)                    INC (i+2)                  WR (i+3, or later)
   RAM read of word d  RAM data, or zero (clear);   high 16 bits + carry of    RAM write of word d
   P[d] -> FP, d ->    32-bit adds: each counter's  each RES; saturation;      from the write
   FD, clear -> FZ;    low bits + FP[i], carry;     write data register        register; waits
   P[d] restarts       RES high bits, flags -> A1   (509 bits)                 while a read takes
                                                                               the port

Issue: in a cycle with the pipeline empty (no flush in ADD, INC or WR) and ``INIT`` set, the
round-robin domain Q is issued when it has a pending count other than zero and no read takes the
port, and passed over (no RAM access, whatever the reads) when it has none; in both cases Q moves
to Q + 1 (0 after NUM_PD - 1). So the unit makes no RAM access while it counts nothing (after
reset, while disabled or frozen, once the pending counts are flushed) but the walk and the reads.
Hazard rule: a flush issues only into an empty pipeline, so its RAM read always follows the
previous flush's write, a domain is never flushed twice in flight, and no flush result is
forwarded. The adds
never exceed 32 bits in a cycle: a RES counter's low 32 bits add the pending count in ADD, its
high 16 bits add the carry in INC; its saturation is seen in ADD as the carry with the high bits
all ones (or the flag already set), so the flush writes MAX with the flag.

Counter bound. With reads at least two cycles apart (the register block issues one every four
cycles at most; an assertion of the unit checks two), a step of the round robin takes at most six
cycles (a flush: a read delaying the issue, ADD, INC, a read delaying the write, the write; a
domain passed over: one cycle), so a domain takes a step at least once every 6 NUM_PD cycles and
a pending counter holds at most 6 NUM_PD. A SymbiYosys proof (``dv/formal/fv_stats_pend``) shows
that no pending counter ever increments at its maximum and none exceeds 6 NUM_PD, under any read,
clear, counting and status traffic allowed by the two-cycle rule, at 3 domains (Bring-up), 1 and
24 (Phone); a bounded cover reaches a pending count of exactly 6 NUM_PD at 3 domains, so the bound
is tight. The same properties are concurrent SVA run in a Verilator bench (``fv_stats_pend_s1``,
``_s2``), whose adversarial reader drives a counter to the bound.

Clear and a flush in flight. A clear of d sets ``P[d]`` to zero and the domain's clear request
``Z[d]``; the next flush issue of d takes ``Z[d]`` into FZ (and clears it, unless a clear comes
in that cycle again) and adds its pending counts to zero instead of the RAM word. A flush of d
in flight at a clear writes its old sum, which the next flush of d ignores. So a clear needs no
RAM access, and its interaction with a flush in flight is invisible.

Read value (rule 10). A read of ST_LO of d in cycle t reads word d of the RAM in cycle t; in
cycle t + 1 the unit forms, for the selected counter i: the base (zero when ``Z[d]`` is set or
when the flush in flight is of d with FZ set; the RAM word otherwise), plus FP[i] when the flush
in flight (in INC or WR in cycle t + 1, so issued before t and not yet written when the RAM was
read) is of d and ``Z[d]`` is clear, plus ``P[d][i](t+1)``. The sum is one 32-bit add of the
base's low bits and the two small counts (summed first, in parallel with the RAM access), with
the saturation of rule 9 from the carry, the base's high bits and its flag. Its low 32 bits are
the range's read data in cycle t + 1 (combinational from the RAM's output); the high bits, the
carry and the flag load the snapshot at the end of cycle t + 1, and a read of ST_HI adds the
carry to the high bits (a 16-bit increment) when its data is loaded.

Flops at Phone (24 domains), about: pending counters 2,500, transition durations and longest
values 2,330, input registers 220, selects and snapshots 530, flush pipeline 1,140: some 6,700
flops and eight macro tiles.

Timing at aon_clk 5 ns (slow-corner estimates from the figures of the synthesis notes: a 32-bit
add about 1.1 ns): the issue (a NUM_PD-way select of 13 pending counters), ADD (the RAM's
output, a zero select and thirteen 32-bit adds in parallel), INC (five 16-bit increments and the
saturation selects), the read path (the RAM's output, a 13-way field select, one 32-bit add, the
saturation select, then the register block's stage 2), the duration counters (a 32-bit
increment each).

Assertions and cover points
---------------------------

Assertions: one RAM access a cycle and never during a walk but the walk's; a flush issue only into
an empty pipeline and only after the walk; the write stage only for the domain issued; reads of
the range at least two cycles apart; no pending counter increments at its maximum; ST_SEL within
four bits; known values on every output. Cover points: a read of d with the flush of d in each of
ADD, INC and WR; a read while the write is held; a clear with the flush of d in flight; a RES
saturation in a flush.

What was run
------------

Verilator ``--lint-only -Wall`` (with ``lint/verilator.vlt``) and slang of ``arp_stats`` alone at 1,
3, 24 and 32 domains and of both configurations; the Yosys elaboration check of both
configurations (Phone with the macro's Liberty file read as a black box, see below); the Verible
format check and the column check. The proof ``dv/formal/fv_stats_pend.sby``: tasks ``prove``
(3 domains, 2 s), ``prove_pd1`` (1 s) and ``prove_pd24`` (197 s) pass by k-induction at depth 4,
and ``cover`` reaches every cover point (a pending count at 6 NUM_PD in step 26); with PEND_W one
bit narrower the proof fails, and so does the bench. The bench ``fv_stats_pend_s1`` and ``_s2``
(40,000 cycles each) passes with every cover hit.

A designer's smoke simulation outside the repository, not a test of this section: ``arp_stats``
alone with random status, result pulses, counted cycles, clears, freezes, selects and reads
(reads two and four cycles apart), against a cycle model written from the rules above, comparing
every read's data: two seeds of 200,000 cycles each at 1 and 24 domains with reads two cycles
apart and at 3 domains with reads two and four cycles apart (at 3 domains and two cycles, some
46,000 reads a run, about 1,750 of them with the read domain's flush in INC, 2,900 in WR, and
4,600 writes held by a read), with saturation reached by deposits near the top in the RAM at 1
and 3 domains: no mismatch and no assertion failure. A planted fault on a copy (the in-flight
flush's count left out of the read value) gave 50 mismatches in 20,000 cycles. A Bring-up smoke
at the top level through APB (status, enable, a residency read twice 1,000 cycles apart, the
select, a non-secure read of a secure domain and of STATS_CTRL, a clear, a freeze, unmapped
addresses) passed. The Phone size ran with a behavioural stand-in of the macro written for the
smoke (the project's model of the macro is not part of this landing). The existing top-level
tests ``top_reset_bringup``, ``top_apb_bringup``, ``top_sec_map_bringup``,
``top_sec_irq_bringup``, ``top_random_bringup_s1`` and ``top_reset_phone`` (with that stand-in)
pass with the unit wired in and idle; none of them accesses range 12. The unit's tests are written
separately, from this section. Synthesis of the unit has not been run: the timing figures of the
microarchitecture section are estimates.
