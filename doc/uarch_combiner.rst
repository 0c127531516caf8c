Q-Channel combiner microarchitecture (arp_qch_combiner)
=======================================================

One instance per bridge, in aon_clk: the Q-Channel combiner of the reference paper "Low Power
Design Using Arm Low Power IP Components", Section 6.4. ``NUM_PORT`` controller-side Q-Channels
(one per power domain; only those in ``PORT_MASK`` exist) and one device-side Q-Channel to the
bridge. Behaviour at the ports: :doc:`units_power`, section "Q-Channel combiner".

Structure
---------

- Bridge inputs QACCEPTn, QDENY, QACTIVE pass one ``arp_sync2`` (reset low: the bridge resets with
  QACCEPTn low). Controller inputs come from the device channel controllers' flops in aon_clk.
- State: one bridge state machine, and per port two flops: QACCEPTn and QDENY to the controller.
  The bridge QREQn is a flop decoded from the next state. Controller QACTIVE is the synchronized
  bridge QACTIVE for every present port.
- A port outside ``PORT_MASK`` has its QACCEPTn, QDENY and QACTIVE tied low and its QREQn ignored.

Per port (present ports), from the port's QREQn and its two output flops:

- held: QACCEPTn low (the port holds the bridge quiescent);
- wants entry: QREQn low, QACCEPTn high, QDENY low;
- wants exit: QREQn high, QACCEPTn low.

Bridge state machine
--------------------

==========  =====================================================================================
State       Bridge QREQn / meaning
==========  =====================================================================================
QUIET       low; the bridge accepted; at least one port holds it
ENTRY       low; waiting for the bridge's QACCEPTn low or QDENY high
RUN         high; running, no port holds it
EXIT        high; waiting for QACCEPTn high; every holder is exiting
DENY        high (raised after a deny); waiting for QDENY low
==========  =====================================================================================

"Quiescent now" = QUIET, or ENTRY with the synchronized QACCEPTn low. "Keep" = ports held and not
exiting, plus ports accepted in this cycle.

=======  ===================================================  =======  ============================
From     Condition                                            To       Port actions (same cycle)
=======  ===================================================  =======  ============================
QUIET    keep non-empty                                       QUIET    accept every waiting entry;
                                                                       every exit completes
QUIET    keep empty (the last holders exit)                   EXIT     exits wait
ENTRY    QACCEPTn low                                         QUIET    accept every waiting entry
ENTRY    QACCEPTn high, QDENY high                            DENY     QDENY to every waiting entry
RUN      some port wants entry                                ENTRY    -
EXIT     QACCEPTn high, some port wants entry                 ENTRY    exits complete
EXIT     QACCEPTn high, none wants entry                      RUN      exits complete
DENY     QDENY low, some port wants entry                     ENTRY    -
DENY     QDENY low, none wants entry                          RUN      -
=======  ===================================================  =======  ============================

A denied port's QDENY falls in the first cycle in which that port's QREQn is high and the bridge's
QDENY is seen low (state other than DENY, or DENY with QDENY low). A port that asks for entry while
the bridge exits or is being denied waits: it is not accepted until the bridge has completed the
handshake in progress, then a new bridge entry starts in the same cycle that handshake completes.
Reset: QUIET, bridge QREQn low, every present port QACCEPTn low.

Latency (aon_clk cycles, bridge answering in the cycle it sees a change)
------------------------------------------------------------------------

===========================================================  =======================================
Path (from the cycle the controller's QREQn change is seen)  Cycles
===========================================================  =======================================
entry while the bridge is held (QUIET)                       1 (QACCEPTn low)
exit while another port keeps the bridge held                1 (QACCEPTn high)
entry from RUN                                               4 (bridge QREQn flop, 2 sync, QACCEPTn)
last exit                                                    4 (bridge QREQn flop, 2 sync, QACCEPTn)
bridge deny: entry to controller QDENY high                  4; QDENY falls 1 cycle after the first
                                                             cycle with the port's QREQn high and
                                                             the bridge's QDENY seen low
bridge QACTIVE pin to controller QACTIVE                     2 to 3 (synchronizer)
===========================================================  =======================================

Errors
------

- Bridge deny: every port waiting for entry is denied; the bridge QREQn is raised at once.
- A bridge showing QDENY with QACCEPTn low, or a controller changing QREQn before its handshake
  completed: assertion. A QDENY outside an entry is ignored.

Invariants (single expressions, for simulation and the formal flow)
-------------------------------------------------------------------

- A port holds the bridge (QACCEPTn low) only in QUIET with the bridge QREQn low, or in EXIT.
- QUIET always has a holder.
- The bridge QREQn flop equals "state is RUN, EXIT or DENY".
- QDENY and QACCEPTn low are never driven together to a controller.
- Ports outside ``PORT_MASK`` drive constants.
- In EXIT every holder has QREQn high (relies on the controller rule below).
- The bridge never shows QDENY with QACCEPTn low (synchronized; an assumption on the bridge for
  the formal flow).

Concurrent protocol assertions (simulation): per present port, QREQn changes only after its
handshake completed (QACCEPTn equal to QREQn and QDENY low) or to raise it after a deny; QACCEPTn
changes only towards the port's QREQn; QDENY rises only for a waiting entry and falls only after
QREQn rose. Bridge side: QREQn changes only after the bridge's handshake completed or to raise it
after a deny. For a proof, the controller rule and the bridge rule are the assumptions
(``ARP_ASSUME_EXPR`` with a registered copy of each port's QREQn); they are not yet written as
assumptions.

What was run
------------

Verilator lint (-Wall) and slang with 24 ports (3 present) and 3 ports (2 present); Yosys
elaboration check at both sizes; a smoke simulation (not part of the test suite) (two domains on one
bridge: entry, held entry, exit while held, last exit, bridge deny with back-out). No formal proof
has been run.
