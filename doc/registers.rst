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
in APB order and a read returns a value that reflects every earlier write. A posted write completes
on APB before it takes effect in aon_clk. Reads and checked writes hold the APB access (PREADY low)
until their response returns. If the FIFO is full, any access waits (PREADY low) until it has room.
A full policy queue stalls the aon dispatcher, which fills the FIFO: wait states, never an error.
PPROT is ignored in the first release.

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
0x018    IRQ_STATUS       RO      0            IRQ_RAW & IRQ_EN; ``irq_o`` is the registered OR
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
                                               the domain's clocks did not report stopped within the
                                               acknowledge timeout (FAULT kept; see the sequences'
                                               FAULT section)
=======  ===============  ======  ===========  =========================================================

Interrupt sources (bit of IRQ_RAW, IRQ_EN, IRQ_STATUS): 0 DONE (any PD_DONE bit set), 1 DENIED, 2
FAULT, 3 DEP_ERR (a dependency write was refused), 4 INRUSH_CFG (a weight above the budget was
granted alone), 5 WAKE, 6 PLL (event bit 0 of the PLL range: a PLL_EVT bit set), 7 DVFS (event
bit 0 of the DVFS range: a DVFS_EVT bit set), 8 THERM_WARN, 9 THERM_HOT, 10 THERM_CRIT, 11
SENSOR_FAIL (event bits 0 to 3 of the thermal range), 12 DEVCH_TO (any device channel timeout
pulse), 13 FCLR_DONE (a fault clear reached OFF), 14 FCLR_FAIL (a fault clear was abandoned),
16 AVS (event bit 0 of the AVS range: an AVS_EVT bit set), 17 GOV (event bit 0 of the
governor range: a GOV_EVT bit set), 18 CLUSTER (event bit 0 of the cluster range: a CL_EVT bit
set), 19 ENERGY (any event bit of the second energy range: an EB_EVT bit set by a budget
decision). A bit whose unit range is not served stays zero. Every outcome of a request or a
fault clear that software must act on has a source: DONE, DENIED (a denied request, or a clear
refused by a device deny), FAULT, FCLR_DONE and FCLR_FAIL. IRQ_RAW bits 0, 1, 2, 5, 12, 13 and
14 are set by the event pulse (the per-domain W1C registers record which domain); clearing a per-domain bit
does not clear the IRQ_RAW bit. An event in the
same aon_clk cycle as a write-one-to-clear of its bit (IRQ_RAW or per-domain) leaves the bit set.
``irq_o`` is a level, registered, high while ``IRQ_RAW & IRQ_EN`` is non-zero.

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
0x08     PD_STATUS        RO        0            [1:0] settled mode, [3:2] effective target, [4] busy,
                                                 [5] fault, [7:6] last result (arp_result_e
                                                 bits 1:0), [11:8] queue level, [12] clock-gated
                                                 idle, [13] raised by a child, [14] parents
                                                 ready, [15] last result bit 2, [19:16] fault
                                                 step, [22:20] fault code
0x0C     PD_FAULT_CLR     CMD       -            [0] 1: clear FAULT and drive the domain to OFF
                                                 (a denied device entry refuses the clear, a
                                                 clock stop timeout abandons it: FAULT stays;
                                                 see the sequences' FAULT section)
0x10     PD_SLOT          RW        param        [2s+1:2s] slot s type: 0 absent, 1 P-Channel,
                                                 2 Q-Channel; 3 is written as absent (stored and
                                                 read back as 0)
0x14     PD_WAKE_MASK     RW        0            bit w: wake input w wakes this domain
0x18     PD_WEIGHT        RW        0x0101       [7:0] logic segment weight, [15:8] RAM segment weight
0x1C     PD_DEP           CHECKED   0            bit p: domain p is a parent of d. PSLVERR (table
                                                 unchanged, DEP_ERR) if the row creates a cycle,
                                                 including bit d itself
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
sequencer request: see :doc:`uarch_policy`, "Abort"). Only a cluster hold or PD_CTRL abort
enable in dynamic mode can give ABORTED, so [15] stays 0 otherwise.

Configuration writes (PD_CTRL, PD_SLOT, PD_WEIGHT, delays) take effect at the next decision point
of the unit that uses them: the slot types and distributor mode are sampled at the start of each
device channel request; delays at the start of each step; weights at each arbiter request.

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
0x4      CLK_STATUS       RO        0            [0] gate open, [1] QREQn, [2] change in flight,
                                                 [7:4] source in use, [11:8] ratio minus one in use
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
3      0x2C00    RANGE_SEC       security attributes and violation status (next release)
4      0x3000    RANGE_AVS       adaptive voltage scaling (next release)
5      0x3400    RANGE_GOV       DVFS governors (next release)
6      0x3800    RANGE_CLUSTER   cluster idle units (next release)
7      0x3C00    RANGE_ENERGY    energy counters, per power domain (next release)
8      0x4000    RANGE_ENERGY2   energy budget throttling, per DVFS domain (next release)
=====  ========  ==============  ===========================================================

The maps, reset values and access classes of the PLL, DVFS, thermal, AVS and governor ranges are
in :doc:`units_pll_dvfs_thermal` ("Registers"), those of the energy ranges in :doc:`units_energy`
and that of the cluster range in :doc:`uarch_cluster` ("Registers"). The AVS and governor ranges
are laid out as the DVFS range, DVFS domain k at offset 0x100 k. The class of each address is
decided in apb_clk by the range's class function (``arp_pll_class``, ``arp_dvfs_class``,
``arp_therm_class``, ``arp_avs_class``, ``arp_gov_class``, ``arp_cluster_class``,
``arp_energy_class``, ``arp_energy2_class``), called for range r by ``arp_unit_class``, which
``arp_reg_class`` calls; so the unit's register file sees only writes of class RW, W1C or CMD and
reads of mapped addresses. A write drives the range's write strobe for one aon_clk cycle in the
register block's execute stage; a read drives its read strobe and takes the unit's registered read
data in the next cycle. The package constant ``REG_RANGES_MAPPED`` has a bit per range and names
the ranges served (this release: 0, 1 and 2); a range whose bit is clear decodes UNMAPPED as a
whole (PSLVERR on any access), its element of the register block's range ports is tied off and
its response is not used. Until a unit's register file is wired at the top level, its range bit
is clear.

A unit joins the map by setting its range's ``REG_RANGES_MAPPED`` bit, adding its class function
to ``arp_unit_class`` (with any configuration size it needs added to ``arp_reg_cfg_t``, which the
top level fills from its parameters), and connecting its element of ``arp_regs``'s ``sub_req_o``
and ``sub_rsp_i`` arrays in ``arp_pmu_top``.
