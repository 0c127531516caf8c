Full-queue stall bound
======================

A policy request (``PD_REQ``) to a domain whose request queue is full holds the register block's
dispatcher, and with it every later command of the APB port, until that queue has room. A queue
that does not drain (a domain held ON by the debug hold, a parent waiting for its children, a
domain in FAULT) would hold the port for ever, and every read and interrupt clear of the system
control processor would wait behind it. The stall bound limits that wait: after a programmed
number of aon_clk cycles the request is dropped, reported by a per-domain overflow event and its
interrupt source, and the commands behind it go on. While the queues have room nothing changes:
no wait state, no added cycle. The bound is built into the dispatcher (``arp_reg_dispatch``) and
the global register file (``arp_regs_glb``); it is the one feature after release 2.0 that is
active from reset.

Registers
---------

Global registers (the block's global page, :doc:`registers`, "Global registers").

=======  ==============  =====  ============  ======================================================
Offset   Name            Class  Reset         Fields
=======  ==============  =====  ============  ======================================================
0x078    QSTALL_LIMIT    RW     0x0010_0000   [23:0] LIMIT: aon_clk cycles a policy request may
                                              wait for room in a full queue after its first execute
                                              cycle (0: no wait, see below); [31:24] reserved, read
                                              zero, writes ignored. Byte enables honoured.
0x07C    PD_QOVF         W1C    0             bit d (d < NUM_PD): a policy request of domain d was
                                              dropped at the bound. Bits at and above NUM_PD read
                                              zero.
=======  ==============  =====  ============  ======================================================

Attributes (security split, :doc:`registers`, "Attribute of every register"): QSTALL_LIMIT is
secure only (it is shared by every domain: a non-secure read returns zero, a non-secure write has
no effect; both are violations). PD_QOVF is split as PD_DONE: bit d belongs to PD d, so a
non-secure read returns only the bits of non-secure domains and a non-secure write of one to a bit
of a secure domain is a violation (the non-secure ones in the same write are still cleared).

Reset value: 0x10_0000 = 1,048,576 aon_clk cycles, 5.24 ms at 200 MHz. It is far above the
time a queue takes to drain with the step delays, prescaler and timeouts at their reset values
(a transition then takes a few hundred cycles), so software that never writes the register sees
the first release's behaviour for every queue that drains within the bound, and a port that can
no longer hang. Software that programs long step delays, a large prescaler or long timeouts, under
which one transition can last longer than the bound, raises it; software that wants a shorter
bound lowers it.

LIMIT = 0 is not "no bound": it is the shortest bound. A request that finds its queue full in its
first execute cycle is dropped in that cycle; a request whose queue has room is pushed as before.
No value of the register makes the wait unbounded; the longest bound is 2^24 - 1 cycles
(about 83.9 ms).

Interrupt source 23, QOVF: power domain class (instance d is PD d; its pending bit is in the bank
of PD d's attribute, :doc:`registers`, "Interrupt lines and banks"). It is in ``IRQ_IMPL`` and
``IRQ_NS_SOURCES``: IRQ_EN stores bit 23 in both banks.

Behaviour, cycle by cycle
-------------------------

Let a PD_REQ of domain d (a command the attribute check passes: a request a non-secure master
makes to a secure domain is dropped by the check as before, executes in one cycle and never waits)
be in the execute register from cycle e\ :sub:`0` (its first execute cycle). In every cycle
e\ :sub:`0` + n, n = 0, 1, 2, ...:

1. If domain d's queue is ready (``pol_push_ready_i[d]``, not full), the request is pushed in that
   cycle and the execute stage completes, as in the first release.
2. Otherwise, if n = LIMIT (the value of QSTALL_LIMIT in that cycle), the request is dropped: it is
   not pushed, the queue's contents and level are unchanged, and the execute stage completes in
   that cycle, so the next command can be popped in the same cycle and executes from
   e\ :sub:`0` + n + 1. The drop is a one-cycle pulse for domain d in cycle e\ :sub:`0` + n:
   PD_QOVF bit d and the QOVF pending bit of instance d are set at the end of that cycle, so a read
   executed in cycle e\ :sub:`0` + n + 1 or later sees them, and ``irq_s_o`` or ``irq_ns_o``
   (the line of PD d's bank, if IRQ_EN bit 23 of that bank is set) is high from cycle
   e\ :sub:`0` + n + 1.
3. Otherwise the request stays in the execute register and the stage waits (n + 1).

So a request waits at most LIMIT cycles beyond its first execute cycle and is held at most
LIMIT + 1 cycles. QSTALL_LIMIT cannot change during a wait (a write to it is a command behind the
waiting request), so the bound that applies is the value written by the last QSTALL_LIMIT write
executed before e\ :sub:`0`. The wait counter is reset when each command completes; only a PD_REQ
that is not ready advances it, so a PD_DEP write waiting for the dependency matrix (which always
answers) is not bounded by it and never drops.

A request that is dropped is lost: it does not reach the policy unit and produces no DONE, DENIED
or other result; the overflow event is its only record. Software that sees PD_QOVF bit d set
knows that at least one of its requests to domain d since the bit was last cleared was dropped,
and reads PD_STATUS (queue level, effective target) to decide what to write again.

A drop and a write of one to PD_QOVF never fall in the same cycle (the dispatcher executes one
command per cycle, and in a drop cycle that command is the dropped PD_REQ); as for every
per-domain event, a hardware set in the cycle of a clear would win. Clearing PD_QOVF does not
clear the QOVF pending bit, nor the reverse.

What the APB side sees: while the request waits the command FIFO fills behind it (16 entries),
then the APB slave inserts wait states; once the request completes (pushed or dropped) the
dispatcher drains the FIFO at one command per cycle. A read or checked write behind the waiting
request waits for it and then takes its usual latency (:doc:`uarch_regs`, "Latency"). Each of the
at most 16 commands ahead of a read in the FIFO completes within LIMIT + 1 aon_clk cycles (a
PD_DEP write when the dependency matrix answers, which it always does), so every access of the
port completes in bounded time whatever state the domains are in. Posted writes to a domain whose
queue has room, and every other posted write, still complete with no wait state while the FIFO
has room.

Microarchitecture
-----------------

``arp_reg_dispatch`` keeps a 24-bit wait counter ``qstall_cnt_q``, reset to zero (power-on
reset), cleared in every cycle in which the execute stage completes, and incremented in every
cycle in which a PD_REQ is in the execute stage, not dropped by the attribute check, and its
queue is not ready. The drop condition is ``qstall_cnt_q == LIMIT`` in such a cycle (a compare
of two flops into the stage's completion and the FIFO pop; no register stage is added to any
path that was there). The counter cannot pass LIMIT (it stops at the drop), so it never wraps.
The dispatcher offers a PD_REQ to its queue (``pol_push_o[d].valid``) only in a cycle in which
that queue is ready, so an offered request is always taken in the cycle it is offered and a
dropped request was never offered: no request is withdrawn from the queue's interface (whose
hold assertion, valid held until ready, therefore still holds). The per-domain drop pulse
``qovf_o[d]`` is the domain select of the execute register ANDed with the drop condition; it goes to ``arp_regs_glb`` (PD_QOVF and the QOVF events), which holds
QSTALL_LIMIT and drives the limit to the dispatcher (``qstall_limit_o``).

Assertions (in the dispatcher): a PD_REQ is offered only to a ready queue; a waiting PD_REQ keeps
its domain and mode; the wait counter is zero whenever the execute stage holds a
command other than a waiting PD_REQ; it never exceeds LIMIT; a drop pulse names at most one domain
and only a PD_REQ that was not ready; a PD_REQ is never both pushed and dropped; no PD_REQ is in
the execute stage for more than LIMIT + 1 consecutive cycles. In the global register file: a drop
pulse of domain d sets PD_QOVF bit d and the QOVF pending bit of instance d.

Software
--------

``sw/arp_pmu_regs.h`` gives ``ARP_REG_QSTALL_LIMIT``, ``ARP_REG_PD_QOVF``, the reset value and
``ARP_IRQ_QOVF``; the driver has ``arp_pmu_qstall_set`` (secure view only) and
``arp_pmu_qovf_take`` (reads PD_QOVF and clears the bits it returns; both views, the non-secure
one sees and clears only non-secure domains).
