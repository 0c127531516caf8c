Test plan: formal proofs
========================

SymbiYosys proofs of small control blocks (``make formal``), each property also run as
concurrent SVA in Verilator by a unit bench of the same wrapper (part of ``make test``).

Flow
----

- ``dv/formal/<proof>.sby``: one proof per file, two tasks. ``prove``: mode prove (unbounded,
  the engine named per proof below). ``cover``: mode cover, ``smtbmc yices`` to the depth named
  per proof; every cover statement must be reached, so that no proof is vacuous. The design is
  read by ``read_slang -D FORMAL`` (the reader also defines SYNTHESIS); the files are listed in
  the ``[files]`` section and read from the proof's folder.
- ``dv/formal/fv_<block>.sv``: a wrapper around the unchanged unit. It holds the environment
  rules (``FV_ASSUME``: assumptions in the formal flow; in simulation assertions on the bench's
  stimulus, so that the bench is shown to keep them), the properties (``FV_ASSERT``) and the
  covers (``FV_COVER``: in simulation a hit count; a cover never hit fails the run). Each is one
  clocked expression, the form the formal reader takes (``dv/formal/fv_prop.svh``). The unit's own
  ``ARP_ASSERT_EXPR`` assertions are proved as well; its ``ARP_ASSUME_EXPR`` lines, if any, are
  assumptions.
- The properties are written from the specification's section of each block (:doc:`units_power`,
  :doc:`common`, and the microarchitecture sections where they fix a behaviour at the ports),
  against a model of the ports in the wrapper; none is taken from the RTL. Where a proof
  needs more than the properties to be inductive (k-induction), it adds lemmas that equate the
  model's state with the unit's registers (``l_*``, hierarchical references into the unit); they
  are proved like every property and add no assumption, but they name the unit's registers and
  follow a renaming.
- ``dv/formal/run_formal.py`` (``make formal``) runs every task of every ``.sby`` in parallel
  (four at a time) into ``build/formal/<proof>_<task>/``, a time-out of 900 s per task, and prints
  one line per proof: PASS only when every task ends PASS. A failed assertion, an unreached cover,
  an undecided proof (UNKNOWN), an elaboration error, a time-out or a missing tool is a FAIL, and
  ``make formal`` then fails. A task listed in ``dv/formal/known_failures.txt`` (name
  ``<proof>_<task>`` and its reason; empty now) is reported KNOWN-FAIL when it fails and does not
  fail the target; a listed task that passes is noted.
- Unit benches: ``dv/formal/tb_fv_<block>.sv``, listed in ``dv/formal/tests.txt`` (tests
  ``fv_*``): random stimulus that keeps the environment rules, two seeds each.

Proofs
------

Run times are wall-clock seconds on the shared, loaded machine of the last run (prove / cover);
they vary with the load by several times.

``fv_qch``: Q-Channel combiner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Configuration: ``NUM_PORT`` 4, ``PORT_MASK`` 4'b1011 (three present ports, one absent). Prove:
``abc pdr``. Cover: depth 20.

Environment (the Q-Channel rules): every controller changes QREQn only once its handshake is
complete (QACCEPTn equal to QREQn and QDENY low) or to raise it after a deny; the bridge lowers
QACCEPTn only on a request (QREQn low, QDENY low), raises it only on QREQn high, raises QDENY only
on a request not accepted, lowers it only on QREQn high, never shows QDENY with QACCEPTn low; in
reset every channel is quiescent (QREQn and QACCEPTn low). The bridge pins change at aon_clk
edges in the model; an asynchronous bridge is a synchronous one with more delay, which the rules
allow.

Properties: on every present controller port the Q-Channel device rules (QACCEPTn falls only on a
request, rises only on QREQn high; QDENY rises only on a request not accepted, falls only on QREQn
high; never QDENY with QACCEPTn low); absent ports drive nothing; on the bridge port the
controller rule (QREQn changes only after the bridge's handshake completed, or rises after a
deny). N-to-1: the bridge is quiescent (QREQn low, QACCEPTn low, QDENY low) while any controller
is stopped; the bridge entry starts only for a controller request; the last controller's QACCEPTn
rises only after the bridge's rose; a controller is denied only after the bridge denied, and every
controller then requesting is denied with it; a denied controller's QDENY falls only after the
bridge's QDENY fell since that deny; while another controller is stopped an entry is accepted and
an exit completed in the next cycle; each present controller's QACTIVE is the bridge's QACTIVE two
or three cycles earlier.

Covers: every present controller stopped after the bridge ran; an entry accepted while another
controller holds the bridge; the last exit; a bridge deny passed to two controllers in one cycle;
a denied controller completing; a controller request while the bridge exits.

``fv_async_fifo``: asynchronous FIFO
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Configuration: ``DEPTH`` 4, ``WIDTH`` 3; two clocks, free inputs of the model (``multiclock on``:
any ratio, any phase, edges in any order). Prove: k-induction (``smtbmc yices``, depth 20 model
steps) with lemmas: the model's counts equal the FIFO's binary pointers, the Gray copies match,
each synchronized pointer lies between the other side's pointer and its own, the tracked word
sits in its entry while in the FIFO, and a late status view has already entered the
synchronizer. Cover: depth 40 model steps.

Environment: each side's reset is low at the start and released once, at an edge of its own
clock (as its reset synchronizer releases it); the two releases are in either order. The tracked
sequence number is constant and free. No other rule: wvalid_i and rready_i are free.

Properties: no overflow (wready_o only while fewer than DEPTH words are in); no underflow
(rvalid_o only while a word is in); order (the word presented when the read count equals the
tracked number is the word written with that number: nothing lost, duplicated or reordered); the
head holds while rvalid_o and not rready_i; each status view late by at most two edges of the
observing clock (rvalid_o not low at a third read edge in a row with a word in; wready_o not low
at a third write edge in a row with room). Metastability is not modelled: a synchronizer flop
takes the value at its input.

Covers: full with DEPTH words in; a tracked word beyond the first pointer wrap read and checked;
each status view late by the full two edges.

``fv_hs_cdc``: handshake CDC
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Configuration: ``WIDTH`` 2; two free clocks as for the FIFO. Prove: k-induction (``smtbmc
yices``, depth 20) with lemmas: request, acknowledge and their synchronizer flops change one stage
at a time around the four-phase ring, the words in flight are the one held at the source while
the request is up and not acknowledged plus the one presented, and the tracked word is the word
held where it is. Cover: depth 40. Environment as for the FIFO.

Properties: at most two words in flight (one held at each end, as the microarchitecture
describes): src_ready_o only while fewer than two are in flight; src_ready_o low in the source
cycle after an accept; no word presented that was not sent or was presented already; order, by
the tracked word as for the FIFO; the presented word holds until taken. Latency is not a property
here (the cell's unit bench measures it).

Covers: two words in flight; a tracked word beyond the first wrap of the counters taken and
checked.

``fv_seq_timer``: switch sequencer timers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counter block of the design: the delay counter and the acknowledge-timeout counter of
``arp_seq_timer`` (rules: :doc:`uarch_seq`, "Timers"). Full widths (8-bit delay, 16-bit limit);
every input free. Prove: k-induction (``smtbmc yices``, depth 6) with lemmas equating the model's
counts with the two counters. Cover: depth 12.

Properties: the delay is done exactly in the cycles in which the ticks seen since the load, that
cycle's included, reach the delay loaded (at once for a delay of zero, and after reset); the wait
has expired exactly in the cycles in which it has lasted its limit or longer, counted from a
restart or from the first cycle of waiting (a limit of zero: never; a limit lowered below the
length so far: at once).

Covers: a delay of three or more ticks done; a wait of three or more cycles expired; an expiry
after the limit was lowered.

``fv_inrush``: inrush arbiter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Configuration: ``NUM_PD`` 3 (the Bring-up size), and as further prove tasks ``NUM_PD`` 2 and 1;
full widths (8-bit weights, 10-bit budget, 8-bit age threshold). Prove: k-induction (``smtbmc
bitwuzla``, depth 2, the design flattened and optimized first) with lemmas that equate the model
with the arbiter's registers (grants and weights held, wait counts, arrival order, last winners,
the budget assertion's exception flags) and state the arrival order as a strict order consistent
with the wait counts. Cover: depth 16, ``NUM_PD`` 3.

Environment (the requester rules): req stays high until the grant pulse and falls in the cycle
after it; the kind of a waiting request does not change; a release only of a weight held; a
request while two are held only in a cycle that releases one. Weights, classes, age threshold
and budget are free in every cycle (register writes at any time).

Model: per domain the weights held, oldest first, each sampled in its decision cycle (the cycle
before the pulse) with a flag "above the budget at its grant"; the wait of the current request
and the arrival order; per class the last winner. Properties, checked in the pulse cycle against
the decision cycle: at most one grant per cycle; a grant only to a request waiting in the decision
cycle; at most two grants held per domain; ``in_use_o`` equal to the model's sum of the weights
held; a grant only when the weight kept plus its own fits the budget or nothing is kept;
``cfg_err_o`` exactly with the grant of a weight above the budget; the budget invariant with the
two exceptions of the specification (a weight above the budget held alone, every other weight
held zero; the budget lowered below the weights held, until they fit again); a second request
granted only when no first request waits; while a first request is aged only an oldest aged one
granted, and one granted when all the oldest aged fit; no bubble (with no request aged, a
candidate that fits is served in the next cycle); a grant only to a candidate; latency-critical
candidates first; round robin within a class (no candidate of the class nearer after its last
winner). No starvation bound is proved: the specification gives none (a grant waits for the
releases of the others).

Covers: two grants held; a second request granted; a weight above the budget granted; an aged
grant with a nonzero threshold; an aged request blocking a fitting one; a latency-critical grant
over a waiting candidate of the other class; a grant with two candidates; the budget lowered
below the weights held; a grant that fills the budget exactly.

Status: proved at ``NUM_PD`` 3, 2 and 1 in a run of ``make formal``, ``NUM_PD`` 3 in 198 s;
under a heavier load the same task has also timed out (at the earlier 300 s limit, and a separate
run with bitwuzla went 15 minutes undecided), so the limit per task is 900 s; a time-out is still
a failure.
Before the design was flattened and optimized for the solver, yices left the induction step at
``NUM_PD`` 3 undecided for 25 minutes, and ``abc pdr``, which takes the assertions one by one,
proved 64 of the 83 (lemmas included) in 20 minutes. The base
case and every cover pass; the wrapper's bench runs every property in simulation. The bench also
found a false alarm of the unit's own budget assertion (with a zero weight held, a weight above
the budget granted as a second grant lost its exception flag on the release of the older grant);
the unit now keeps one flag per grant held, which lemma ``l_over`` states.

Not proved
----------

- The policy unit's request queue: it is not a separate module (its pointers sit in
  ``arp_pd_policy``), so it has no proof of its own; its single-expression assertions run in
  simulation.
- No credit counter exists in the design; the counter block proved is the sequencer's timers.
- The FIFO and handshake CDC proofs do not model metastability or a reset of one end alone
  (outside the cells' contract); they take one configuration each.

Fault check
-----------

Each proof was run on a scratch copy of the RTL with one planted fault (never in the product):

=================  ==================================================  ===========================
Proof              Fault (one line)                                    Result
=================  ==================================================  ===========================
``fv_async_fifo``  full compare inverts only the top Gray bit          FAIL, ``p_no_overflow``
                                                                       (counterexample, step 11)
``fv_async_fifo``  head read from the entry after the read pointer     FAIL, ``l_hold`` (step 8)
``fv_hs_cdc``      source ready without waiting for the acknowledge    FAIL, the cell's
                   to fall                                             ``a_src_one_pending``,
                                                                       ``l_occ`` (step 15)
``fv_qch``         an entry accepted in ENTRY before the bridge        FAIL, the unit's
                   accepted                                            ``a_held_quiet`` (step 9)
``fv_qch``         an exit completed at once in QUIET without another  FAIL, ``p_last_exit``
                   holder                                              (step 3)
``fv_seq_timer``   the timeout compared with the limit, not limit - 1  FAIL, ``p_to_expired``
``fv_seq_timer``   the delay done only at a count of zero              FAIL, ``p_dly_done``
=================  ==================================================  ===========================

Run times
---------

Last run of ``make formal`` on the shared machine (load average about 70 on 8 cores), prove /
cover, seconds: ``fv_qch`` 7 / 5 to 8, ``fv_async_fifo`` 9 to 12 / 6, ``fv_hs_cdc`` 7 / 10 to 14,
``fv_inrush`` 198 (``NUM_PD`` 3; earlier runs timed out), 39 to 69 (``NUM_PD`` 2) and 5 to 6
(``NUM_PD`` 1) / 6 to 7, ``fv_seq_timer`` 2 / 1 to 2. The whole target took about 3.5 minutes,
nearly all of it the arbiter at three domains; a time-out stops the task's solvers as well.
