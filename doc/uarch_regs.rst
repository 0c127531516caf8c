Register and interrupt block: microarchitecture
===============================================

Behaviour at the ports is in :doc:`units_power` (section "Register and interrupt block") and the
map in :doc:`registers`. This section describes how the block is built and what it costs in
cycles.

Modules
-------

====================  ===========  ==============================================================
Module                Clock        Content
====================  ===========  ==============================================================
``arp_apb_if``        apb_clk      APB4 slave: setup-phase decode, transfer state, PREADY, PRDATA
                                   and PSLVERR flops; the command FIFO (apb -> aon) and the
                                   response FIFO (aon -> apb), both ``arp_async_fifo``
``arp_regs``          aon_clk      the aon side: holds the modules below and drives the access
                                   ports of the unit ranges (an array indexed by ``RANGE_*``)
``arp_reg_dispatch``  aon_clk      execute register, one-hot decode, policy pushes, checked
                                   dependency writes, response register
``arp_reg_rdmux``     aon_clk      pipelined read mux: one register for the words of the block's
                                   own register files, and the unit ranges' registered read data
``arp_regs_glb``      aon_clk      global registers, per-domain event bits, wake synchronizers,
                                   delay tick, system-reset pulse, device channel timeout; holds
                                   ``arp_irq``
``arp_irq``           aon_clk      pending bits per source and instance, the secure and
                                   non-secure banks of IRQ_RAW, IRQ_EN and IRQ_STATUS, the
                                   ``irq_s_o`` and ``irq_ns_o`` flops
``arp_reg_access``    aon_clk      attribute check of the command in the execute stage
                                   (combinational): drop, masks, violation, PSLVERR
``arp_regs_sec``      aon_clk      security range: SEC_CTRL, SEC_LOCK, the attribute registers,
                                   the violation record and its interrupt event
``arp_regs_pd``       aon_clk      one per power domain: PD_CTRL, PD_SLOT, PD_WAKE_MASK,
                                   PD_WEIGHT, delays, PD_TO_SLOT, wake level, fault-clear pulse
``arp_regs_clkrst``   aon_clk      CLK_CFG of every clock and RST_CFG of every reset domain
====================  ===========  ==============================================================

File order in the file list: ``arp_apb_if.sv``, ``arp_reg_dispatch.sv``, ``arp_reg_rdmux.sv``,
``arp_irq.sv``, ``arp_reg_access.sv``, ``arp_regs_sec.sv``, ``arp_regs_glb.sv``,
``arp_regs_pd.sv``, ``arp_regs_clkrst.sv``, ``arp_regs.sv``.
The split follows the address blocks: each register file receives the execute stage's select of
its block (and index) and its write strobe, and presents the one read word the select and the
word offset name (zero while it is not selected), so the read select of each block is made where
the constant bits of its words are seen (see "Area"); the byte-enable merge is the package
function ``arp_wmerge``. Every unit range's register file ends in the common
``arp_sub_rsp`` (``rtl/common``): its read register and its interrupt events.

::

              apb_clk                 |                      aon_clk
   APB4 --> decode --> cmd_q --> [cmd FIFO 16] --> execute register --+--> register writes
    ^       (setup)     |             |               (dispatcher)    +--> pol_push_o[d]
    |                   |             |                               +--> dep_wr_o / dep_rsp_i
    +-- PREADY/PRDATA <-+-- [rsp FIFO 2] <-- response register <------+<-- read mux stage 1
        PSLVERR flops                                                  (per block) + OR

APB slave (arp_apb_if)
----------------------

The slave has four states: IDLE, WAIT_ROOM, PUSH and RSP.

- Setup phase (IDLE, ``psel`` high, ``penable`` low): the address class is decoded from
  ``paddr`` with ``arp_reg_class`` and the configured sizes (``REG_CFG``), and the checks of :doc:`registers`
  are made: an unmapped address, a write to a read-only register, a partial PSTRB on a CMD or
  CHECKED register, a PD_REQ mode above 3 (``pwdata[2]`` set), or a SYS_RST value other than the
  key. The command (direction, need_rsp, class, word address, strobes, data) is loaded into the
  command register ``cmd_q`` at the end of the setup cycle. Decode, the checks and this register
  are the only logic between the APB pins and the FIFO.
- Decode error: PREADY and PSLVERR are set at the end of the setup cycle, so they are high in the
  first access cycle (no wait state); nothing is pushed.
- Posted write (RW, W1C, CMD without error): if the command FIFO has room in the setup cycle,
  PREADY is set at the end of the setup cycle and the command is pushed in the first access cycle
  (state PUSH). Room seen in the setup cycle is still there in the next cycle, because only this
  port writes the FIFO and one transfer is in flight; an assertion checks that the push is taken.
  If the FIFO is full, the slave waits in WAIT_ROOM (PREADY low) until it has room, then completes
  the same way.
- Read or checked write: the command is pushed (PUSH, PREADY low) and the slave waits in RSP for
  the response at the head of the response FIFO; it pops it, loads PRDATA (zero for a checked
  write) and PSLVERR, and sets PREADY for one cycle.
- PREADY, PRDATA and PSLVERR are flops; PSLVERR is high only with PREADY. PPROT[1] is loaded
  into the command (field ``ns``) with the rest of it; nothing in apb_clk depends on it, so both
  worlds have the same decode, the same decode errors and the same wait states (a posted write
  that aon_clk will ignore completes like any other). PPROT[0] and PPROT[2] are not used.

The response FIFO is always read (``rready`` high). A response is taken as the transfer's own
only in RSP and only when it carries the slave's current epoch (next section); any other
response belongs to a command abandoned by an APB reset and is discarded.

Command FIFO depth: 16
~~~~~~~~~~~~~~~~~~~~~~

Back-to-back posted writes arrive at most once every two apb_clk cycles (setup and one access
cycle), that is every 5 ns at 400 MHz; the dispatcher takes one command per aon_clk cycle, also
every 5 ns at 200 MHz, and never stalls on a posted write while the policy queues have room. The
write side does not see the true occupancy but the entries pushed minus the entries whose pop has
come back through the read pointer synchronizer. The longest time from a push to the write side
seeing that entry freed is:

=====================================================================  ======================
Step                                                                   Worst case
=====================================================================  ======================
write pointer through the two-flop synchronizer into aon_clk           3 aon_clk edges, 15 ns
pop (the dispatcher takes the head in the cycle it is valid)           1 aon_clk edge, 5 ns
read pointer through the two-flop synchronizer into apb_clk            3 apb_clk edges, 7.5 ns
=====================================================================  ======================

About 27.5 ns, during which at most six more writes arrive: the write side sees at most seven
entries. Eight entries would be just enough at exactly the nominal frequencies; sixteen leave nine
entries of margin, which absorbs a frequency mismatch (apb_clk more than twice aon_clk by a
fraction *f* adds one entry every 1 / *f* back-to-back writes: about 900 writes at 1 %) and a
few stall cycles. An entry holds the command less what the aon end rebuilds: epoch (5), ``ns``,
direction, class (3), word address (14), strobes (4) and data (32), 60 bits; address bits [1:0]
are zero and ``need_rsp`` is set exactly for a read or a checked write (an assertion checks that
the rebuilt command equals the command register at every push). The FIFO is 60 bits x 16 = 960
bits of flops, inside the common FIFO's 4,096-bit limit. A simulation outside the test suite
(ideal synchronizers, ten phase offsets between the clocks) saw at most four entries from the
write side during 64 back-to-back writes, with no wait state.

Response FIFO depth: 2
~~~~~~~~~~~~~~~~~~~~~~

APB4 has one transfer outstanding, and the dispatcher issues a command with a response only when
no response is pending, so at most one entry is ever used; two is the smallest depth of the common
FIFO.

Dispatcher (arp_reg_dispatch)
-----------------------------

The FIFO head (first-word fall-through) is popped into the execute register when the execute
stage is free or completes in that cycle. The execute stage decodes the block (global, domain,
clock, reset domain, one of the unit ranges) and the index into one-hot selects
shared by the register writes and the read mux, and the kind of command:

==============  ====================================================================  ==========
Kind            Action                                                                Cycles
==============  ====================================================================  ==========
register write  RW merge with byte enables, W1C clear, PD_FAULT_CLR and SYS_RST       1
                pulses; the registers load at the end of the execute cycle; a write
                to a unit range (RW, W1C, CMD) drives that range's ``wr`` strobe
read            the read mux's stage 1 samples the addressed register; a read of a    1 to
                unit range drives its ``rd`` strobe; held first by the read hold      RD_HOLD
                (below)
PD_REQ          ``pol_push_o[d].valid`` with the mode in a cycle its queue is         1 to
                ``ready``; dropped after QSTALL_LIMIT cycles (:doc:`units_qbound`)    LIMIT + 1
PD_DEP write    ``dep_wr_o.valid`` held until ``ready``, then wait for                1 or more
                ``dep_rsp_i.done``; the result goes to the response register
==============  ====================================================================  ==========

One command is popped per aon_clk cycle, so a stream of posted writes is drained at full rate.
A policy queue that is not ready stalls the execute stage: the command stays there, the FIFO fills
behind it, and the APB slave inserts wait states once the FIFO is full. A stall is never an error;
it lasts at most QSTALL_LIMIT + 1 cycles, after which the request is dropped and reported
(PD_QOVF, :doc:`units_qbound`).

Response path and ordering: a read or checked write is popped only when no response is pending
and the response FIFO has room. The response then never waits inside the read pipeline (no
back-pressure into the register stages), and responses leave in command order because there is
one at a time. Posted writes behind a read wait for it in the FIFO (a read holds the APB transfer
until its response, so on one APB port none are there); they cannot change the read's result
because the read mux samples the registers in the read's execute cycle.

Checked-write flow: the PD_DEP write is offered to the dependency matrix (``valid`` until
``ready``; ``ready`` is low while the matrix recomputes its closure after an earlier write). The
matrix answers with a ``done`` pulse, in the cycle it takes the row or later; ``error`` with
``done`` means refused. In the ``done`` cycle the execute stage completes, the response register
loads ``err = error`` and DEP_STATUS[1] (last write refused) and IRQ_RAW[DEP_ERR] are updated, so
a read issued after the write's completion sees them.

Read hold: RD_HOLD = 5
~~~~~~~~~~~~~~~~~~~~~~

A read samples its register in its execute cycle, but the units apply a command some cycles after
the command's execute cycle: the unit's register file registers the strobe (a request pulse, a
clear pulse or the new register value, one cycle), then the unit's own state register takes it
(a second cycle), and a few units add a stage. A read right behind a command on APB executes in
the cycle after it, so it read the status before the command had reached it. The rule (the
specification's "Access classes"): a read or checked write executes no earlier than RD_HOLD
aon_clk cycles after the execute cycle of the command before it; RD_HOLD is the longest latency
from a command's execute cycle to the cycle from which every status it changes shows it, as its
effect or as a pending request or busy unit.

Mechanism: ``gap_q`` counts the cycles since the last execute cycle of any command (1 in the
cycle after it, saturating at RD_HOLD, RD_HOLD after reset). A command with a response (a read, a
checked write, and a dropped one, which keeps a read's timing in both worlds) waits in the
execute register while ``gap_q`` is below RD_HOLD: no ``rd_o``, no ``dep_wr_o``, no completion.
Nothing else executes while it waits, so the count only grows and the wait ends by itself, at
most RD_HOLD - 1 cycles. Posted writes are never held: a stream of writes is drained at one per
cycle as before, so the APB figures for posted writes (no wait state while the FIFO and the
policy queues have room) are unchanged. Only the first read behind writes can wait; a read
behind a read is RD_HOLD or more cycles after it already (the response round trip), and so is
any command behind a read.

Why one hold in the dispatcher and not a faster status in every unit: the units' command paths
are two registers by construction (the register file's registered strobe keeps the range
interface free of combinational paths into the unit's next-state logic), and there are fifteen
ranges; a status looked ahead from the strobe in each unit would be fifteen edits, each a new
path from the execute stage into the unit's status word, and still not cover a unit whose state
register is a third stage (the cluster unit). The hold costs one 3-bit counter and a compare, no
path of the block's own, and at most four aon_clk cycles on a read that follows a command at
once. Where a unit takes a command only when a state machine is free (unbounded), the status
shows the command as pending or busy within RD_HOLD instead: PLL_STATUS pending (from the cycle
after the request pulse) and PD_STATUS busy during a fault clear (the policy unit's status, from
the cycle the clear reaches the sequencer).

Latency of each command to the status that shows it, counted from the command's execute cycle t
(the cycle from which a read executed then returns it). "Traced" rows were followed through the
RTL; "stated" rows take the register file's and the unit's stated latencies (module headers and
unit sections) and were not traced further.

+----------------------------------------+------------------------------------------+--------------+
| Command or write                       | Status that shows it                     | From cycle   |
+========================================+==========================================+==============+
| any RW or W1C register (block and unit | its own read-back value, and the block's | t + 1        |
| register files), SEC_* and             | words formed from it (IRQ_STATUS)        |              |
| SEC_VIOL_CLR, IRQ_RAW and IRQ_EN       |                                          |              |
| (traced)                               |                                          |              |
+----------------------------------------+------------------------------------------+--------------+
| PD_REQ (traced)                        | PD_STATUS queue level, busy              | t + 1        |
+----------------------------------------+------------------------------------------+--------------+
| PD_DEP (traced)                        | DEP_STATUS (updated before the response) | t + 1        |
+----------------------------------------+------------------------------------------+--------------+
| PD_FAULT_CLR in FAULT (traced)         | PD_STATUS busy: from the clear at the    | t + 1, t + 2 |
|                                        | sequencer (no device entry owed), from   |              |
|                                        | ST_FCLR (entry owed)                     |              |
+----------------------------------------+------------------------------------------+--------------+
| PD_CTRL (stated)                       | PD_STATUS effective target               | t + 1        |
+----------------------------------------+------------------------------------------+--------------+
| RST_CFG software assert (traced)       | RST_STATUS and RST_CFG [16] released low | t + 3        |
+----------------------------------------+------------------------------------------+--------------+
| RST_CFG software release (traced)      | released rises after the release and its | ack          |
|                                        | acknowledge (the domain is in reset      |              |
|                                        | until then: not a stale value)           |              |
+----------------------------------------+------------------------------------------+--------------+
| CLK_CFG source or ratio (traced)       | CLK_STATUS [2] change in flight, or the  | t + 2        |
|                                        | new source and ratio                     |              |
+----------------------------------------+------------------------------------------+--------------+
| PLL_CTRL (traced)                      | PLL_STATUS pending; the state past OFF   | t + 2        |
|                                        | or ERROR at t + 3 (t + 4 when a DVFS     |              |
|                                        | request waits in the same cycle)         |              |
+----------------------------------------+------------------------------------------+--------------+
| PLL_CMD clear (traced)                 | PLL_STATUS loss count                    | t + 2        |
+----------------------------------------+------------------------------------------+--------------+
| DVFS_REQ (traced)                      | DVFS_STATUS requested point, target,     | t + 2        |
|                                        | busy                                     |              |
+----------------------------------------+------------------------------------------+--------------+
| DVFS_CMD fault clear (traced)          | DVFS_STATUS state RECOVER, fault low     | t + 2        |
+----------------------------------------+------------------------------------------+--------------+
| DVFS_DROOP enable cleared (traced)     | DVFS_STATUS throttle hold low            | t + 2        |
+----------------------------------------+------------------------------------------+--------------+
| TH_TRIG (traced)                       | TH_STATUS step and TH_TRIG flag          | t + 2        |
+----------------------------------------+------------------------------------------+--------------+
| TH_CTRL, TH_MAP, TH_CAP (stated)       | the caps, DVFS_STATUS target and capped  | t + 2        |
+----------------------------------------+------------------------------------------+--------------+
| AVS_CTRL enable or disable (traced)    | AVS_STATUS state; a disable leaves       | t + 2        |
|                                        | ADJUST only once its DVFS handshake ends |              |
|                                        | (ADJUST shown meanwhile)                 |              |
+----------------------------------------+------------------------------------------+--------------+
| GOV_CTRL, GOV_CMD (stated)             | GOV_STATUS valid, GOV_BUSY, counts       | t + 2        |
|                                        | cleared                                  |              |
+----------------------------------------+------------------------------------------+--------------+
| SYS_CMD (traced)                       | SYS_STATUS entry or exit, target row     | t + 2        |
+----------------------------------------+------------------------------------------+--------------+
| CL_CTRL, CL_MEMBERS (stated: the       | CL_STATUS error and causes at t + 3 (t + | t + 5        |
| cluster unit's cycle counts)           | 4 for a change of the cluster domain),   |              |
|                                        | the state                                |              |
+----------------------------------------+------------------------------------------+--------------+
| CL_CMD, EN_CMD, EB_*, ST_CMD, STATS_*, | the unit's status and counts (the        | t + 2        |
| TR_*, WK_* (stated)                    | register file's pulse or register, then  |              |
|                                        | the unit's register)                     |              |
+----------------------------------------+------------------------------------------+--------------+
| CM_CTRL, CM_WIN, CM_LOW, CM_HIGH       | CM_STATUS shows the last window          | window       |
| (stated)                               | decision; a change applies from the next |              |
|                                        | decision                                 |              |
+----------------------------------------+------------------------------------------+--------------+

So RD_HOLD = 5 (the cluster unit). A CLK_CFG write while an earlier change of the same clock is in
flight is offered only after that change ends; CLK_STATUS [2] counts a target that differs from
the setting in use as a change in flight, so the cycle in which the earlier change ends shows the
new one as pending.

Attribute check (arp_reg_access) and the security range (arp_regs_sec)
----------------------------------------------------------------------

The check runs on the execute register in the execute cycle, against the attribute flops of
``arp_regs_sec``; an attribute write loads them at the end of its own execute cycle, so every
later command is checked against the new value and no earlier one is. ``arp_reg_access`` decodes
the resource of the address from its bit fields, block by block (the specification's attribute
table; the package function ``arp_reg_res`` is the same table written as one function over the
map, for reference): public, secure only, a power domain, DVFS domain, PLL, clock or reset domain
whose index is a fixed field of the block's addresses, an instance of the cluster or timer range,
a split register, or the banked interrupt registers. Each index selects among the configured
instances only, so the selects are as wide as the configuration (an index past it reads the
attribute registers' zero, secure, as the full vectors did); the clock and reset domain
attributes are the power domain bits selected by the ``CLK_PD`` and ``RST_PD`` tables (constant
wiring). For a non-secure command:

- a register of one resource: ``null`` when the resource is secure (and, for a register whose own
  field names its power domain, when the domain the write names is secure); the dispatcher then
  selects no block (no write enable, no unit strobe, no policy push, no dependency write), and a
  read or checked write is executed as a read with no block selected, so the read mux returns zero
  and the response comes with a read's latency; ``err`` (PSLVERR) is ``null`` AND SEC_CTRL.ERR_EN;
- a split register: the write data is ANDed with the mask of the non-secure fields before it
  reaches the register files (a W1C write then clears only those), the read data is ANDed with the
  same mask when it loads the response register (the read keeps the kind of its fields, two bits:
  every bit, a bit per power domain, per reset domain or per PLL; the mask is formed from the
  attributes when the data loads, one cycle after the read's execute cycle, and they are still
  those of the execute cycle, because the read was that cycle's only command and an attribute
  register changes only at the end of its write's execute cycle; an assertion checks that the
  attributes hold across the cycle after every read), and a W1C write with a one outside the
  mask is a violation;
- the banked interrupt registers: the global register file selects the non-secure bank from the
  command's ``ns`` bit; a one written to IRQ_RAW outside ``IRQ_NS_SOURCES`` is a violation.

The violation pulse (``viol``, in the execute cycle; every violating command executes in one cycle,
a read once its read hold has passed: the execute stage's valid is low while it waits) updates
SEC_VIOL_INFO (first address and direction, while not valid) and SEC_VIOL_COUNT (saturating) at the
end of that cycle, and the security range's ``evt[0]`` one cycle later sets the pending bit of
SEC_VIOL. The lock register is set by a write of one and reset only by the block's power-on reset;
while it is set the attribute registers ignore writes. ``arp_regs_sec`` gives the attributes in
effect (``attr_o``, also the block's ``sec_attr_o``) and their next-state values (``attr_next_o``)
for the interrupt lines.

Cost: the decode, one select of an attribute bit among the configured domains (Phone: 24) or
clocks (64) and a few gates, in front of the write enables and the selects, inside the execute
cycle; no cycle is added to any access, so the latency figures below hold for both worlds.

Read mux (arp_reg_rdmux)
------------------------

Every register presents a 32-bit read word (zero in unmapped positions), formed from its flops or
its status inputs. Each register file selects the word of its own block: the global file one of
32 words by address bits [6:2], each domain's file one of its 16 words by [5:2] while its
one-hot select is high, the clock and reset file the AND-OR of its one-hot selects over its
clocks (two words each, by [2]) and reset domains, the security range's file the word of its
offset while it is read; a file not addressed gives zero. The mux then has two stages:

1. Stage 1, one register: the OR of the files' words (the global word, one word per domain, the
   clock and reset word, the security range's word), loaded by the read. A read of a unit's
   range, and a dropped read, load zero (no file is selected).
2. Stage 2: the stage-1 register, into the dispatcher's response register. A unit range's read
   data is registered by the unit's register file in the stage-1 cycle (valid the cycle after
   ``rd``, held until its next read), so it enters stage 2 ANDed with a flag registered at the
   read ("this range was read"); each range a unit serves adds a 32-bit AND term and a flag flop
   (the ranges not served, which no command reaches, and the security range, whose word takes
   stage 1, have none). The read's field mask of the security split is applied here, into the
   response register.

So a read's value is in the response register two cycles after its execute cycle, and the
response FIFO is written from flops.

Latency
-------

apb_clk cycles are counted from the setup cycle to the cycle in which PREADY is high, inclusive;
wait states are the access cycles with PREADY low. Figures marked "measured" come from a
simulation of ``arp_apb_if`` with ``arp_regs`` at Phone sizes that is not part of the test suite
(synchronizers resolving in two edges, ten clock phase offsets, all giving the same figures); the
bounds add one edge per synchronizer for late resolution.

+---------------------+------------------------------------------+---------------------------------+
| Access              | APB side                                 | Effect / components             |
+=====================+==========================================+=================================+
| posted write        | 2 apb_clk cycles, 0 wait states          | the register is loaded at the   |
|                     | (measured on 64 + 24 back-to-back        | 4th aon_clk edge after the      |
|                     | writes)                                  | FIFO push (measured; 5 with a   |
|                     |                                          | late synchronizer): 2           |
|                     |                                          | synchronizer edges, pop,        |
|                     |                                          | execute                         |
+---------------------+------------------------------------------+---------------------------------+
| read                | 16 apb_clk cycles, 14 wait states        | apb: setup, push; aon: 2 to 3   |
|                     | (measured); at most 19 with late         | synchronizer edges, pop,        |
|                     | synchronizers                            | execute, read-mux stage,        |
|                     |                                          | response register; apb: 2 to    |
|                     |                                          | 3 synchronizer edges, capture,  |
|                     |                                          | PREADY                          |
+---------------------+------------------------------------------+---------------------------------+
| read right behind a | 24 apb_clk cycles, 22 wait states        | the read hold: the read         |
| posted write        | (measured)                               | executes RD_HOLD = 5 aon_clk    |
|                     |                                          | cycles after the write's        |
|                     |                                          | execute cycle, 4 cycles later   |
|                     |                                          | than it reached the execute     |
|                     |                                          | register                        |
+---------------------+------------------------------------------+---------------------------------+
| checked write       | a read's figure, minus one aon_clk cycle | with ``arp_dep_matrix``         |
|                     | (no read-mux stage), plus the aon_clk    | (``done`` in the cycle after it |
|                     | cycles from the cycle the matrix takes   | takes the row): 17 apb_clk      |
|                     | the row to the cycle of its ``done``     | cycles, 15 wait states          |
|                     | pulse                                    | (measured)                      |
+---------------------+------------------------------------------+---------------------------------+

A PD_DEP write that follows an accepted one waits in addition for the matrix's closure recompute
(NUM_PD aon_clk cycles). A checked write right behind a posted write is held by the read hold as
a read is (up to 4 aon_clk cycles). The figures behind a write were measured at Bring-up sizes in
the top-level bench (a directed simulation outside the test suite: a read of ID alone and right
behind a posted IRQ_EN write, four times each, the same figures every time).

Interrupts (arp_irq)
--------------------

Each source has instances (its resource class, ``arp_irq_res``): every power domain for DONE,
DENIED, FAULT, WAKE, DEVCH_TO, FCLR_DONE and FCLR_FAIL; every PLL for PLL (the PLL range's
``evt[p]``); every DVFS domain for DVFS (the DVFS range's ``evt[k]``); a single secure instance for
DEP_ERR, INRUSH_CFG, the four thermal sources (the thermal range's ``evt[0]`` to ``evt[3]``) and
SEC_VIOL (the security range's ``evt[0]``). The block keeps a pending bit per source and instance
only for the sources served (``IRQ_IMPL``; a source whose range is not served has its events
tied off, so its bits would stay zero) and their instances (Phone: 7 x 24 + 8 + 4 x 4 + 4 + 7 =
203 flops with AVS, GOV, ENERGY and CLUSTER; instances that do not exist are constant zero). An event
sets its pending bit; a write of one to IRQ_RAW bit k clears source k's pending bits whose instance
attribute is the writer's world (the attributes in effect); an event in the same cycle as the clear
wins, so no event is lost. Bank w's IRQ_RAW bit k is the OR of source k's pending bits of
attribute w; IRQ_EN is a register per bank (the non-secure bank's bits outside ``IRQ_NS_SOURCES``
are constant zero); IRQ_STATUS = IRQ_RAW AND IRQ_EN per bank. ``irq_s_o`` and ``irq_ns_o`` are
flops loaded with OR(next IRQ_RAW AND next IRQ_EN) of their bank, where the next IRQ_RAW is
formed from the next pending bits and the next attributes (``attr_next_o`` of the security range;
for WKUP, ``wkup_ns_next_o``, the next SEC_WKUP_NS, which the top level returns as the timer
range's next instance attributes),
so each line rises in the same cycle as the IRQ_RAW bit that causes it and always equals
OR(IRQ_STATUS) of its bank, also in the cycle an attribute changes: the pending bit is then
counted on the new line and not on the old one (assertions check both equalities every cycle).
The per-domain registers PD_DONE, PD_DENY, PD_FAULT, PD_WAKE, PD_DEVCH_TO, PD_FCLR_DONE and
PD_FCLR_FAIL, and each domain's PD_TO_SLOT bits, are set by the same pulses, per domain (and slot),
with the same set-over-clear priority; clearing them does not clear a pending bit. The sticky
configuration-error bit INRUSH_STATUS[16] is the secure bank's IRQ_RAW bit 4 read at another
address.

A source of the next release joins by its number in ``arp_reg_pkg`` (and ``NUM_IRQ``), its
resource class in ``arp_irq_res`` (DVFS for AVS, GOV and ENERGY, each with its range's ``evt[k]``
for DVFS domain k), its bit in ``IRQ_NS_SOURCES``, and one line in ``arp_regs_glb``'s source map
(``irq_evt[k] = sub_evt_i[range][n-1:0]``). A source whose instance takes its attribute from a
register of its unit (CLUSTER: the cluster domain) needs the instance attributes of
``range_ns_i`` in the source's attribute map as well; that class is not built yet.

Other functions
---------------

- Wake inputs: one ``arp_sync2`` per pin; ``pd_wake_o[d]`` is a flop loaded with
  OR(synchronized wake AND PD_WAKE_MASK[d]): 3 to 4 aon_clk edges from the pin to the output.
  WAKE_IN reads the synchronized inputs.
- Delay tick: an 8-bit counter; ``dly_tick_o`` is a flop that pulses every (DLY_PRESCALE + 1)
  cycles. The compare is "count >= prescale", so lowering the prescaler restarts the period at
  once.
- ``fault_clr_o[d]`` (PD_FAULT_CLR with bit 0 set) and ``sys_rst_req_o`` (SYS_RST with the key,
  checked again in aon_clk) are flops, one cycle high per write.
- Slot types: the undefined value 3 is written as absent: a field written with 3 (or reset to 3
  by ``SLOT_TYPE_RST``) stores 0, reads back 0, and the device channel controller sees absent
  (an assertion checks that no field holds 3).
- Device channel timeout: DEVCH_TIMEOUT drives every device channel's ``timeout_i`` from its
  flops; each channel's ``to_evt_o`` pulses (bit s slot s, bit NUM_SLOT + b bridge slot b) set
  PD_TO_SLOT of its domain ([3:0] slots, [15:8] bridges), the domain's PD_DEVCH_TO bit and
  IRQ_DEVCH_TO, one cycle after the pulse.
- Reset values: CLK_CFG 0x100, PD_WEIGHT 0x0101, INRUSH_BUDGET 0x3FF, ACK_TIMEOUT 0x1000,
  INRUSH_AGE 0x40, PD_SLOT from ``SLOT_TYPE_RST``, everything else zero.

Resets
------

Every flop of the block, in both clocks, is reset by the power-on reset only: ``arp_regs``,
the dispatcher and the FIFOs' aon ends by the aon_clk reset, the APB slave and the FIFOs' apb
ends by ``por_ni`` through its own reset synchronizer in apb_clk. The APB reset ``presetn_i`` is
not the reset of any flop.

Why presetn_i is not a flop reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A reset asserts asynchronously. Applied to the apb ends of the two FIFOs only, it would put the
write and read pointers of each FIFO out of step with the other end. Applied to both ends (through
a second synchronizer in aon_clk), its assertion changes the aon
ends' outputs (command valid, command word, response ready) at an arbitrary point of an aon_clk
cycle, while the dispatcher that samples them is not in that reset: a command popped at that
instant could be captured half old, half zero and executed as a write to an arbitrary register.
And a command already popped before the reset still answers after the release, when its late
response could be taken by the next read.

APB reset as a flush, and the epoch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``presetn_i`` enters ``arp_apb_if`` through an ``arp_sync2`` (reset value low, so the flush is
active during power-on reset) and acts, while the synchronized value is low, as a synchronous
flush of the transfer state:

- The slave goes to IDLE and completes nothing (PREADY and PSLVERR low; PRDATA keeps its last
  value). A command being pushed in the flush's first cycle still enters the FIFO (a posted write
  in PUSH has already had its PREADY); a posted write waiting for room and a read or checked
  write, pushed or not, are abandoned.
- The FIFOs keep their contents. Commands pushed before the flush execute in aon_clk in order,
  including an abandoned read or checked write: its effect (for PD_DEP) takes place and its
  response returns.
- The slave keeps an epoch (5 bits, reset by power-on only) and a flag "a response is owed" (set
  when a read or checked write enters the FIFO, cleared when its response is taken). A flush that
  finds the flag set, or pushes such a command in its first cycle, advances the epoch once and
  clears the flag. Every command carries the epoch of its transfer; the dispatcher keeps the epoch
  of the command in flight (taken at its pop, because posted writes behind it may replace the
  execute register before the response is loaded) and returns it in the response.
- In RSP the slave takes the response at the FIFO head only if its epoch equals the current one;
  any other response is popped and dropped. Outside RSP every response is dropped.

Why the epoch never matches a stale response: one command with a response is owed per epoch, and
the epoch advances only when such a command is abandoned, so each advance since a stale command
was pushed belongs to a distinct command pushed at or after it; all of these are still owed their
responses while the stale one is (responses return in command order). Owed commands sit in the
command FIFO (16), the execute register (1), the response register (1) or the response FIFO (2):
at most 20 at once, plus the current transfer's, fewer than the 32 epoch values. So the epoch
cannot wrap onto a stale response's epoch while that response is still on its way, and since
every stale command was pushed before the current transfer's, its response arrives first and is
dropped.

Cost and requirement: presetn_i takes effect 2 to 3 apb_clk rising edges after it falls, and
apb_clk must run while presetn_i is low for at least 3 rising edges (an APB reset held for less
with the clock stopped is not seen). The first transfer after the reset may wait behind the
commands still draining, like any transfer. The APB protocol assertions of the slave are off from
the fall of ``presetn_i`` until the cycle after the flush ends, when the requester is in reset.

Assertions
----------

- APB side: a posted write's push is taken (FIFO push only with room); only decoded, mapped
  commands are pushed; PREADY only in an access phase and PSLVERR only with PREADY; the
  requester's setup is followed by an access phase and holds its signals while PREADY is low; no
  setup phase while a transfer is in progress; at most one command with a response owed per
  epoch; no completion in the cycle after a flush; PREADY, PSLVERR and the push known.
- Dispatcher: one-hot decode (at most one block, at most one index per block, exactly one domain
  for PD_REQ and PD_DEP); commands arrive with a writable class and need_rsp exactly for reads
  and checked writes; ``pol_push_o[d]``, ``dep_wr_o`` and the response held stable while not
  taken; pop only when valid; one response in flight, loaded only for the command in flight and
  never over an unpushed one; a ``done`` pulse only for an issued row write; only a non-secure
  command is dropped, a dropped command completes in its first cycle unless it is a read held by
  the read hold, and only a dropped command answers PSLVERR from the attribute check. Read hold:
  no read (``rd_o``) and no row write offer executes within RD_HOLD cycles of another command's
  execute cycle (checked against a shift register of the execute cycles, independent of the
  count), only a command with a response is held, and the count stays between 1 and RD_HOLD.
- Policy status: a fault clear in progress at the sequencer is seen only while the domain waits
  in FAULT.
- Attribute check: a secure command is never dropped or recorded; a dropped command is a
  violation; a split register is never dropped; the attributes hold in the cycle after every
  read (its field mask is formed then). Command FIFO: the command the aon side rebuilds from an
  entry equals the command register at every push. Security range: a violation never reaches the
  range's strobes; the lock never falls and the attributes hold while it is set; a non-zero count
  has a valid record.
- Read mux: a read of a unit range finds every file of the block unselected, at most one range
  per read (the dispatcher checks at most one block and one index per block every cycle);
  the clock and reset file's selects are one-hot. Register block: at most one
  fault-clear pulse per cycle, one block per write, a violation only for a non-secure command.
  Interrupts: each line equals OR(IRQ_RAW AND IRQ_EN) of its bank in every cycle; an event sets
  its pending bit; a secure-only source never has a non-secure instance.

Area
----

In ASAP7 the block's cells are mostly its flops (a flop, the inverter of its QN output and, for
a register with an enable, a 2:1 select) and its read selects. The block was reworked for area
with no change of function and every latency and wait state above unchanged:

- Read selects where the constants are seen. Each register file presented every word of its
  block at its ports (32 global words, 16 per domain, 2 per clock, one per reset domain) and the
  read mux selected among them; with the hierarchy kept (``make synth-units``), the mux saw none
  of the words' constant bits and selected every bit of every word. Each file now selects its
  own word by the word offset and its one-hot select, so the words' unmapped bits drop out in
  the file, the mux receives one word per file, and stage 1 is one register instead of four.
  The security range's file gives its word to that register too, in place of a read register
  of its own and a stage-2 term; the stage-2 terms are those of the units' ranges served.
- Decode from address bit fields. The attribute check decoded the resource with the package's
  resource function evaluated over the whole map, a generic result (kind, range, index, field
  position) followed by selects sized for the largest map (32 domains, 12 ranges of 8
  instances, a field at a variable position); it now decodes block by block from the address
  fields and selects among the configured instances only.
- Storage only for what carries information: command FIFO entries of 60 bits (63: address bits
  [1:0] and ``need_rsp`` are rebuilt), an execute register without the epoch (kept apart from
  the pop), ``need_rsp`` and address bits [1:0], a read's two-bit field kind in place of its
  32-bit mask, pending bits and IRQ_EN bits only for the interrupt sources served.
- Not changed, because they are specified or carry information: the command FIFO's depth (16,
  "Command FIFO depth" above), the response register and the response FIFO (2, the smallest),
  the APB flops, and every RW field (all are implemented and read back).

The unit ranges' register files share one ending, ``arp_sub_rsp`` (the instance word select,
the read register and the events), and PLL_EVT and DVFS_EVT store only their implemented bits;
those count in their units.

Measured with a quick Yosys run of the Bring-up configuration, not the flow: ``read_slang`` of
``rtl/arp_pmu_bringup.f`` with the hierarchy kept (``--keep-hierarchy``, as the flow's front end
does), then for each of ``arp_apb_if`` and ``arp_regs`` as top, ``synth`` with the hierarchy
kept, ``dfflibmap`` on the ASAP7 sequential library and ``abc`` on its combinational libraries
(RVT, typical corner), and ``stat``. The flow maps for speed and buffers, so its counts are
higher (``make synth-units`` gave the block 22,085 cells before this rework, see the synthesis
section); the ratio is the figure to compare. Cells:

===================================  ==========  ==========
Module (cells include submodules)    Before      After
===================================  ==========  ==========
``arp_apb_if``                       5,240       5,060
- of it the command FIFO             4,228       4,033
- of it the response FIFO            375         375
``arp_regs``                         10,198      6,030
- ``arp_reg_rdmux``                  4,615       332
- ``arp_reg_access``                 416         165
- ``arp_reg_dispatch``               649         502
- ``arp_regs_glb`` with ``arp_irq``  697         760
- of it ``arp_irq``                  576         500
- ``arp_regs_pd``, each of three     767         926
- ``arp_regs_clkrst``                637         742
- ``arp_regs_sec``                   253         197
Register block                       15,438      11,090 (-28.2 %)
===================================  ==========  ==========

The same run on Phone (``rtl/arp_pmu_phone.f``): ``arp_apb_if`` 5,260 before, 5,042 after;
``arp_regs`` 58,021 before, 38,741 after (the read mux 25,084 and 507; each domain's file 956
and 1,136; the clock and reset file 4,470 and 5,821; ``arp_irq`` 2,138 and 1,834); the block
63,281 before and 43,783 after (-30.8 %).

Before is the main line this rework started from, after is this branch. The register files grow
by their read selects, which the read mux loses many times over. A third was not reached: the
command FIFO is 36 % of the block after the rework (960 flops of storage, each with its enable
select, and the head's 16:1 select, fixed by its specified depth and the common FIFO), and the
other flops hold specified fields that are all read back; each is a flop, an inverter and a
select in ASAP7. Not run for this rework: the flow's own counts (``make synth-units``) and
its timing.

Timing
------

apb_clk (2.5 ns) carries the class decode (comparators on constants), the value checks (a 32-bit
compare with the key), the transfer state and the FIFO write and read ends. aon_clk (5 ns): the
longest paths are the FIFO head mux into the execute register, the one-hot decode into the write
enables of every register, and the stage-1 AND-OR of the domain block (16:1 per domain, then 24
domains, 32 bits). The first synthesis run of the specification's synthesis section (Phone, slow
corner, before placement, the register block as it was before its split into register files, with
the same read mux) found no failing path: worst setup slack +2796 ps in aon_clk and +1409 ps in
apb_clk. So no register stage was added and the latency figures above stand. The run with the
unit ranges' register files wired in has not been made.

Security split: apb_clk gains only the flop of PPROT[1] in the command register. In aon_clk the
attribute check lies between the execute register and the write enables, the selects and the pop:
address decode of the resource, the selection of one attribute bit (the clock's by its power
domain: a 64:1 select at Phone) and the drop decision, which also decides whether the execute
stage completes and so the FIFO pop. No synthesis of the block with the split has been run yet;
make synth on Phone measures it.

Area rework ("Area" above): the paths keep their depth. The read word of a domain is still a
16:1 select in its file, ORed over the domains into the stage-1 register; the read's field mask
is now formed in stage 2 from the attribute flops (a 4:1 select of the attribute vectors) in
front of the AND into the response register, beside the unit ranges' AND-OR. No flow synthesis
or timing of the reworked block has been run here (the quick Yosys run counts cells only).

What was run
------------

Verilator ``--lint-only -Wall`` and slang (no warnings) on ``arp_regs`` and ``arp_apb_if`` at
Bring-up and Phone sizes; the Yosys elaboration check (``read_slang -D SYNTHESIS``, hierarchy,
proc, no latch, ``check -assert``) of both at both sizes; the Verible format check; the smoke
simulation named above, which is not part of the test suite. The unit's tests are written
separately, from the specification.

For the security split: ``make lint`` and ``make elab`` on both configurations, and the existing
top-level tests named in the landing's record (secure accesses only: they check that a secure
master sees the first release's map). A directed smoke simulation of the Bring-up configuration,
not part of the test suite, made non-secure and secure accesses (a public read, secure register
reads and writes with and without ERR_EN, a non-secure PD_DEP write, the violation record and its
interrupt, a non-secure power domain's request with its DONE interrupt on ``irq_ns_o``, the move
of that pending bit to ``irq_s_o`` when the domain becomes secure, with exactly one line high in
every cycle, a violating W1C write of a split register, the lock). The security tests of the
test plan are written separately, from the specification.

For the area rework ("Area"): ``make lint`` (Verilator ``-Wall``, slang and the C driver; the
Verible format check of the changed files) and ``make elab`` on both configurations; a Yosys SAT
proof that the reworked attribute check and the one it replaced give the same drop, violation,
PSLVERR, write mask and read mask on every input (attributes zero past the configured counts, as
the security range drives them), at Bring-up and Phone sizes; the Bring-up top-level tests (every
test of the Bring-up bench, 107, with the wake-up timer's unit tests) and the Phone tests
``top_reset_phone``, ``top_apb_phone``, ``top_sec_viol_phone``, ``top_sec_irq_phone`` and
``top_sec_random_phone_s2``, with the results of the main line: every test that passed passes, and
the listed known failures fail with the same reads at the same times. A bounded equivalence check
outside the test suite (SymbiYosys, smtbmc with yices) of the block's aon side, ``arp_regs``
before and after at Bring-up sizes from the same reset on the same inputs (every command at the
FIFO head decoded as the APB slave pushes it: a mapped class, need_rsp for reads and checked
writes, address bits [1:0] zero), found no difference on any output in the first 8 cycles; its
run to 10 cycles was stopped at its 900-second limit in the ninth.

For the read hold ("Read hold"): ``make lint`` and ``make elab`` on both configurations; the Bring-
up register, map and unit tests named by the register block's test list (91 tests: APB, PRESETn,
reset, security map and random, system controller, governor, AVS, PLL, DVFS, thermal and emergency
tests, with the unit benches of the sequencer's reset, the system controller, the asynchronous FIFO
and the dependency matrix), of which 88 pass (86 were run before the fix that records a held
violating read once; the five that failed then were run again after it, with the fault-clear,
security-map and APB tests): ``top_sec_random_bringup_s1`` fails on two reads (PD_STATUS busy,
CLK_STATUS) that the bench's register model predicts as at the read's old execute cycle, and
``top_sys_mix_random_bringup_s1`` and ``_s2`` fail (a wake cause in SYS_STATUS; a case the random
test did not reach); all three pass with the hold disabled, and the two system tests were not
analysed to the end. A directed simulation of the Bring-up top level outside the test suite, which
measured the read figures of "Latency" and read DVFS_STATUS behind DVFS_REQ, PLL_STATUS behind the
enable of an OFF PLL and RST_STATUS behind a software reset assert, each showing the command (with
the hold disabled in a temporary, uncommitted edit of the dispatcher, the first two showed the old
values). On Phone, ``top_apb_phone`` passes (no wait state on posted writes; reads up to 22 wait
states). The unit-by-unit latencies of the table were traced in the RTL where the table says so; the
others are the stated latencies of the units.
