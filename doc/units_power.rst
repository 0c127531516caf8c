Power-control units
===================

This section gives the behaviour that every power-control unit presents at its ports (the ports
are those connected in ``arp_pmu_top``). Each unit's microarchitecture (state machines, pipeline
stages, latency in aon_clk cycles) is in its own section.

.. toctree::
   :maxdepth: 1

   uarch_regs
   uarch_policy
   uarch_devch
   uarch_combiner
   uarch_dep_matrix
   uarch_seq
   uarch_inrush
   uarch_cluster

Register and interrupt block (arp_apb_if, arp_regs, arp_irq)
------------------------------------------------------------

- ``arp_apb_if`` (apb_clk): APB4 slave. In the setup phase it decodes the access class
  (``arp_reg_class``) and checks PSTRB and command values; in the access phase it either answers
  at once (decode error: PSLVERR; posted write: PREADY high in the first access cycle and the
  command pushed into the FIFO, provided the FIFO has room) or pushes the command and holds PREADY
  low until the response arrives (reads, checked writes). PREADY is a flop. One transfer at a time
  (APB4 has no outstanding transfers).
- Command FIFO (``arp_async_fifo``, apb -> aon) of ``arp_reg_cmd_t``; response FIFO (aon -> apb) of
  ``arp_reg_rsp_t``. The command FIFO is deep enough that back-to-back posted writes (one per two
  apb_clk cycles) never see it full while the aon dispatcher drains one command per aon_clk cycle.
- ``arp_regs`` (aon): the dispatcher pops one command per aon_clk cycle. A PD_REQ command is
  pushed into its domain's policy queue; if that queue is not ready, the dispatcher stalls (the
  command stays at the FIFO head). Other writes update registers. A PD_DEP write goes to the
  dependency matrix and waits for its response; reads go through a pipelined read mux (at least
  one register stage between the register file and the response FIFO); each response is pushed
  into the response FIFO in command order.
- Wake inputs: each ``wake_i`` bit passes an ``arp_sync2``; ``pd_wake_o[d]`` =
  OR of (synchronized wake AND ``PD_WAKE_MASK[d]``), registered. A rising edge of ``pd_wake_o[d]``
  is reported by the policy unit as a wake event.
- The delay tick ``dly_tick_o`` is a pulse every (DLY_PRESCALE + 1) aon_clk cycles (every cycle at
  reset).
- ``fault_clr_o[d]`` is a one-cycle pulse on a PD_FAULT_CLR write with bit 0 set; it goes to the
  domain's policy unit, which passes it on to the switch sequencer.
- ``sys_rst_req_o`` is a one-cycle pulse on a SYS_RST write of the key.
- ``arp_irq`` (inside arp_regs): raw status, enable, registered level ``irq_o``. Sources as the
  register section lists.

Domain policy unit (arp_pd_policy)
----------------------------------

- Queue: ``QDEPTH`` entries of ``arp_mode_e``; ``push_ready_o`` is high while not full. Requests
  are executed in order, one transition at a time.
- Software mode (``dyn_en`` = 0): the own target is the mode at the queue head; with the queue
  empty it stays the mode of the last request served (after a DENIED result: the mode the domain
  stayed in; after FAULT: OFF), so a domain released by the dependency matrix returns to its own
  target. A request is popped when the transition that serves it completes (DONE, DENIED or
  FAULT).
- Dynamic mode (``dyn_en`` = 1): the own target is the highest of the software floor, the device
  activity (``dev_act_i``: the highest mode any device's PACTIVE bit asks for, ON for any QACTIVE)
  and ON while the wake level is high. The target rises at once; it falls only after the activity
  has stayed below the current mode for ``idle_hyst`` consecutive aon_clk cycles. Queue pushes in
  dynamic mode are accepted and discarded (the queue is flushed while dynamic mode is on).
- Emergency OFF (``emerg_off_i``, a level from the thermal manager's emergency sequence, and
  ``emerg_retry_i``, cycles): while it is high the effective target is OFF, above the queue, the
  dynamic target, wake and ``raise_i``; the queue is held empty and pushes are accepted
  (``push_ready_o`` high) and dropped; a transition already started completes first; a domain
  leaving ON still waits for ``children_clear_i`` (the dependency rule holds, and ``need_on_o``
  stays high while the domain is ON or in a transition that uses ON, since a child may not stay
  ON under a parent that leaves); a denied attempt completes as usual (result DENIED, denied
  event) and the next attempt starts no earlier than ``emerg_retry_i`` cycles after the cycle of
  that completion, for as long as ``emerg_off_i`` stays high; a domain in FAULT stays in FAULT
  (a software fault clear then ends at OFF). In the product ``emerg_off_i`` falls only with
  power-on reset; if it falls, the software target is the settled mode (it follows the settled
  mode during the emergency, as in dynamic mode), so in software mode the domain stays where the
  emergency left it, while dynamic mode and raises apply again at once.
- Cluster hold (``clu_hold_i``, ``clu_mode_i``, from the cluster unit whose cluster domain this
  is): while high, the own target is the lower of the own target and the cluster's idle mode.
  A transition under the hold that ends DENIED leaves the hold unapplied until the hold falls
  (the cluster unit lowers it after a deny and counts the residency again), so a denied entry
  is never retried before a new residency count.
- Effective target: OFF during an emergency, else ON when ``raise_i`` is high, otherwise the own
  target. Every transition
  reports its result (``last_result`` and an event pulse), also one started by ``raise_i`` or by
  the dynamic target; only the transition that serves a queue entry pops it.
- ``need_on_o``: high while the settled mode is ON, while a transition that uses ON
  (``arp_pair_uses_on``) is in progress or about to start, and while the effective target is ON.
  ``is_on_o``: high while the settled mode is ON, no transition is in progress and the effective
  target is ON. A transition leaving ON starts only after ``is_on_o`` has been low for one cycle,
  so that a child's registered ``parents_ready`` has fallen before the parent moves.
- Dynamic mode details: an ``idle_hyst`` of 0 acts as 1; a deny restarts the hysteresis count.
- A transition from mode A to effective target B (A != B) starts when the domain is idle, not in
  FAULT, and: if B is ON or the pair runs through ON, ``parents_ready_i`` is high; if A is ON and B
  is below ON, ``children_clear_i`` is high (otherwise the domain waits; a wait is not a result).
- Orchestration, in order:

  1. If A is ON: device channel entry (``devch_req`` with mode B). If the channel answers
     denied, the request completes DENIED (``evt.denied``), the mode stays A, the queue goes on.
  2. Sequencer request (``seq_req`` with mode B). Result DONE: the settled mode becomes B. Result
     DENIED (a clock device denied): device channel exit to ON, then the request completes DENIED.
     On a pair through ON the deny can only come in the down half, with the hardware already ON:
     the domain then stays ON (settled mode ON, devices exited), the request completes DENIED and
     the own target becomes ON.
     Result FAULT: the request completes FAULT, ``evt.fault`` pulses, the domain waits in FAULT
     until the sequencer reports the fault cleared, then reads OFF. The software fault clear
     (``fault_clr_i``) reaches the sequencer through the policy unit (``seq_clr_o``), in the same
     cycle when the devices are quiesced.
  3. If B is ON: device channel exit (``devch_req`` with mode ON), started when the sequencer
     answers (reset released, isolation off, clocks possibly still exiting). The request completes
     DONE (``evt.done``) once the exit is answered and the sequencer's ``rsp.mode`` reads ON
     (every clock of the domain in RUN); if the sequencer enters FAULT first (a timeout of the
     clocks' RUN), it completes FAULT once the exit is answered. A fault clear of such a domain
     first runs the device entry to OFF (``devch_req`` with mode OFF) and passes the clear to the
     sequencer only once it is accepted; a deny refuses the clear (the domain stays in FAULT,
     last result DENIED, ``evt.denied``; a later clear tries again).

  A request whose mode equals the settled mode completes DONE at once, without any handshake.
- Abort: a transition leaving ON that started under the cluster hold, or in dynamic mode with
  PD_CTRL abort enable set, is cancelled when the effective target is ON before the point of no
  return, the start of the sequencer's first switch step: during the device channel entry (taken
  at its acknowledge), or during the sequencer request through the sequencer's cancel
  (``seq_req.cancel``), which the sequencer takes in its clock stop, isolation, retention save
  and reset stages and answers ABORTED with mode ON once it has undone them. The devices exit
  (device channel exit to ON) and the request completes ABORTED (``evt.aborted``; no DONE or
  DENIED event; PD_STATUS [26:24] the stage); a deny of the entry, or of the clock stop, still
  completes DENIED. Past the point of no return the transition completes and the domain comes
  back up at once.
- Status: the fields of ``arp_pd_sts_t``; ``last_result`` holds the result of the last completed
  request; ``clk_idle`` is ``clk_idle_i`` while the settled mode is ON.

Cluster idle unit (arp_cluster)
-------------------------------

- One per cluster (``NUM_CLUSTER``), with one register file (``arp_cluster_regs``, range
  0x3800). Inputs: every domain's ``need_on_o``, status and events from the policy units, the
  dependency rows (``row_o`` of the dependency matrix). Output per cluster: the hold (level),
  its idle mode and its cluster domain index; ``arp_pmu_top`` routes the hold to the cluster
  domain's policy unit (``clu_hold_i``, ``clu_mode_i``).
- Behaviour, registers, cycle counts and the wake latency target: :doc:`uarch_cluster`.

Device channel controller (arp_devch)
-------------------------------------

- Slots: ``NUM_SLOT`` external slots, each P-Channel, Q-Channel or absent by ``slot_type_i``
  (sampled at the start of each request), then ``NUM_BRIDGE`` internal Q-Channel bridge slots, of
  which only those in ``BRG_MASK`` are present. Chain order: external slots 0 .. NUM_SLOT-1, then
  bridge slots in bridge order.
- Every input pin passes an ``arp_sync2``; outputs are flops.
- A request ``req`` with mode M below ON is an entry: Q-Channel slots drive QREQn low and wait for
  QACCEPTn low (accept) or QDENY high (deny); P-Channel slots drive PSTATE = ``arp_mode_pstate(M)``,
  then PREQ high, and wait for PACCEPT (accept) or PDENY (deny), then drop PREQ and wait for the
  response to fall. A request with mode ON is an exit: Q-Channel slots raise QREQn and wait for
  QACCEPTn high; P-Channel slots run the PREQ handshake with PSTATE ON.
- Handshake timeout (``timeout_i``, aon_clk cycles, 0 disables): a slot whose handshake
  (entry, exit, back-out, or the completion of a deny) started in cycle s and has not completed
  by cycle s + ``timeout_i`` - 1 pulses its bit of ``to_evt_o`` for one cycle in cycle s +
  ``timeout_i`` (bit s for external slot s, bit ``NUM_SLOT`` + b for bridge slot b); at most
  one pulse per handshake. The handshake is not abandoned (the LPI rules forbid withdrawing a
  request before its response): it goes on and completes normally if the device answers later.
  The register block records the pulses (``PD_DEVCH_TO``, ``PD_TO_SLOT``, interrupt
  ``IRQ_DEVCH_TO``).
- Expander mode: every present slot is requested in the same cycle; responses in any order. If any
  slot denies, the controller waits for every outstanding response, then backs out exactly the
  slots that accepted (Q-Channel: QREQn high, wait QACCEPTn high; P-Channel: PREQ handshake back
  to the previous PSTATE), then answers ``ack`` with ``denied``. A denying Q-Channel slot is
  completed by raising QREQn and waiting for QDENY to fall.
- Sequencer mode: entry walks the chain one slot at a time in chain order, each slot's response
  before the next request; exit runs in reverse chain order. A deny at position k stops the walk
  and backs out slots k-1 .. 0 in that (reverse) order.
- A P-Channel deny on an exit is not allowed by this specification's device rules; the controller
  treats the slot as exited at its old PSTATE and answers without ``denied``.
- The acknowledge rises when every present slot has completed; it falls after ``req`` falls. With
  no slot present the acknowledge follows the request in the next cycle.
- ``act_o``: the highest mode asked by any present slot's synchronized activity (P-Channel: the
  highest set bit of PACTIVE; Q-Channel: ON while QACTIVE is high; bridge slots: ON while the
  combiner's QACTIVE is high).
- LPI rules checked by assertions on every slot: PSTATE stable while PREQ is high; PREQ not
  raised while PACCEPT or PDENY is still high; QREQn not changed between its change and the
  response; QDENY and QACCEPTn low never both seen from a device (protocol error flag).
- Reset: QREQn low, PREQ low, PSTATE OFF (every domain resets OFF).

Q-Channel combiner (arp_qch_combiner)
-------------------------------------

- ``NUM_PORT`` controller-side Q-Channels (only those in ``PORT_MASK`` are present; the others are
  ignored and answer nothing), one device-side Q-Channel to the bridge (pins, synchronized inside).
- The bridge is held quiescent while any present controller holds QREQn low.
- A controller's QREQn falling is accepted (its QACCEPTn falls) once the bridge is quiescent
  (bridge QACCEPTn low): at once if another controller already holds it there, otherwise after the
  combiner has driven the bridge's QREQn low and the bridge accepted.
- A bridge QDENY denies every controller waiting for entry (their QDENY rises); the combiner then
  raises the bridge QREQn, and each denied controller's QDENY falls after that controller raises
  its QREQn and the bridge's QDENY has fallen.
- A controller raising QREQn while the bridge is held by another controller completes at once
  (its QACCEPTn rises). The bridge exits (bridge QREQn high, wait QACCEPTn high) only when the
  last controller exits; that controller's QACCEPTn rises after the bridge's.
- A controller request arriving while the bridge is exiting waits until the exit completes, then
  starts a new entry.
- QACTIVE of the bridge is fanned out to every present controller.
- Protocol assertions on both sides; reset: bridge QREQn low, every controller QACCEPTn low
  (every domain resets OFF with its bridges quiescent).

Dependency matrix (arp_dep_matrix)
----------------------------------

- Table A[child][parent], written one row at a time (``wr_i``, valid/ready; ready is low while
  the closure is recomputed). ``row_o`` gives the rows for register reads.
- Cycle check of a row write of child c with parent set P: refused when c is in P or when some p
  in P has c among its ancestors (T[p][c] of the closure T). A refused write changes nothing;
  ``rsp_o.done`` pulses with ``error``. An accepted write replaces the row, pulses ``done``, and
  starts the closure recompute (Warshall, one pivot per cycle, NUM_PD cycles, ``busy_o`` high);
  the next write waits for it.
- Outputs, registered, from the current table A: ``raise_o[p]`` = OR over children c of A[c][p] and
  ``need_on_i[c]``; ``parents_ready_o[c]`` = AND over parents p of ``is_on_i[p]``;
  ``children_clear_o[p]`` = no child c of p has ``need_on_i[c]`` high.
- Reprogramming while transitions are in flight: transitions already started complete; the new
  table governs every decision from the cycle after the write is accepted; a newly added parent of
  a domain that is ON is raised, and the child is not forced down.
- Reset: table empty.

Switch sequencer (arp_pd_seq)
-----------------------------

- Behaviour: :doc:`sequences`. The sequencer holds the domain's hardware mode (``rsp.mode``,
  OFF at reset) and acknowledges a request only after every step and delay is done.
- Every segment acknowledge passes an ``arp_sync2``. Outputs are flops.
- Inrush requests (see the arbiter below): ``req`` until the grant pulse (low in the cycle after
  it), segment enable in the cycle after the grant, ``rel`` in the cycle the segment's
  synchronized acknowledge is seen. While a segment's acknowledge is awaited, the chain requests
  the next segment's grant (from the second cycle after the enabling grant), so it may hold two
  grants; the next segment's enable then rises at the end of the cycle the current acknowledge is
  seen. With switch models that answer at once and no contention a segment takes three aon_clk
  cycles from the previous segment's acknowledge being seen to its own (enable flop, two
  synchronizer flops), the first segment of a step four (request, grant flop, enable flop, two
  synchronizer flops less the request cycle shared with the previous step's end).
- The acknowledge to the policy unit of a transition to ON is given in the cycle isolation goes
  off, after reset release, while the clock Q-Channels may still be exiting (:doc:`sequences`);
  ``rsp.mode`` reads ON once the clocks report RUN, and the sequencer takes its next request only
  then.

Inrush arbiter (arp_inrush_arb)
-------------------------------

- Per domain d: ``req_i[d].req`` (level: waiting for a grant), ``req_i[d].ram`` (weight kind),
  ``req_i[d].rel`` (one-cycle pulse: release the oldest weight held). ``gnt_o[d]`` is a
  registered one-cycle pulse. The requester drops ``req`` in the cycle after the pulse; it holds
  each weight until a ``rel`` pulse releases it, oldest first; it holds at most two grants (a
  request while two are held is allowed only in a cycle that releases one); ``rel`` and ``req``
  may be high in the same cycle.
- The weight of a grant is ``lgc_weight_i[d]`` or ``ram_weight_i[d]`` by ``ram``, sampled at the
  grant and remembered until its release (a register change does not alter a held weight).
- ``in_use`` is the sum of the weights held (both of a domain holding two). The weight kept K is
  ``in_use`` less the weights released in the same cycle; the slack is ``budget_i`` - K (negative
  when software has lowered the budget below the weights held).
- First and second requests: a request of a domain that holds no grant after this cycle's
  release is a first request; one of a domain that still holds one is a second request (the next
  segment's, asked early). Only a first request becomes aged: a first request that has waited
  ``age_i`` cycles or more without a grant is aged (its wait counts from the request's start,
  also while it was a second request).
- Several grants per cycle, at most one per domain, decided in the cycle before their pulses:

  1. Candidates: while any first request is aged, the oldest aged requests (the aged requests no
     other aged request is older than; requests that started waiting in the same cycle are tied);
     otherwise every waiting request, first and second.
  2. Order of the candidates: every first request before every second request; within each,
     latency-critical (``lat_crit_i``) before the others; within each of these four groups, the
     round-robin order of the class: the domains with an index above the class's last winner in
     ascending index order, then the others in ascending index order (ascending from index 0 while
     the class has had no winner since reset). Both groups of a class use its one last winner.
  3. Prefix rule: S(d) is the sum of the weights of the candidates from the first in the order up
     to and including d. Every candidate with S(d) <= slack is granted. Weights are not negative,
     so the grants are a prefix of the order and their weights together fit the slack.
  4. Fallback, when the prefix rule grants nothing (the first candidate's weight alone exceeds the
     slack): one grant at most, to the first candidate in the order whose own weight fits (weight
     <= slack, or K = 0), looking only at first requests while any first request waits and only
     at the first candidate of the order while a first request is aged.
  5. Round robin: a class with a grant in the cycle takes as its last winner the granted domain of
     the class that comes last in the class's round-robin order of step 2 (first and second
     requests together, by index from the old last winner).

  Consequences: a second request is granted only in a cycle in which no first request waits or
  every waiting first request is granted too, so second requests use only budget that no other
  domain's first request asks for. While a first request is aged, only the oldest aged requests
  may be granted, from the first of the order, and nothing is granted while the first of them
  does not fit. Otherwise a candidate that does not fit holds back the candidates after it in
  that cycle (except for the fallback's one grant), and a cycle with no request aged in which a
  waiting first request fits (or, with no first request waiting, a second request fits) always
  gives at least one grant. With no request aged and the weights of all the waiting requests
  together within the slack, every waiting request is granted in the cycle.
- A weight above the budget is granted only by the fallback with K = 0, so alone, and
  ``cfg_err_o`` pulses with its grant pulse. Invariant: ``in_use`` <= ``budget_i`` except while
  such a lone grant is held (and except after software lowers the budget below the weights
  already held: no grant is then given until the weight kept fits); asserted and proved formally.
- ``in_use_o``: the current in-use sum.
- Latency budget: from a request (with the weight fitting and no competitor) to the grant pulse,
  one cycle; the sequencer's segment enable rises in the cycle after the grant.
