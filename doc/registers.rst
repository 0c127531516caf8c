Registers
=========

APB4, 32-bit data, 16-bit byte address (bits [1:0] ignored). ``arp_reg_pkg`` holds the map; the C
header ``sw/arp_pmu_regs.h`` matches it.

Access classes
--------------

The APB slave decides the class from the address alone, in apb_clk (``arp_reg_class``).

=============  ====================================================================================
Class          Behaviour
=============  ====================================================================================
UNMAPPED       PSLVERR in the access phase, no wait state, no effect. Any address not listed below
               or in the unit ranges' maps, a per-domain, per-clock, per-reset-domain, per-PLL,
               per-DVFS-domain, per-point or per-sensor address past the configured count, and a
               whole unit range while the release does not serve it (see "Unit ranges").
RW             Posted write: PREADY high in the first access cycle while the command FIFO has
               room; byte enables honoured. Read returns the value.
RO             Write: PSLVERR, no effect. Read returns the value.
W1C            Posted write, ones clear the written bits (byte enables honoured).
CMD            Posted command write; PSTRB must be 4'hF, else PSLVERR and no effect. A value check
               decidable from the data alone is done in apb_clk (PD_REQ mode above 3: PSLVERR,
               not queued; SYS_RST or TH_TRIG value other than its key: PSLVERR; DVFS_REQ index
               [3:0] of NUM_OPP or above: PSLVERR, not taken). Reads return zero.
CHECKED        Checked write (PD_DEP): travels the command FIFO like every command, waits for the
               aon response, which carries PSLVERR. PSTRB must be 4'hF.
=============  ====================================================================================

Every command (posted or not) and every read travels the one command FIFO, so commands take effect
in APB order. A posted write completes on APB before it takes effect in aon_clk: it executes in one
aon_clk cycle of the register block (its execute cycle, in which its register or the unit range's
write strobe is written; for a PD_REQ the cycle its queue takes it or drops it, for a PD_DEP
write the cycle of the matrix's answer). Reads and checked writes hold the APB access (PREADY low)
until their response returns.

Read behind a command: a read, or a checked write, executes no earlier than the fifth aon_clk
cycle after the execute cycle of the access before it (a command executing in cycle t, a read
behind it in cycle t + 5 at the earliest); the read samples the register in its own execute cycle.
Every status and register a read can return shows the effect of every command whose execute cycle
is five or more cycles before the read's: the new value, the state the command moved the unit to,
or, where the unit takes the command later (a state machine that is busy, a handshake with another
unit), the command as pending or the unit busy (the pending or busy field of its status). So a
read returns a value that reflects every earlier write and command; a driver that writes a command
and then polls its status sees the command from the first read on. The hold applies only to a read
or checked write: posted writes behind posted writes are not held, and a posted write still
completes with no wait state while the command FIFO has room. It adds at most four aon_clk cycles
(eight apb_clk cycles at the nominal clocks) to a read that follows a command at once on APB, and
nothing to a read issued five or more aon_clk cycles after the command's execute cycle. The read
latency (apb_clk cycles from the setup cycle to PREADY) is given in :doc:`uarch_regs`
("Latency"). If the FIFO is full, any access waits (PREADY low) until it has room.
A full policy queue stalls the aon dispatcher, which fills the FIFO: wait states, never an error;
the stall is bounded by QSTALL_LIMIT, after which the request is dropped and reported in PD_QOVF
(:doc:`units_qbound`).
PPROT[1] names the world of the access (see "Security split"); PPROT[0] and PPROT[2] are not
used.

Global registers
----------------

=======  ===============  ======  ===========  =========================================================
Offset   Name             Class   Reset        Fields
=======  ===============  ======  ===========  =========================================================
0x000    ID               RO      0x41520100   identification and version
0x004    CONFIG0          RO      config       [7:0] NUM_PD, [15:8] NUM_SLOT, [23:16] NUM_CLK,
                                               [31:24] NUM_RST
0x008    CONFIG1          RO      config       [3:0] NUM_PLL, [7:4] NUM_DVFS, [11:8] NUM_SENSOR,
                                               [15:12] NUM_BRIDGE, [23:16] NUM_WAKE, [27:24] QDEPTH,
                                               [31:28] reserved (0)
0x010    IRQ_RAW          W1C     0            bit per source (below); a source event sets its bit
0x014    IRQ_EN           RW      0            bit per source
0x018    IRQ_STATUS       RO      0            IRQ_RAW & IRQ_EN (each bank: "Security split")
0x020    PD_DONE          W1C     0            bit d: a request of domain d completed DONE
0x024    PD_DENY          W1C     0            bit d: a request of domain d completed DENIED
0x028    PD_FAULT         W1C     0            bit d: domain d entered FAULT
0x02C    PD_WAKE          W1C     0            bit d: an enabled wake input of domain d rose
0x030    WAKE_IN          RO      0            synchronized wake_i
0x040    INRUSH_BUDGET    RW      0x3FF        [9:0] budget
0x044    INRUSH_AGE       RW      0x40         [7:0] age threshold, aon_clk cycles of waiting
0x048    INRUSH_STATUS    RO      0            [9:0] weight in use, [16] a weight above the budget
                                               was granted since the last IRQ_RAW clear (sticky;
                                               it is IRQ_RAW bit 4 read at this address)
0x04C    ACK_TIMEOUT      RW      0x1000       [15:0] acknowledge timeout, aon_clk cycles; 0 off
                                               (clock changes: the wait before a forced release,
                                               which acts only on a source seen stopped, so any
                                               value is safe for running clocks)
0x050    DLY_PRESCALE     RW      0            [7:0] delay tick = (value + 1) aon_clk cycles
0x054    DEP_STATUS       RO      0            [0] closure recompute busy, [1] last write refused
                                               (updated by each PD_DEP write before that write
                                               completes on APB)
0x058    RST_REASON       RO      POR          arp_rst_cause_t: [0] por, [1] warm, [2] wdog,
                                               [3] sw_sys, [4] thermal: causes of the last reset
0x05C    SYS_RST          CMD     -            write 0x5AFE0001: software system reset
0x060    RST_STATUS       RO      0            bit r: reset domain r released and acknowledged
0x064    DEVCH_TIMEOUT    RW      0            [15:0] device channel handshake timeout, aon_clk
                                               cycles, to every domain's device channel; 0 off
0x068    PD_DEVCH_TO      W1C     0            bit d: a device or bridge slot of domain d waited
                                               for its response for DEVCH_TIMEOUT cycles (which
                                               slot: PD_TO_SLOT of d)
0x070    PD_FCLR_DONE     W1C     0            bit d: a fault clear of domain d completed: the domain
                                               left FAULT at OFF
0x074    PD_FCLR_FAIL     W1C     0            bit d: a fault clear of domain d was abandoned because
                                               the domain's clocks did not report stopped, or a
                                               segment acknowledge did not fall, within the
                                               acknowledge timeout (FAULT kept; see the sequences'
                                               FAULT section)
0x078    QSTALL_LIMIT     RW      0x100000     [23:0] cycles a policy request may wait for room in a
                                               full queue before it is dropped (0: none); see
                                               :doc:`units_qbound`
0x07C    PD_QOVF          W1C     0            bit d: a policy request of domain d was dropped at
                                               the stall bound
=======  ===============  ======  ===========  =========================================================

Interrupt sources (bit of IRQ_RAW, IRQ_EN, IRQ_STATUS): 0 DONE (a PD_DONE bit set), 1 DENIED, 2
FAULT, 3 DEP_ERR (a dependency write was refused), 4 INRUSH_CFG (a weight above the budget was
granted alone), 5 WAKE, 6 PLL (a PLL_EVT bit set; event bit p of the PLL range for PLL p), 7 DVFS
(a DVFS_EVT bit set; event bit k of the DVFS range for DVFS domain k), 8 THERM_WARN, 9 THERM_HOT,
10 THERM_CRIT, 11 SENSOR_FAIL (event bits 0 to 3 of the thermal range), 12 DEVCH_TO (a device
channel timeout pulse), 13 FCLR_DONE (a fault clear reached OFF), 14 FCLR_FAIL (a fault clear was
abandoned: FAULT kept), 15 SEC_VIOL (a violation of the security split), 16 AVS (an AVS_EVT bit
set; event bit k of the AVS range for DVFS domain k), 17 GOV (a GOV_EVT bit set; event bit k of the governor
range), 18 CLUSTER (a CL_EVT bit set; event bit c of the cluster range for cluster c), 19 ENERGY
(an EB_EVT bit set by a budget decision; event bit k of the second energy range for DVFS domain
k), 20 SYS (a SYS_EVT bit set; event bit 0 of the system range), 21 WKUP (a comparator match;
event bit j of the timer range for comparator j), 22 DBG (a DBG_EVT bit set; event bit d of the
debug range for power domain d),
23 QOVF (a PD_QOVF bit set: a request dropped at the stall bound, :doc:`units_qbound`),
24 CLKMON (a clock monitor fault: instance m of the clock monitor range, :doc:`units_clkmon`).
Each event names its instance (the domain, DVFS domain, PLL or
cluster; "Security split",
"Interrupt lines and banks"), and the block keeps a pending bit per source and instance; IRQ_RAW
bit k shows the OR of source k's pending bits of the bank's world. A bit whose unit range is not
served stays zero. Every outcome of a request or a fault clear that software must act on has a
source: DONE, DENIED (a denied request, or a clear refused by a device deny), FAULT, FCLR_DONE and
FCLR_FAIL. The pending bits are set by the event pulse (the per-domain W1C registers record which
domain as well); clearing a per-domain bit does not clear a pending bit, nor the reverse. An
event in the same aon_clk cycle as a write-one-to-clear of its bit (IRQ_RAW or per-domain) leaves
the bit set.
``irq_s_o`` and ``irq_ns_o`` are levels, registered, high while the IRQ_RAW & IRQ_EN of their bank
is non-zero ("Security split"); IRQ_RAW, IRQ_EN and IRQ_STATUS are banked by world.

Per-domain registers
--------------------

Domain d at 0x0800 + 0x40 * d.

=======  ===============  ========  ===========  ======================================================
Offset   Name             Class     Reset        Fields
=======  ===============  ========  ===========  ======================================================
0x00     PD_REQ           CMD       -            [2:0] requested mode (arp_mode_e: 0 OFF, 1 MEM_RET,
                                                 2 FULL_RET, 3 ON); 4 to 7: PSLVERR, not queued.
                                                 Pushed into the domain's request queue.
0x04     PD_CTRL          RW        0            [0] dynamic mode, [1] distributor mode (0 expander,
                                                 1 sequencer), [2] latency-critical, [3] abort
                                                 enable (dynamic mode), [5:4] software floor
                                                 (dynamic mode), [31:16] idle hysteresis
0x08     PD_STATUS        RO        0x4000       [1:0] settled mode, [3:2] effective target, [4] busy,
                                                 [5] fault, [7:6] last result (arp_result_e
                                                 bits 1:0), [11:8] queue level, [12] clock-gated
                                                 idle, [13] raised by a child, [14] parents
                                                 ready, [15] last result bit 2, [19:16] fault
                                                 step, [22:20] fault code, [26:24] abort stage
                                                 of the last ABORTED result (0 none, 1 DEVCH,
                                                 2 CLK_STOP, 3 ISO, 4 SAVE, 5 RST)
0x0C     PD_FAULT_CLR     CMD       -            [0] 1: clear FAULT and drive the domain to OFF
                                                 (a denied device entry refuses the clear, a
                                                 clock stop timeout abandons it, a switch-off
                                                 acknowledge timeout re-enters FAULT: FAULT
                                                 stays, no new fault event; see the sequences'
                                                 FAULT section).
                                                 PD_STATUS busy is high from the clear until
                                                 it ends: FAULT left at OFF, refused, abandoned
                                                 at the clock stop, or FAULT re-entered at the
                                                 switch-off
0x10     PD_SLOT          RW        param        [2s+1:2s] slot s type: 0 absent, 1 P-Channel,
                                                 2 Q-Channel; 3 is written as absent (stored and
                                                 read back as 0)
0x14     PD_WAKE_MASK     RW        0            bit w: wake input w wakes this domain
0x18     PD_WEIGHT        RW        0x0101       [7:0] logic segment weight, [15:8] RAM segment weight
0x1C     PD_DEP           CHECKED   0            bit p: domain p is a parent of d. PSLVERR (table
                                                 unchanged, DEP_ERR) if the row creates a cycle,
                                                 including bit d itself. Bits at and above
                                                 NUM_PD are not stored (read 0, no PSLVERR)
0x20     PD_DLY0          RW        0            delay bytes of steps 0 to 3 (byte n: step 4i+n)
0x24     PD_DLY1          RW        0            steps 4 to 7
0x28     PD_DLY2          RW        0            steps 8 to 11
0x2C     PD_DLY3          RW        0            steps 12 to 15 (13 SAVE, 14 RESTORE, 15 ISO)
0x30     PD_TO_SLOT       W1C       0            [3:0] bit s: device slot s, [15:8] bit b: bridge
                                                 slot of bridge b, waited DEVCH_TIMEOUT cycles for
                                                 its response (the handshake goes on and
                                                 completes if the device answers later)
=======  ===============  ========  ===========  ======================================================

Last result (``arp_result_e``, {PD_STATUS [15], [7:6]}): 0 NONE (no request completed since
reset), 1 DONE, 2 DENIED, 3 FAULT, 4 ABORTED (a transition leaving ON cancelled before its
first switch step: see :doc:`uarch_policy`, "Abort"). Only a cluster hold or PD_CTRL abort
enable in dynamic mode can give ABORTED, so [15] stays 0 otherwise.

Configuration writes (PD_CTRL, PD_SLOT, PD_WEIGHT, delays) take effect at the next decision point
of the unit that uses them: the slot types and distributor mode are sampled at the start of each
device channel request; delays at the start of each step; weights at each arbiter grant.

Per-clock registers
-------------------

Clock c at 0x1000 + 8 * c.

=======  ===============  ========  ===========  ======================================================
Offset   Name             Class     Reset        Fields
=======  ===============  ========  ===========  ======================================================
0x0      CLK_CFG          RW        0x100        [3:0] source (0 reference clock, 1 + p PLL p; a value
                                                 above NUM_PLL selects the reference clock),
                                                 [7:4] divider ratio minus one, [8] idle auto-gating
                                                 enable, [23:16] idle hysteresis (aon_clk cycles)
0x4      CLK_STATUS       RO        0            [0] gate open, [1] QREQn, [2] change in flight
                                                 (offered, in flight, or a target not yet in use),
                                                 [7:4] source in use, [11:8] ratio minus one in use
                                                 (a change between ratio 1 and a divided ratio is
                                                 shown complete up to one source cycle before the
                                                 first pulse of the new setting: the clock
                                                 generator's ratio-change rule)
=======  ===============  ========  ===========  ======================================================

Source and ratio changes of a clock in a DVFS domain are ignored while the DVFS controller owns the
clock (from its first frequency step, see :doc:`units_pll_dvfs_thermal`); before that, and for a
clock outside every DVFS domain, the register drives the clock. A source that selects a PLL runs
on the reference clock while the PLL manager holds that PLL's fallback (after reset until the PLL
is enabled and locked, and during a relock).

Per reset domain registers
--------------------------

Reset domain r at 0x1400 + 4 * r: RST_CFG, RW. [2:0] release stage (0 released first), [8]
software reset of this reset domain (1 asserts, 0 releases), [16] read-only: released and
acknowledged. Reset value: stage 0, not asserted by software.

Unit ranges
-----------

From 0x2000 the map is a row of 1 KiB ranges, each belonging to one unit's register file: range r
at 0x2000 + 0x400 * r, indexed by the package constants ``RANGE_*``.

=====  ========  ==============  ===========================================================
Index  Base      Constant        Unit
=====  ========  ==============  ===========================================================
0      0x2000    RANGE_PLL       PLL manager
1      0x2400    RANGE_DVFS      DVFS controllers
2      0x2800    RANGE_THERM     thermal manager
3      0x2C00    RANGE_SEC       security attributes and violation status ("Security split")
4      0x3000    RANGE_AVS       adaptive voltage scaling
5      0x3400    RANGE_GOV       DVFS governors
6      0x3800    RANGE_CLUSTER   cluster idle units (next release)
7      0x3C00    RANGE_ENERGY    energy counters, per power domain (next release)
8      0x4000    RANGE_ENERGY2   energy budget throttling, per DVFS domain (next release)
9      0x4400    RANGE_SYS       system power-state controller: control, status, state table
                                 (release after the next)
10     0x4800    RANGE_WKUP      wake-up timer: timestamp and comparators (release after the
                                 next)
11     0x4C00    RANGE_DBG       debug power requests: status and events per power domain
                                 (release after the next)
14     0x5800    RANGE_CLKMON    clock frequency monitors: a block per PLL and one for the
                                 reference clock (:doc:`units_clkmon`)
=====  ========  ==============  ===========================================================

Ranges 9 (the system power-state controller, :doc:`units_sys_state`), 10 (the wake-up timer,
:doc:`units_wkup`, class function ``arp_wkup_class``) and 11 (the debug power requests,
:doc:`units_dbg`) are served (their ``REG_RANGES_MAPPED`` bits are set, and sources 20 to 22
are stored in IRQ_EN like every other source); the test bench's register model decodes and
predicts them. Their interrupt sources are 20 SYS (a
system state entry, exit or partial outcome), 21 WKUP (a comparator match, event bit j of the
timer range for comparator j, each comparator's pending bit following its own attribute) and 22
DBG (a debug request's sticky event, event bit d of the debug range for power domain d,
following PD d). The resources: the system state range is secure only; comparator j of the timer
range belongs to its own attribute bit (SEC_WKUP_NS bit j, at 0x014 of the security range, reset
secure, frozen by the lock), the timestamp words are public; the debug range's registers are
split, field d (or the block of domain d) belonging to PD d.

The statistics range (12, 0x5000, ``arp_stats_class``) is specified in :doc:`units_stats`.

The maps, reset values and access classes of the PLL, DVFS, thermal, AVS and governor ranges are
in :doc:`units_pll_dvfs_thermal` ("Registers"), those of the energy ranges in :doc:`units_energy`
and that of the cluster range in :doc:`uarch_cluster` ("Registers"). The AVS and governor ranges
are laid out as the DVFS range, DVFS domain k at offset 0x100 k. The class of each address is
decided in apb_clk by the range's class function (``arp_pll_class``, ``arp_dvfs_class``,
``arp_therm_class``, ``arp_avs_class``, ``arp_gov_class``, ``arp_cluster_class``,
``arp_energy_class``, ``arp_energy2_class``, ``arp_sys_class``, ``arp_dbg_class``), called for range r by ``arp_unit_class``, which
``arp_reg_class`` calls; so the unit's register file sees only writes of class RW, W1C or CMD and
reads of mapped addresses. A write drives the range's write strobe for one aon_clk cycle in the
register block's execute stage; a read drives its read strobe and takes the unit's registered read
data in the next cycle. The package constant ``REG_RANGES_MAPPED`` has a bit per range and names
the ranges served (ranges 0 to 11, the security range served by the register block
itself); a range whose bit is clear decodes UNMAPPED as a
whole (PSLVERR on any access), its element of the register block's range ports is tied off and
its response is not used. Until a unit's register file is wired at the top level, its range bit
is clear. The AVS and governor ranges (4 and 5) are served, and the test bench's register model
decodes them (its ``has_avs`` and ``has_gov`` set).

Range 13 (0x5400, ``RANGE_TRACE``, class function ``arp_trace_class``) is the transition trace
buffer, secure only, with interrupt source 25 TRACE: :doc:`units_trace`.

A unit joins the map by setting its range's ``REG_RANGES_MAPPED`` bit, adding its class function
to ``arp_unit_class`` (with any configuration size it needs added to ``arp_reg_cfg_t``, which the
top level fills from its parameters), and connecting its element of ``arp_regs``'s ``sub_req_o``
and ``sub_rsp_i`` arrays in ``arp_pmu_top``.

Security split
--------------

The block serves a secure and a non-secure world through the one APB4 port. PPROT[1] of each
transfer names the world of the access: 0 secure, 1 non-secure (PPROT[0] and PPROT[2] are not
used). It travels with the command through the command FIFO. The apb_clk side does not depend on
it: the access class, the decode errors of "Access classes" and the wait states are those of the
address, strobes and data alone, in either world. The attribute check is made in aon_clk when the
command executes, against the attributes in effect in that cycle: an attribute write applies to
every command behind it in the FIFO and to none ahead of it.

Resources and attributes
~~~~~~~~~~~~~~~~~~~~~~~~

Every register, and every field of a split register (below), belongs to one resource:

- a power domain d, a DVFS domain k or a PLL p. Each has an attribute bit (SEC_PD_NS, SEC_DVFS_NS,
  SEC_PLL_NS): 0 secure, 1 non-secure; every bit resets to secure. A clock c belongs to its power
  domain ``CLK_PD[c]`` and a reset domain r to its power domain ``RST_PD[r]`` (the static topology
  tables of :doc:`integration`), so they follow that domain's attribute;
- "secure only": the dependency matrix (PD_DEP, DEP_STATUS), the inrush budget and weights
  (INRUSH_BUDGET, INRUSH_AGE, INRUSH_STATUS, every domain's PD_WEIGHT), the thermal manager and
  its emergency (the whole thermal range), reset control and reset reason (SYS_RST, RST_REASON),
  global control (ACK_TIMEOUT, DLY_PRESCALE, DEVCH_TIMEOUT), the synchronized wake inputs
  (WAKE_IN), the PLL manager's shared timing (PLL_TIMING) and the security range itself;
- "public": the identification registers ID, CONFIG0 and CONFIG1, read by both worlds.

A secure register is a register whose resource is secure only, or a power domain, DVFS domain or
PLL whose attribute is secure. A split register holds fields of several resources (a bit per
domain, per reset domain or per PLL); its fields follow their own resources. Every split register
is RO or W1C, except IRQ_EN, which is banked (below).

Access rules
~~~~~~~~~~~~

+--------------------------------------------+-----------------------------------------------------+
| Access                                     | Effect                                              |
+============================================+=====================================================+
| secure, any register                       | as in the first release: every register and field   |
|                                            | of both attributes; the interrupt registers show    |
|                                            | the secure bank                                     |
+--------------------------------------------+-----------------------------------------------------+
| non-secure, public register or register of | as a secure access                                  |
| a non-secure resource                      |                                                     |
+--------------------------------------------+-----------------------------------------------------+
| non-secure read of a secure register       | reads zero; violation                               |
+--------------------------------------------+-----------------------------------------------------+
| non-secure write of a secure register      | no effect (a PD_REQ is not queued, a command        |
|                                            | strobes nothing, a PD_DEP write is not offered to   |
|                                            | the dependency matrix and changes neither           |
|                                            | DEP_STATUS nor IRQ_RAW); violation                  |
+--------------------------------------------+-----------------------------------------------------+
| non-secure read of a split register        | the fields of non-secure resources as a secure read |
|                                            | shows them, zero in the fields of secure resources; |
|                                            | no violation                                        |
+--------------------------------------------+-----------------------------------------------------+
| non-secure W1C write of a split register   | clears the written ones in fields of non-secure     |
|                                            | resources only; a one (in an enabled byte lane) in  |
|                                            | a field of a secure resource is a violation, and    |
|                                            | the non-secure ones are still cleared               |
+--------------------------------------------+-----------------------------------------------------+
| non-secure access to IRQ_RAW, IRQ_EN,      | reaches the non-secure bank (below); a one written  |
| IRQ_STATUS                                 | to IRQ_RAW in a bit of a secure-only source is a    |
|                                            | violation                                           |
+--------------------------------------------+-----------------------------------------------------+

Response on APB:

- A posted write (RW, W1C, CMD) completes as in the first release, with PREADY high in its first
  access cycle while the command FIFO has room and no PSLVERR, also when it is ignored and when it
  is a violation: the APB target of back-to-back policy writes with no wait state holds for both
  worlds.
- A read or checked write that is a violation returns PSLVERR when SEC_CTRL.ERR_EN is 1, and an
  OKAY response when it is 0; the read data is zero either way. Its response comes after the same
  number of aon_clk cycles as a read of the same address (a violating PD_DEP write does not wait
  for the dependency matrix).
- Decode errors (unmapped address, write to a read-only register, PSTRB other than 4'hF on a CMD
  or CHECKED register, a command value refused in apb_clk) are decided in apb_clk before any
  attribute check and answer PSLVERR in either world; they are not violations and change nothing.

Violation record: every violation adds one to SEC_VIOL_COUNT (saturating at 255) and pulses the
SEC_VIOL interrupt source; the first violation after a clear (SEC_VIOL_INFO valid clear) also
records its word address and whether it was a write. SEC_VIOL_CLR clears the record and the count.
One command executes per aon_clk cycle, so a violation and a clear never fall in the same cycle.

Lock: a secure write of one to SEC_LOCK[0] sets the lock. From the next command on, writes to
SEC_PD_NS, SEC_DVFS_NS and SEC_PLL_NS are ignored (no PSLVERR, no violation); a write of zero to
SEC_LOCK has no effect. Only the power-on reset clears the lock (every flop of the register block
is reset by power-on only). SEC_CTRL is not frozen by the lock.

What the split does not change (by construction: the attributes gate register accesses and route
interrupts, and no other unit reads them):

- a non-secure child's ON request still raises its secure parents through the dependency matrix,
  and a secure parent still waits for its non-secure children before it leaves ON;
- the thermal emergency still turns off every domain in TH_EMG_MASK, secure or non-secure, and
  caps every DVFS domain;
- a wake input routed by PD_WAKE_MASK to a domain still wakes it, whatever the domain's attribute
  (the routing register PD_WAKE_MASK belongs to the woken domain, so the routing of a secure
  domain is secure);
- requests already queued and transitions in flight complete when an attribute changes; the
  inrush arbiter, the clock and reset controllers, the PLL managers and the DVFS controllers see
  no attribute.

Interrupt lines and banks
~~~~~~~~~~~~~~~~~~~~~~~~~

Two interrupt lines, ``irq_s_o`` (secure) and ``irq_ns_o`` (non-secure), replace ``irq_o``. Each
source of the interrupt table has a resource class; an event of a source names its instance (the
domain, DVFS domain, PLL or cluster that caused it), and the block keeps one pending bit per
source and instance. A pending bit counts on the line of its instance's attribute; the sources
that are secure only have a single instance and count on the secure line.

=====  ===========  ==========================================================================
Bit    Source       Instance and resource
=====  ===========  ==========================================================================
0      DONE         power domain d whose request completed DONE
1      DENIED       power domain d
2      FAULT        power domain d
3      DEP_ERR      secure only
4      INRUSH_CFG   secure only
5      WAKE         power domain d
6      PLL          PLL p (any of its PLL_EVT bits set)
7      DVFS         DVFS domain k (any of its DVFS_EVT bits set)
8      THERM_WARN   secure only
9      THERM_HOT    secure only
10     THERM_CRIT   secure only
11     SENSOR_FAIL  secure only
12     DEVCH_TO     power domain d
13     FCLR_DONE    power domain d
14     FCLR_FAIL    power domain d
15     SEC_VIOL     secure only
16     AVS          DVFS domain k (next release)
17     GOV          DVFS domain k (next release)
18     CLUSTER      cluster c: the power domain that is its cluster domain (next release)
19     ENERGY       DVFS domain k of the budget group (next release)
20     SYS          secure only (release after the next)
21     WKUP         comparator j of the wake-up timer: SEC_WKUP_NS bit j (release after the
                    next; :doc:`units_wkup`)
22     DBG          power domain d (release after the next)
23     QOVF         power domain d (:doc:`units_qbound`)
24     CLKMON       clock monitor m: PLL p's monitor follows PLL p, the reference clock's is
                    secure (reported by range 14, :doc:`units_clkmon`)
=====  ===========  ==========================================================================

IRQ_RAW, IRQ_EN and IRQ_STATUS are banked: a secure access reaches the secure bank, a non-secure
access the non-secure bank, at the same addresses.

- IRQ_RAW of a bank, bit k: the OR of source k's pending bits whose instance is in that bank's
  world (the attribute in effect); in the non-secure bank the bits of secure-only sources read
  zero. A write of one to bit k clears those pending bits (the ones of the bank's world) and no
  other; an event in the same cycle as the clear leaves its pending bit set.
- IRQ_EN: one register per bank. The non-secure bank's bits of secure-only sources read zero and
  ignore writes (no violation: IRQ_EN is RW).
- IRQ_STATUS of a bank: its IRQ_RAW AND its IRQ_EN.
- ``irq_s_o`` is high while the secure bank's IRQ_STATUS is non-zero, ``irq_ns_o`` while the
  non-secure bank's is. Both are flops loaded with the next-state values of the pending bits, the
  enables and the attributes, so a line rises in the cycle the pending bit appears in its bank.
- An attribute change moves the pending bits of that resource's instances from one bank, and one
  line, to the other in the cycle the attribute register takes its new value: a pending bit is
  never in both banks and never in neither. It moves with its own state; whether it drives the
  new line depends on the new bank's IRQ_EN.

With every attribute secure (the reset state) the secure bank shows exactly the first release's
IRQ_RAW, IRQ_EN and IRQ_STATUS, ``irq_s_o`` behaves as the first release's ``irq_o`` and
``irq_ns_o`` stays low. The per-domain event registers (PD_DONE and the others) are separate from
the pending bits, as before: clearing one does not clear the other. INRUSH_STATUS[16] is the
pending bit of INRUSH_CFG (secure only).

Attribute of every register
~~~~~~~~~~~~~~~~~~~~~~~~~~~

"PD d", "DVFS k", "PLL p": the register belongs to that resource. "Split": fields by resource as
given. "Banked": see above.

+--------------------------------------------+-------------------------------------------------+
| Register                                   | Attribute                                       |
+============================================+=================================================+
| ID, CONFIG0, CONFIG1                       | public                                          |
+--------------------------------------------+-------------------------------------------------+
| IRQ_RAW, IRQ_EN, IRQ_STATUS                | banked                                          |
+--------------------------------------------+-------------------------------------------------+
| PD_DONE, PD_DENY, PD_FAULT, PD_WAKE,       | split: bit d is PD d                            |
| PD_DEVCH_TO, PD_FCLR_DONE, PD_FCLR_FAIL,   |                                                 |
| PD_QOVF                                    |                                                 |
+--------------------------------------------+-------------------------------------------------+
| RST_STATUS                                 | split: bit r is PD ``RST_PD[r]``                |
+--------------------------------------------+-------------------------------------------------+
| WAKE_IN, INRUSH_BUDGET, INRUSH_AGE,        | secure only                                     |
| INRUSH_STATUS, ACK_TIMEOUT, DLY_PRESCALE,  |                                                 |
| DEP_STATUS, RST_REASON, SYS_RST,           |                                                 |
| DEVCH_TIMEOUT, QSTALL_LIMIT                |                                                 |
+--------------------------------------------+-------------------------------------------------+
| per-domain block of d: PD_REQ, PD_CTRL,    | PD d (PD_CTRL whole, with its latency-critical  |
| PD_STATUS, PD_FAULT_CLR, PD_SLOT,          | bit; PD_WAKE_MASK is the routing of d's wake)   |
| PD_WAKE_MASK, PD_DLY0 to PD_DLY3,          |                                                 |
| PD_TO_SLOT                                 |                                                 |
+--------------------------------------------+-------------------------------------------------+
| per-domain block of d: PD_WEIGHT, PD_DEP   | secure only (inrush weights, dependency matrix) |
+--------------------------------------------+-------------------------------------------------+
| CLK_CFG, CLK_STATUS of clock c             | PD ``CLK_PD[c]``                                |
+--------------------------------------------+-------------------------------------------------+
| RST_CFG of reset domain r                  | PD ``RST_PD[r]``                                |
+--------------------------------------------+-------------------------------------------------+
| PLL_TIMING                                 | secure only                                     |
+--------------------------------------------+-------------------------------------------------+
| PLL_EVT                                    | split: bits p, 8 + p and 16 + p are PLL p       |
+--------------------------------------------+-------------------------------------------------+
| PLL_CTRL, PLL_STATUS, PLL_CMD of PLL p     | PLL p                                           |
+--------------------------------------------+-------------------------------------------------+
| every register of DVFS domain k (DVFS_REQ, | DVFS k                                          |
| DVFS_TIMING, DVFS_STATUS, DVFS_EVT,        |                                                 |
| DVFS_CMD, OPP_i)                           |                                                 |
+--------------------------------------------+-------------------------------------------------+
| thermal range (every register)             | secure only                                     |
+--------------------------------------------+-------------------------------------------------+
| clock monitor range: PLL p's block         | PLL p; the reference clock's block secure only  |
+--------------------------------------------+-------------------------------------------------+
| security range (every register)            | secure only                                     |
+--------------------------------------------+-------------------------------------------------+

Registers of the next release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every register a unit adds belongs to a resource, by these rules; the unit's register section
gives the attribute of each of its registers in the form of the table above.

- A register that configures, commands or reports one resource belongs to it: the adaptive
  voltage scaling and governor registers of DVFS domain k belong to DVFS k; the registers of
  cluster c belong to the power domain that is c's cluster domain; the energy counter of power
  domain d (both words and its clear command) belongs to PD d; the budget registers of DVFS
  domain k (budget, window, release level, floor, budget group) belong to DVFS k.
- A register whose resource is named by one of its own fields (CL_CTRL of cluster c, whose
  cluster-domain field names the power domain the cluster's registers belong to): a non-secure
  write takes effect only if the domain named before the write and the domain the write names
  are both non-secure; otherwise it is a non-secure write of a secure register (no effect,
  violation). So no write of one world places a domain of the other under a cluster it controls.
  The unit reports the attribute of each instance to the register block (``range_ns_i``, see
  :doc:`integration`), and the package's resource function names the field.
- A field that only reads the state of other resources (the member set of a cluster, the budget
  group of a DVFS domain) follows its register's resource: it may name domains of either
  attribute, and the values derived from them are visible to that register's owner.
- A register shared by every instance of a unit (a global control or timing register) is secure
  only.
- A register with a field per resource (an event or status bit vector) is split, field by field,
  and is RO or W1C; an RW or CMD register never holds fields of two resources.
- An interrupt source names its instance and resource class in the interrupt table above; the
  unit's event pulses are a vector by instance (bit i of its range's ``evt`` for instance i), so
  that each instance's pending bit follows its own attribute.

Security range (0x2C00)
~~~~~~~~~~~~~~~~~~~~~~~

Every register of the range is secure only.

=======  ==============  =====  =====  ========================================================
Offset   Name            Class  Reset  Fields
=======  ==============  =====  =====  ========================================================
0x000    SEC_CTRL        RW     0      [0] ERR_EN: a non-secure read or checked write of a
                                       secure register returns PSLVERR
0x004    SEC_LOCK        RW     0      [0] lock: a write of one sets it, a write of zero has no
                                       effect; cleared only by power-on reset
0x008    SEC_PD_NS       RW     0      bit d: power domain d is non-secure (d < NUM_PD)
0x00C    SEC_DVFS_NS     RW     0      bit k: DVFS domain k is non-secure (k < NUM_DVFS)
0x010    SEC_PLL_NS      RW     0      bit p: PLL p is non-secure (p < NUM_PLL)
0x014    SEC_WKUP_NS     RW     0      bit j: wake-up timer comparator j is non-secure
                                       (j < NUM_WKUP_CMP)
0x020    SEC_VIOL_INFO   RO     0      [15:0] word address (bits [1:0] zero) of the first
                                       violation since the last clear, [16] it was a write,
                                       [31] valid (a violation was recorded)
0x024    SEC_VIOL_COUNT  RO     0      [7:0] violations since the last clear, saturating at 255
0x028    SEC_VIOL_CLR    CMD    -      [0] 1: clear SEC_VIOL_INFO and SEC_VIOL_COUNT
0x02C    SEC_VIOL_POP    RO     0      read and clear: returns [15:0] and [16] of SEC_VIOL_INFO,
                                       [27:20] SEC_VIOL_COUNT and [31] valid, and clears both
                                       in the aon_clk cycle in which the read is executed
=======  ==============  =====  =====  ========================================================

SEC_VIOL_POP is the record's lossless read: the value returned and the clear are taken in one
aon_clk cycle, so a violation is either in the value returned or in the record after it (a
violation recorded in the cycle of the read belongs to the new record: count 1, its address in
SEC_VIOL_INFO). A non-secure read of SEC_VIOL_POP is a violation like any other and clears
nothing. Reads of SEC_VIOL_INFO and SEC_VIOL_COUNT have no side effect; a read of both followed by
SEC_VIOL_CLR may lose a violation that lands between them, which is why the driver uses
SEC_VIOL_POP.

Bits of SEC_PD_NS, SEC_DVFS_NS, SEC_PLL_NS and SEC_WKUP_NS past the configured count read zero
and ignore writes; the attribute registers ignore writes while the lock is set. NUM_WKUP_CMP, the
wake-up timer's comparators, is a parameter of the top level (Phone 4, Bring-up 2); the register
block gives SEC_WKUP_NS to the timer's register file as ``wkup_ns_o``. Any other offset of the
range is UNMAPPED.

Software view
~~~~~~~~~~~~~

``sw/arp_pmu_regs.h`` gives the security range, the attribute of every register (in the comment
of its offset) and ``ARP_IRQ_NS_SOURCES``, the interrupt bits that exist in the non-secure bank.
The driver (``sw/arp_pmu_drv.h``) takes the world of its accessors in ``arp_pmu_t.world``: the
secure view has every call and the security calls (attributes, lock, error control, violation
record); the non-secure view refuses the calls that reach only secure-only registers with
``ARP_PMU_ERR_WORLD``, before any access, and reads and clears the interrupts of the non-secure
bank.
