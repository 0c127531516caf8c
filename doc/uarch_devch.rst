Device channel controller microarchitecture (arp_devch, arp_devch_slot)
=======================================================================

One instance per power domain, in aon_clk: the LPI distributor of the reference paper "Low Power
Design Using Arm Low Power IP Components", Section 6.3 (expander and sequencer modes). Behaviour at
the ports: :doc:`units_power`, section "Device channel controller".

Structure
---------

::

   req_i --> controller FSM (todo, accepted, deny) --start/exit/back--> slot engine [s] --> pins
               ^                                                             |
               +------------------- busy, done, deny ------------------------+
   pins --> arp_sync2 --> slot engines (external slots); combiner outputs --> bridge engines
   synchronized PACTIVE / QACTIVE, bridge QACTIVE --> activity OR --> act_o flop

Chain: external slots 0 .. ``NUM_SLOT``-1, then bridge slots ``NUM_SLOT`` + b. Files:
``arp_devch_slot.sv`` (one engine per slot), ``arp_devch.sv`` (synchronizers, controller,
activity); the file list orders the engine first.

- Synchronizers: one ``arp_sync2`` for PACCEPT/PDENY, one for PACTIVE, one for
  QACCEPTn/QDENY/QACTIVE of every external slot, all reset low (devices reset with QACCEPTn low).
  Bridge slot inputs come from the combiners' aon_clk flops and are used directly.
- A bridge slot outside ``BRG_MASK`` has no engine: its QREQn output is tied low (the reset level),
  its inputs are ignored and it is absent from the chain.
- A slot that is absent, or of the other channel type, holds its outputs at their last value (the
  reset values if never used): QREQn low, PREQ low, PSTATE OFF after reset.

Slot engine (arp_devch_slot)
----------------------------

The engine runs one handshake per ``start_i`` with the slot type of the request (held by the
controller). ``done_o`` is combinational: high in the cycle the completing synchronized response is
seen, so the controller can start the next slot in that same cycle.

==========  =====================================================================================
State       Meaning
==========  =====================================================================================
IDLE        no handshake
PSET        PSTATE changed; PREQ rises in the first cycle PACCEPT and PDENY are both low
PREQ        PREQ high, waiting for PACCEPT or PDENY
PREL        PREQ low, waiting for PACCEPT and PDENY low
QWAIT       QREQn driven to the requested level, waiting for QACCEPTn equal to it (or QDENY on an
            entry)
QDENY       entry denied: QREQn raised again, waiting for QDENY low
==========  =====================================================================================

==========  ================================================  ========  =========================
From        Condition                                         To        Action
==========  ================================================  ========  =========================
IDLE        start, P-Channel                                  PSET      PSTATE <= target (or the
                                                                        saved previous PSTATE
                                                                        for a back-out); save old
IDLE        start, Q-Channel                                  QWAIT     QREQn <= exit ? 1 : 0
PSET        PACCEPT and PDENY low                             PREQ      PREQ <= 1
PREQ        PACCEPT or PDENY                                  PREL      PREQ <= 0; note deny
PREL        PACCEPT and PDENY low                             IDLE      done (deny if noted);
                                                                        after a deny PSTATE <=
                                                                        saved previous
QWAIT       QACCEPTn == QREQn, QDENY low                      IDLE      done
QWAIT       QREQn low, QACCEPTn high, QDENY high              QDENY     QREQn <= 1
QDENY       QDENY low                                         IDLE      done, deny
==========  ================================================  ========  =========================

PSTATE changes one cycle before PREQ rises and is stable while PREQ is high. After a P-Channel
deny PSTATE returns to the value the device kept, changed only once PREQ, PACCEPT and PDENY are
all low.

Controller
----------

==========  =====================================================================================
State       Meaning
==========  =====================================================================================
IDLE        no request; a rising ``req`` starts the first slots in the same cycle
FWD         entry or exit handshakes of the request
BACK        backing out the slots that accepted an entry that was denied
ACK         ``rsp.ack`` high (with ``denied``) until ``req`` falls
==========  =====================================================================================

At the request (IDLE and ``req`` high) the controller samples ``slot_type_i`` (value 3 acts
absent), ``dist_mode_i``, the direction (entry when ``mode`` is below ON) and the PSTATE of the
mode. ``todo`` = the present slots.

Start selection, every cycle of IDLE-with-request, FWD and BACK: when no engine stays busy past
this cycle and no entry deny has been seen in the forward phase, start either every slot of
``todo`` (expander) or one (sequencer: the lowest of ``todo`` for an entry, the highest for an exit
and for a back-out); started slots leave ``todo``.

=========  ==================================================================  ======  ==========
From       Condition                                                           To      Action
=========  ==================================================================  ======  ==========
IDLE       ``req``, no slot present                                            ACK     not denied
IDLE/FWD   entry deny seen, no engine busy any more, some slot accepted        BACK    todo <=
                                                                                       accepted
IDLE/FWD   entry deny seen, no engine busy any more, none accepted             ACK     denied
IDLE/FWD   no deny, todo empty, no engine busy, nothing started                ACK     not denied
IDLE       ``req`` otherwise                                                   FWD     start
BACK       todo empty, no engine busy, nothing started                         ACK     denied
ACK        ``req`` low                                                         IDLE    ack low
=========  ==================================================================  ======  ==========

A slot's completion without deny in an entry adds it to ``accepted``. A P-Channel deny of an exit
(not allowed by the device rules) counts as completion: the slot stays at its old PSTATE and the
answer is not denied. A back-out is a Q-Channel exit (QREQn high) or a P-Channel handshake back to
the saved previous PSTATE; a P-Channel deny during a back-out is treated like an exit deny. A deny
at any chain position stops the forward walk (sequencer) or further starts (expander); slots
already started are waited for, then exactly the accepted ones are backed out.

Activity: ``ask`` = OR of every present P-Channel slot's synchronized PACTIVE (bit m asks mode m),
with the ON bit also set by any present Q-Channel slot's QACTIVE or present bridge slot's QACTIVE;
``act_o`` (a flop) is the highest mode asked. Slot types for the activity are the current
register values.

Latency (aon_clk cycles, devices answering in the cycle they see a change)
--------------------------------------------------------------------------

======================================================  =========================================
Path                                                    Cycles
======================================================  =========================================
``req`` high seen to slot pins (QREQn, PSTATE)          1 (every slot in expander mode; the first
                                                        slot in sequencer mode)
Q-Channel slot: start to done                           3 (QREQn flop, two synchronizer flops)
P-Channel slot: start to done                           7 (PSTATE, PREQ, 2 sync, PREQ low, 2 sync)
bridge slot, bridge held by another domain              2 (combiner answers in one cycle)
bridge slot, bridge handshake needed                    5 (see :doc:`uarch_combiner`)
sequencer mode: done of slot k to pins of slot k+1      1 (next start in the done cycle)
last done to ``rsp.ack``                                1
no slot present: ``req`` to ``rsp.ack``                 1
``req`` low to ``rsp.ack`` low                          1
Q-Channel deny: QDENY seen to QREQn high                1; done when QDENY low is seen (3 more)
deny seen (nothing outstanding) to first back-out pins  2 (BACK state, then the engine's flop)
======================================================  =========================================

Examples: expander exit with only Q-Channel devices (the wake path): ``req`` at t, QREQn high at
t+1, ack at t+4. Sequencer-mode entry of Q, P, bridge (held elsewhere): 3 + 7 + 2 + 1 = 13 cycles
to the acknowledge.

Errors
------

- Device deny: back-out as above, ``denied`` with ``ack``. A P-Channel deny on exit: ignored (slot
  stays at its old PSTATE). QDENY with QACCEPTn low from a device (not compliant) or PACCEPT with
  PDENY: assertion; the engine waits (no completion) for a compliant response.
- A device that never answers leaves the request outstanding (the handshake may not be
  abandoned); the handshake timeout below reports it.

Handshake timeout
-----------------

Input ``timeout_i`` (aon_clk cycles, 0 off), output ``to_evt_o`` (bit s: external slot s, bit
``NUM_SLOT`` + b: bridge slot b), a registered one-cycle pulse per late handshake.

A slot starts only in a cycle in which no other engine stays busy (expander mode starts every slot
of a phase in one cycle; sequencer mode one at a time), so every handshake in progress began at the
last start. One counter per domain (``to_cnt_q``, saturating) counts the cycles since that start,
and a flag (``to_fired_q``) remembers that its pulse was given. In a cycle c with ``to_waited`` =
0 if a slot starts in c, else ``to_cnt_q``: if the start is armed (not yet fired, or a start in c)
and ``to_waited`` = ``timeout_i`` - 1, the pulse in c+1 carries every slot still busy after c
(busy and not completing in c, or starting in c). A slot started in cycle s and not complete by
s + T - 1 therefore pulses in s + T; the flag then holds until the next start. The handshake is
not touched: it completes whenever the device answers.

Assertions
----------

Per slot engine (concurrent): PSTATE stable while PREQ is high (which also means set before PREQ
rises); PREQ rises only with PACCEPT and PDENY low and falls only after one of them; QREQn changes
only when the previous handshake completed (QACCEPTn equal to QREQn and QDENY low) or to raise it
after a deny. Per engine (single expressions): no QDENY with QACCEPTn low on a Q-Channel slot, no
PACCEPT with PDENY on a P-Channel slot, no start while busy, no start of an absent slot.
Controller: four-phase rules of ``req_i`` / ``rsp_o`` (request held until acknowledged, mode stable,
acknowledge follows the request); at most one busy engine in sequencer mode; no start outside a
request; no start of an absent slot; a back-out only of accepted slots; no engine busy while
acknowledging; a timeout pulse only for a busy slot and at most one per start; known values on the
response, the activity, the timeout pulses and every pin output.

What was run
------------

Verilator lint (-Wall) and slang with Phone (4 slots, 8 bridges) and Bring-up (2, 2) sizes and an
empty bridge mask; Yosys elaboration check at both sizes; a smoke simulation (not part of the test
suite) (two domains sharing a bridge: Q, P and bridge slots, both distributor modes, deny at each
chain position, chain and back-out order, through-ON pairs leaving the devices quiesced).

Handshake timeout: lint at both sizes; a designer's scratch simulation (outside the repository):
expander and sequencer exits with one late Q-Channel device (one pulse, for that slot only, in
cycle s + ``timeout_i``, and the handshake completing when the device answers), a device
answering in time (no pulse), ``timeout_i`` = 0 (no pulse) and 1 (one pulse per handshake).
