Energy counters and budget throttling (arp_energy)
==================================================

This section specifies the energy unit: per power domain an energy counter that adds the domain's
present power weight in every aon_clk cycle, and per DVFS domain a budget throttle that lowers and
raises a cap on the operating point from the energy of a group of power domains over a window. It
gives the cycle behaviour exactly, so that a reference model can follow the counters cycle by
cycle, then the registers, the ports and the microarchitecture. Everything runs in aon_clk and is
reset by the block's power-on reset only. Types are in ``arp_pkg``, addresses and reset values in
``arp_reg_pkg``.

Overview
--------

- Per power domain d: five weights from registers, one per state class (ON running, ON with every
  clock idle-gated, MEM_RET, FULL_RET, OFF). The present weight ``pw[d]`` is the weight of the
  domain's present class; for a domain whose clocks belong to a DVFS domain, the two ON weights
  are scaled by the power factor of that DVFS domain's present operating point. A 48-bit counter
  adds ``pw[d]`` in every cycle (no sampling), saturating, with a saturation flag, cleared by
  command, read as two words with a snapshot taken at the low word's read. The counters count
  from reset; there is no enable (weights of zero stop a domain's count).
- One shared, pipelined 16 x 16 multiplier computes the scaled weights. A domain's present weight
  is recomputed only when its class, its DVFS domain's operating point, one of its weight
  registers or one of its DVFS domain's power-factor registers changes; the domains waiting for a
  recompute are served one per cycle in round-robin order. Until the new value is written the
  previous present weight goes on being added. The latency is bounded and stated below.
- Per DVFS domain k: when enabled, windows of 2^w cycles follow one another; the energy of the
  budget group (a register of power domains) over each window is compared with the budget. Above
  the budget, the throttle cap drops to one point below the lower of the cap and the DVFS
  controller's requested index (never below a floor) and an event is raised; below the release
  level for the programmed number of consecutive windows, it rises one point. The DVFS
  controller's cap input is the lower of the thermal manager's cap and the throttle cap; the
  thermal emergency still forces point 0 (the DVFS controller applies it above every cap).

Definitions
-----------

State class of a power domain (``arp_en_cls_e``), from the domain's status at the policy unit's
status port (``sts_o``: the settled mode ``cur_mode`` and the clock-gated idle bit ``clk_idle``,
the fields PD_STATUS shows at [1:0] and [12]):

=========  =====  ===============================================================
Class      Code   Condition
=========  =====  ===============================================================
OFF        0      ``cur_mode`` OFF
MEM_RET    1      ``cur_mode`` MEM_RET
FULL_RET   2      ``cur_mode`` FULL_RET
ON_RUN     3      ``cur_mode`` ON and ``clk_idle`` 0
ON_IDLE    4      ``cur_mode`` ON and ``clk_idle`` 1 (every clock of the domain idle-gated)
=========  =====  ===============================================================

The settled mode is the old mode while a transition is in progress, so a domain counts at its old
class until its transition completes, and a domain in FAULT counts at the mode its status shows.

DVFS domain of a power domain: power domain d belongs to DVFS domain k when at least one clock c
of the topology tables has ``CLK_PD[c] = d`` and ``CLK_DVFS[c] = k``. Every clock of a power domain
that is in a DVFS domain must be in the same one (checked at elaboration); a power domain with no
such clock has no DVFS domain, and its weights are never scaled. Phone: domains 0 to 7 belong to
DVFS domain ``d / 2``; Bring-up: domains 0 and 1 belong to DVFS domain 0.

Operating point of DVFS domain k: ``p[k]`` = the higher of the voltage point and the frequency
point at the DVFS controller's status port (``sts_o.volt_opp``, ``sts_o.freq_opp``, the fields
DVFS_STATUS shows at [7:4] and [3:0]). Voltage rises before frequency and frequency falls before
voltage, so the higher of the two is the point of higher power during a step in either direction.

Power factor: per DVFS domain k and point i < NUM_OPP, a 16-bit unsigned factor ``PF[k][i]`` with
8 fraction bits (0x0100 is 1.0), in the EB_PF registers (second energy range, below).

Scaled weight: for weight ``W`` (16 bits) and factor ``F`` (16 bits), ``floor(W x F / 256)``, 24
bits (at most 0xFFFE00). A factor of 0x0100 gives ``W`` unchanged.

Cycle behaviour of the counters
-------------------------------

Cycles are aon_clk cycles; "in cycle t" is the value between the edges that start cycles t and
t + 1; a register loaded at the end of cycle t shows its new value in cycle t + 1. A register
write or read of the unit is its write or read strobe (``arp_sub_req_t`` of the unit's range, in
the register block's execute stage): a write strobe in cycle t changes the register from cycle
t + 1. The unit follows these rules exactly, for every domain d < NUM_PD and DVFS domain
k < NUM_DVFS; the values after reset are given with each.

1. Input registers. ``C[d](t+1) = cls[d](t)``, the class from the status port in cycle t;
   ``P[k](t+1) = p[k](t)``. Reset: ``C[d]`` OFF, ``P[k]`` 0.
2. Change. ``x[d](t)`` is true when, in cycle t: ``cls[d](t) != C[d](t)``; or d belongs to DVFS
   domain k and ``p[k](t) != P[k](t)``; or there is a write strobe to EN_W_ON, EN_W_RET or EN_W_OFF
   of d (whatever the data and byte enables); or d belongs to DVFS domain k and there is a write
   strobe to an EB_PF register of k.
3. Pending. ``R[d](t+1) = (R[d](t) and not (an issue of d in cycle t)) or x[d](t)``. Reset 0.
4. Issue. In a cycle t in which some ``R[d](t)`` is 1, exactly one domain is issued: the first d
   with ``R[d](t)`` = 1 in the order ``Q(t), Q(t)+1, ..., NUM_PD-1, 0, ..., Q(t)-1``, and
   ``Q(t+1)`` is that d plus one (0 after NUM_PD - 1). In a cycle with no pending domain nothing
   is issued and ``Q`` holds. Reset: ``Q`` = 0.
5. Operands of an issue of d in cycle t, all values of cycle t: ``W`` = the weight register field
   of d for class ``C[d](t)``; ``F`` = ``PF[k][P[k](t)]`` when d belongs to DVFS domain k and
   ``C[d](t)`` is ON_RUN or ON_IDLE, otherwise 0x0100.
6. Write-back. An issue of d in cycle t gives ``pw[d](t+3) = floor(W x F / 256)``; ``pw[d]``
   changes at no other time. Reset: ``pw[d]`` = 0 (the OFF weight's reset value, and every domain
   resets OFF).
7. Counter. ``E[d]`` (48 bits) and the saturation flag ``S[d]``: a clear (EN_CMD of d written with
   bit 0 set) in cycle t gives ``E[d](t+1) = 0`` and ``S[d](t+1) = 0``; otherwise
   ``E[d](t+1) = min(E[d](t) + pw[d](t), 2^48 - 1)`` and ``S[d](t+1) = S[d](t) or
   (E[d](t) + pw[d](t) > 2^48 - 1)``. So the weight added in cycle t is ``pw[d](t)``, the weight of
   the cycle of a clear is not counted, and a saturated counter holds 2^48 - 1 until cleared.
   Reset: 0.
8. Reads. A read of EN_CNT_LO of d in cycle t returns ``E[d](t)[31:0]`` and loads the snapshot
   ``H[d](t+1) = {S[d](t), E[d](t)[47:32]}``. A read of EN_CNT_HI of d in cycle t returns
   ``H[d](t)``: [15:0] counter bits 47:32 and [31] the saturation flag, both as they were at the
   last EN_CNT_LO read of d. Each domain has its own snapshot; a clear does not change it. Reset:
   ``H[d]`` = 0. A read of EN_PW in cycle t returns ``pw[d](t)``, ``C[d](t)`` and the pending flag
   (``R[d](t)``, or d issued in cycle t - 1 or t - 2).

Latency. Round-robin issue serves a pending domain within NUM_PD cycles: at most NUM_PD - 1 other
domains are issued before it, since each issue moves ``Q`` past the issued domain. So for a
change with ``x[d](t)`` true, the issue that takes it is in a cycle i with t + 1 <= i <= t + NUM_PD,
and the new present weight is added from cycle i + 3 on: from cycle t + 4 at the earliest and
t + NUM_PD + 3 at the latest (Phone t + 27, Bring-up t + 6). In the cycles before, the present
weight written last goes on being added. A change that arrives while an issue of the same domain
is in the pipeline makes the domain pending again; results are written in issue order, so the last
issue's operands win.

Cycle behaviour of the budget throttle
--------------------------------------

Per DVFS domain k, with the fields of EB_CTRL: enable ``en``, window exponent ``WIN``, floor
``FLOOR``, release windows ``NREL``; and EB_GROUP (``G``), EB_BUDGET (``B``), EB_RELEASE (``L``).
The throttle cap ``T[k]`` and the release count ``N[k]`` are the throttle's state.

1. Disabled. In a cycle t with ``en(t)`` = 0: ``T[k](t+1) = NUM_OPP - 1`` (no throttling),
   ``N[k](t+1) = 0``, no window runs and every window in progress or awaiting its decision is
   abandoned (no decision, no event). Reset: ``en`` = 0, ``T`` = NUM_OPP - 1, ``N`` = 0.
2. Windows. A cycle t is the first cycle of a window when ``en(t)`` = 1 and either ``en(t-1)`` = 0
   or cycle t - 1 was the last cycle of a window. The window
   that starts in cycle T0 has the exponent ``w = min(24, max(4, WIN(T0)))`` and covers the cycles
   T0 to T0 + 2^w - 1; a write of WIN takes effect at the next window's start.
3. Window energy. ``EW = sum over u from T0 to T0 + 2^w - 1 of (sum over d < NUM_PD with
   G(u)[d] = 1 of pw[d](u))``: the present weights added to the counters in those cycles, of the
   domains in the group in each cycle (a group write takes effect in the cycle after its strobe).
   The window energy does not depend on the counters: a counter clear or saturation does not
   change it.
4. Last-window register. With U = T0 + 2^w - 1 the window's last cycle, if ``en`` is 1 in every
   cycle from T0 to U + 2, EB_LAST (53 bits) shows ``EW`` from cycle U + 3 on; a read of
   EB_LAST_LO in cycle t returns EB_LAST[31:0] of cycle t and snapshots EB_LAST[52:32], which
   EB_LAST_HI returns (as the counters' snapshot). Reset: 0.
5. Decision. If ``en`` is 1 in every cycle from T0 to U + 3, the window's decision is made in
   cycle U + 3 and its results show from cycle U + 4, with the register values of cycle U + 3
   (B, L, FLOOR, NREL, ``T[k](U+3)``, ``N[k](U+3)``) and the window's w:

   - ``f = min(FLOOR, NUM_OPP - 1)``, ``n = max(NREL, 1)``;
   - over: ``EW > B x 2^w``; under: ``EW < L x 2^w`` (compared exactly, 56 bits; B and L are
     average weights per cycle, so they do not depend on w);
   - over: ``T' = max(f, min(T, R) - 1)``, with ``R`` the DVFS controller's requested index in
     cycle U + 3 (the point software or the governor asked for, before any cap; ``min(T, R) - 1``
     is 0 when ``min(T, R)`` is 0); ``N' = 0``; event LOWERED when ``T' < T``, otherwise event
     FLOOR (over the budget and not lowered);
   - else under and ``N + 1 >= n``: ``T' = max(f, min(NUM_OPP - 1, T + 1))``, ``N' = 0``; event
     RAISED when ``T' > T``;
   - else under: ``T' = max(f, T)``, ``N' = N + 1``;
   - else (neither): ``T' = max(f, T)``, ``N' = 0``.

   Over wins when a release level above the budget makes both true. EB_STATUS keeps the over and
   under flags of the last decision.
6. Events. An event of a decision sets its EB_EVT bit in cycle U + 4 (write one to clear; an event
   in the cycle of a clear stays set) and pulses the range's interrupt event bit k in cycle U + 4,
   which sets IRQ_RAW bit 19 (ENERGY) one cycle later.
7. Cap. The unit's cap output to DVFS domain k's controller is ``min(thermal cap[k], T[k])`` in
   every cycle (combinational from the thermal manager's cap flop and the throttle cap flop), so a
   new throttle cap is at the DVFS controller in cycle U + 4 and takes effect at its next step.
   The DVFS controller's effective target stays ``emerg ? 0 : min(requested, cap)``, so the
   emergency wins over both caps, and DVFS_STATUS's capped bit shows either cap.

The throttle cap starts at NUM_OPP - 1. A lowering takes it one point below the lower of the cap
and the requested index, so a domain requesting point i while the cap is above it is capped at
``max(f, i - 1)`` by the decision of the first window over the budget, and slowed in the window
after that one. Each further window over the budget lowers the cap one point more; a raise moves
it one point per release, as before.

Registers
---------

Two 1 KiB unit ranges: the energy range at 0x3C00 (per power domain) and the second energy range
at 0x4000 (per DVFS domain). Their access classes are decided in apb_clk (``arp_energy_class``,
``arp_energy2_class``, called by ``arp_reg_class``), as for the other unit ranges. Addresses of a
domain or DVFS domain at or above the configured count, offsets not listed and EB_PF words past the
table are UNMAPPED.

Attributes (the security split's rules for the registers of the next release, in the form of its
attribute table):

+-------------------------------------------+-----------------------------------------------+
| Register                                  | Attribute                                     |
+===========================================+===============================================+
| block of power domain d in the energy     | PD d                                          |
| range: EN_CNT_LO, EN_CNT_HI, EN_W_ON,     |                                               |
| EN_W_RET, EN_W_OFF, EN_CMD, EN_PW         |                                               |
+-------------------------------------------+-----------------------------------------------+
| block of DVFS domain k in the second      | DVFS k (EB_GROUP may name domains of either   |
| energy range: EB_CTRL, EB_GROUP,          | attribute; EB_LAST shows their energy to DVFS |
| EB_BUDGET, EB_RELEASE, EB_STATUS, EB_EVT, | domain k's owner)                             |
| EB_LAST_LO, EB_LAST_HI, EB_PF_j           |                                               |
+-------------------------------------------+-----------------------------------------------+

The window energy in EB_LAST is derived from the group's present weights, so secure software keeps
a secure domain out of the group of a non-secure DVFS domain if its energy is not to be seen. The
interrupt source ENERGY has one instance per DVFS domain: bit k of the second range's ``evt``.

Energy range (0x3C00): power domain d at 0x3C00 + 0x20 d
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ===========  =====  ===========  ============================================================
Offset   Name         Class  Reset        Fields
=======  ===========  =====  ===========  ============================================================
0x00     EN_CNT_LO    RO     0            counter bits 31:0; a read takes the snapshot of the high
                                          word (rule 8)
0x04     EN_CNT_HI    RO     0            [15:0] counter bits 47:32, [31] saturated, both of the
                                          snapshot taken at the last EN_CNT_LO read
0x08     EN_W_ON      RW     0x00400100   [15:0] ON_RUN weight, [31:16] ON_IDLE weight
0x0C     EN_W_RET     RW     0x00100004   [15:0] MEM_RET weight, [31:16] FULL_RET weight
0x10     EN_W_OFF     RW     0            [15:0] OFF weight
0x14     EN_CMD       CMD    -            [0] 1: clear the counter and its saturation flag
0x18     EN_PW        RO     0            [23:0] present weight ``pw``, [26:24] registered class
                                          ``C`` (``arp_en_cls_e``), [28] recompute pending
=======  ===========  =====  ===========  ============================================================

Weights are energy units per aon_clk cycle. Byte enables are honoured on the RW registers.

Second energy range (0x4000): DVFS domain k at 0x4000 + 0x80 k
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ============  =====  ===========  ===========================================================
Offset   Name          Class  Reset        Fields
=======  ============  =====  ===========  ===========================================================
0x00     EB_CTRL       RW     0x01001000   [0] enable, [12:8] window exponent WIN (2^w cycles, w =
                                           WIN clamped to 4 .. 24), [19:16] floor point, [27:24]
                                           release windows NREL (0 acts as 1)
0x04     EB_GROUP      RW     topology     bit d: power domain d is in the budget group; reset: the
                                           domains that belong to DVFS domain k
0x08     EB_BUDGET     RW     0xFFFFFFFF   [31:0] budget B, average weight per cycle over a window
0x0C     EB_RELEASE    RW     0            [31:0] release level L, average weight per cycle
0x10     EB_STATUS     RO     see text     [3:0] throttle cap T, [11:8] release count N, [16]
                                           enabled, [17] last decision over, [18] last decision
                                           under
0x14     EB_EVT        W1C    0            [0] LOWERED, [1] FLOOR (over the budget, not lowered),
                                           [2] RAISED
0x18     EB_LAST_LO    RO     0            window energy of the last window, bits 31:0; a read takes
                                           the snapshot of bits 52:32
0x1C     EB_LAST_HI    RO     0            [20:0] bits 52:32 of the snapshot
0x20+4j  EB_PF_j       RW     0x01000100   point 2j < NUM_OPP: [15:0] power factor of point 2j,
                                           [31:16] of point 2j + 1 (zero and not written when
                                           2j + 1 >= NUM_OPP); 8 fraction bits, 0x0100 = 1.0
=======  ============  =====  ===========  ===========================================================

EB_STATUS reset: cap ``NUM_OPP - 1``, everything else 0. Writable fields are stored as written
(EB_CTRL bits other than its fields read zero; EB_GROUP bits at or above NUM_PD read zero); the
clamps of WIN, FLOOR and NREL apply where they are used. Byte enables are honoured.

Interrupt: IRQ_RAW bit 19 (ENERGY) is set when any EB_EVT bit is set by a decision.

Ports
-----

``arp_energy`` (one instance, in ``arp_pmu_top``):

=================  ===  ==========================================  ====================================
Port               Dir  Type                                        Connection
=================  ===  ==========================================  ====================================
``sub_req_i``      in   ``arp_sub_req_t [2]``                       register block: [0] energy range,
                                                                    [1] second energy range
``sub_rsp_o``      out  ``arp_sub_rsp_t [2]``                       register block; [1].evt[k]: event
                                                                    of DVFS domain k; [0].evt zero
``pd_sts_i``       in   ``arp_pd_sts_t [NUM_PD]``                   policy units' ``sts_o``
                                                                    (``cur_mode``, ``clk_idle``)
``dvfs_sts_i``     in   ``arp_dvfs_sts_t [NUM_DVFS]``               DVFS controllers' ``sts_o``
                                                                    (``volt_opp``, ``freq_opp``)
``req_opp_i``      in   ``[NUM_DVFS][OPP_W]``                       DVFS controllers' requested
                                                                    index ``sts_o.req_opp`` (a
                                                                    flop of the controller), R
                                                                    of the throttle's decision
``th_cap_i``       in   ``[NUM_DVFS][OPP_W]``                       thermal manager's caps
``cap_o``          out  ``[NUM_DVFS][OPP_W]``                       DVFS controllers' ``cap_i``: the
                                                                    lower of the two caps
=================  ===  ==========================================  ====================================

Parameters: ``NUM_PD`` (1 to 32), ``NUM_DVFS`` (1 to 4), ``NUM_OPP`` (2 to 16), ``NUM_CLK``,
``CLK_PD`` and ``CLK_DVFS`` (the top level's topology tables); each checked at elaboration, with
the rule that a power domain's clocks are in at most one DVFS domain.

Microarchitecture
-----------------

Modules (``rtl/energy/``):

=====================  ===========================================================================
Module                 Function
=====================  ===========================================================================
``arp_energy``         the unit: input registers (rule 1), change detection (rule 2), the cap
                       combination, and the modules below
``arp_energy_wupd``    scaled-weight update: pending flags, round-robin issue, operand muxes, the
                       shared multiplier pipeline and the present-weight registers
``arp_energy_acc``     the counters: per domain a split 48-bit accumulator with clear and
                       saturation, the architectural value for reads
``arp_energy_thr``     one DVFS domain's budget throttle: group sum, window, window energy,
                       decision, throttle cap, events
``arp_energy_regs``    register file of both ranges: weights, power factors, budget registers,
                       commands, snapshots, events, read data
=====================  ===========================================================================

Scaled-weight pipeline (one shared multiplier, one issue per cycle)::

   cycle i        i+1                  i+2                     i+3
   issue:         multiply:            write-back:             pw[d] in use
   round robin    a_q x b_q (16 x 16)  p_q[31:8] -> pw[d]      (added to the counter)
   over R[d],     -> p_q (32 bits)     (enable of d only)
   operand mux
   -> a_q, b_q, id

The issue cycle holds the round-robin search (a find-first over NUM_PD pending bits from the
pointer), the per-domain weight select by class (5:1, 16 bits), the AND-OR mux of the issued
domain's weight, and the power factor of its DVFS domain (16:1 by the registered point, per DVFS
domain, then the domain's DVFS domain, a constant). The multiply has a cycle of its own (about
1.5 ns at the slow corner); the write-back fans the 24-bit product out to every present-weight
register, loaded only for the issued domain. A multiplier per domain is never built; there is no
divide (the scale is a fixed 8-bit shift).

Counters: the 48-bit sum is split at bit 24. The low 24 bits add ``pw`` in every cycle and
register their carry; the high 24 bits add that carry in the next cycle (an incrementer). So the
counter is ``E = (hi + c) x 2^24 + lo`` at all times; the read path and the snapshot form it
after the domain mux (a 24-bit increment), and the saturation of rule 7 is seen exactly in the
cycle in which ``hi`` is all ones and the carry is set, the first cycle in which the true sum
exceeds 2^48 - 1. No add is wider than 24 bits in a cycle.

Budget throttle, per DVFS domain: the group sum of rule 3 is an adder tree over the masked
present weights (NUM_PD inputs of 24 bits), registered after its first two levels (partial sums of
four domains) and at its output (29 bits); the window energy register (53 bits) adds the
registered sum. The window position counter runs on the cycles of the present weights, and its
first and last flags travel with the sums through the two registers, so that the sum of the
window's last cycle reaches the window energy adder in cycle U + 2: EB_LAST is loaded at the end
of U + 2, the compare with ``B x 2^w`` and ``L x 2^w`` (a shift by w of 4 to 24 and two 56-bit
compares) is made in U + 3 from EB_LAST, and the throttle cap, release count, status flags and
events are loaded at the end of U + 3. The lowering's base ``min(T, R)`` is a 4-bit compare and
mux of the cap flop and the controller's requested-index flop (``req_opp_i``, read in U + 3),
followed by the decrement and the floor compare: a few gate levels beside the 56-bit compare,
which it does not follow.

Flops at Phone (24 domains, 4 DVFS domains, 16 points), about: counters 1,250, snapshots 410,
present weights and classes 650, weights 1,920, power factors 1,020, throttles 4 x 420, budget
registers 4 x 100: some 7,300 flops, no RAM.

Timing at aon_clk 5 ns (slow-corner estimates from the figures of the synthesis notes: a 32-bit add
about 1.1 ns, a 16 x 16 multiply about 1.5 ns): the issue cycle (a 24-bit find-first and a
24-way AND-OR, about 1.5 ns), the multiply (1.5 ns), the 24-bit counter add with its carry, clear
and saturation muxes (under 1.5 ns), the two tree stages (two and three adder levels, under 3 ns),
the 53-bit window add (under 2 ns), the decision (a shift and a 56-bit compare, under 2.5 ns), the
read path (a 24-way mux of the counter parts, a 24-bit increment and the word select, under
2.5 ns).

Assertions and cover points
---------------------------

Assertions: at most one issue per cycle, only of a pending domain; a pending domain is issued within
NUM_PD cycles; the pipeline's valid flags and domain indices follow the issue (a write-back only for
the domain issued three cycles before); a present weight changes only at a write-back; the counter
never decreases except at a clear and holds at 2^48 - 1 once saturated; the throttle cap stays
within ``f`` to NUM_OPP - 1 after a decision and at NUM_OPP - 1 while disabled; a decision lowers it
to no lower than ``min(T, R) - 1``, an over decision leaves it at or below ``min(T, R)`` unless the
floor holds it there, a decision raises it by at most one point or to the floor, and it holds
between decisions; the cap output is at or below both caps; no register access is a read and a write
at once; only writable registers are written and only mapped ones read; known values on every
output. Cover points: each decision kind (lowered, over at the floor, raised, under at the top,
under counting, neither), a lowering by more than one point (from a requested index below the cap),
an over decision with the requested index at 0, a window abandoned by a disable, a recompute that
makes a domain pending while its issue is in the pipeline, every domain pending at once, a counter
saturation.

What was run
------------

Verilator ``--lint-only -Wall`` (with ``lint/verilator.vlt``) of ``arp_energy`` alone at Phone
size (24 domains, 4 DVFS domains, 16 points) and, through ``make lint``, of both configurations;
slang on both configurations; ``make elab``; the Verible format check. A designer's smoke
simulation outside the repository (random status changes of every domain and operating point,
random weight, power-factor, clear, budget and window writes, reads of every read-only register)
against a cycle model written from the rules above, comparing every present weight, counter,
saturation flag, throttle cap, release count, window energy, event register, cap output and read
value in every cycle: three seeds of 200,000 cycles at 5 domains, 2 DVFS domains and 4 points
(some 36,000 reads, 2,100 cap drops, 26,800 decisions over the budget at the floor and 520 rises)
and two seeds of 100,000 cycles at 24 domains, 4 DVFS domains and 16 points, with no mismatch and
no assertion failure. The Phone-size run found the cap-step assertion wrapping at point 15 (a
checker error, not a design error), since corrected. These are
not tests of the specification; the unit's tests are written separately, from the specification.
The top-level tests run before landing are named in the landing's report. Synthesis of the unit
has not been run: the timing figures of the microarchitecture section are estimates.

The lowering from the requested index (rule 5's ``min(T, R)``): ``make lint`` and ``make elab`` of
both configurations and the top-level tests named in the landing's report, with the throttle
disabled (its reset state), and a smoke simulation of ``arp_energy_thr`` alone outside the
repository (a constant group weight above the budget, the requested index and floor moved by the
bench, 8 points): from NUM_OPP - 1 with the requested index at 1 the first decision over the budget
took the cap to 0, and with the floor at 2 to 2; a requested index at the cap lowered it one point
as before. This is not a test of the specification.
