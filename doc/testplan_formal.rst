Test plan: formal proofs
========================

SymbiYosys proofs of small control blocks (``make formal``), each property also run as
concurrent SVA in Verilator by a unit bench of the same wrapper (part of ``make test``): five
blocks of release 1.0 (the Q-Channel combiner, the asynchronous FIFO, the handshake CDC, the
switch sequencer's timers, the inrush arbiter) and five of release 2.0 and the release after it
(the wake-up timer's timestamp and comparators, the energy counters, the security violation
record, the interrupt block, the system power-state controller's sleep handshake).

Flow
----

- ``dv/formal/<proof>.sby``: one proof per file, at least two tasks. ``prove``: mode prove
  (unbounded, the engine named per proof below). ``cover``: mode cover, ``smtbmc yices`` to the
  depth named per proof; every cover statement must be reached, so that no proof is vacuous. The
  design is read by ``read_slang -D FORMAL`` (the reader also defines SYNTHESIS); the files are
  listed in the ``[files]`` section and read from the proof's folder (a task at another size
  takes its parameters and files from a ``fv_<block>_<size>.f`` argument file there).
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
- The properties of the blocks of release 2.0 and after are written from :doc:`units_wkup`,
  :doc:`units_energy`, :doc:`registers` ("Security split" and the security range) with
  :doc:`uarch_regs` ("Interrupts"), and :doc:`units_sys_state`.
- A proof may have more prove tasks at other sizes (``prove_phone``, ``prove_bringup``: the
  configuration sizes of the shipped tops) and more cover tasks. A counter that needs 2^24 or more
  cycles from reset to reach its carry or saturation is covered by a ``cover_deep`` task that
  starts from a deposit of the counter flops instead of a reset (``FV_DEPOSIT``: a state the count
  reaches, the model's registers equal to it, as the unit benches deposit their counters); the
  prove task covers those states by induction, which starts from any state.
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
the budget assertion's exception flags), state the arrival order as a strict order consistent
with the wait counts, equate the arbiter's sum up to each candidate with the model's sum S(d) of
the decision cycle (``l_pfx``), and state that the weights held fit the status field
(``l_held_max``) and are those kept after the previous cycle's releases plus this cycle's grants
(``l_held_eq``). At ``NUM_PD`` 2 and 1 one task proves every property. At ``NUM_PD`` 3, where the
whole induction step is not decided within the limit although each group of properties alone is
decided in seconds, the proof is in nine parts, one prove task each (the wrapper's ``PART``):
1 the state lemmas with the grants held, ``p_grant_waiting``, ``p_one_per_domain`` and
``p_cfg_err``; 2 ``l_pfx``; 3 ``p_rule_prefix`` and ``p_rule_fallback``; 4 the other
properties of the grants; 5 ``l_held_max``; 6 ``p_in_use``; 7 ``l_held_eq``; 8 ``p_budget``;
9 the arbiter's own assertions. In part p the properties of part p are assertions, those of the
earlier parts are assumed in every cycle and those of the later parts in the cycles before the
current one only; parts 1 to 8 remove the arbiter's assertions (no part before 9 relies on
them). This is sound: in a first cycle in which some property failed, every property held in
the cycles before, so the earliest part with a property failing in that cycle would fail its
own proof. Cover: depth 16, ``NUM_PD`` 3.

Environment (the requester rules): req stays high until the grant pulse and falls in the cycle
after it; the kind of a waiting request does not change; a release only of a weight held; a
request while two are held only in a cycle that releases one. Weights, classes, age threshold
and budget are free in every cycle (register writes at any time).

Model: per domain the weights held, oldest first, each sampled in its decision cycle (the cycle
before the pulse) with a flag "above the budget at its grant"; the wait of the current request
and the arrival order; per class the last winner; the grants of the specification's rule,
computed from the decision cycle's view: the candidates (the oldest aged first requests while
one is aged, else every waiting request), their order (first before second requests,
latency-critical before the others, then the class's round-robin distance after its last
winner), the sum S(d) of the weights up to each candidate in that order, the prefix grants
(S(d) within the slack), and, when these are none, the fallback's one grant (the first of the
order among the first requests while any waits, only the first of the order while one is aged,
whose weight alone fits or with nothing kept). Each class's last winner moves to its granted
domain farthest in its round-robin order. Properties, checked in the pulse cycle against the
decision cycle: the grant vector equals the rule's, stated for its two cases: the prefix grants
when there are any (``p_rule_prefix``), else the fallback's (``p_rule_fallback``); a grant only
to a request waiting in the decision cycle and no domain granted in two cycles in a row (at most
one grant per domain and request); the weights granted in a cycle together within the slack,
except one grant with nothing kept; at most two grants held per domain; ``in_use_o`` equal to
the model's sum of the weights held; each grant only when the weight kept plus its own fits the
budget or nothing is kept; ``cfg_err_o`` exactly with the grant of a weight above the budget; the
budget invariant with the two exceptions of the specification (a weight above the budget held alone,
every other weight held zero; the budget lowered below the weights held, until they fit again);
a second request granted only when every waiting first request is granted in the same cycle;
while a first request is aged only oldest aged ones granted, and one granted when all the
oldest aged fit; no bubble (with no request aged, a waiting first request that fits, or with
none waiting a second one that fits, gives a grant in the next cycle); with no request aged and
the weights of every waiting request within the slack, all of them granted; a grant only to a
candidate; a normal first request granted only with every latency-critical first candidate that
fits; round robin within an order group (no candidate nearer after the class's last winner that
fits left while a farther one is granted). No starvation bound is proved: the specification
gives none (a grant waits for the releases of the others).

Covers: two grants held; a second request granted; a weight above the budget granted; an aged
grant with a nonzero threshold; an aged request blocking a fitting one; a latency-critical grant
while a fitting candidate of the other class waits; a grant with two candidates; the budget
lowered below the weights held; a grant that fills the budget exactly; two grants in one cycle;
every domain granted in one cycle; several prefix grants leaving a candidate that fits alone; a
fallback grant to a candidate after the first of the order; a second request granted beside a
first one; two aged requests granted in one cycle; grants of both classes in one cycle.

Status (``python3 dv/formal/run_formal.py fv_inrush``, the arbiter of several grants per cycle,
on two CPUs of the shared machine): PASS in 206 s in all. ``NUM_PD`` 3: ``prove_lemma`` 6 s,
``prove_sum`` 42 s, ``prove_rule`` 58 s, ``prove_grant`` 45 s, ``prove_held`` 5 s,
``prove_in_use`` 6 s, ``prove_held_eq`` 61 s, ``prove_budget`` 93 s, ``prove_unit`` 7 s (323 s
of solver time for the nine parts); ``prove_pd2`` 62 s, ``prove_pd1`` 3 s, ``cover`` 7 s (every
cover reached). The whole 3-domain induction in one task was undecided at the 900 s limit (and
with bitwuzla and no limit after 26 minutes, with yices after 15 minutes). Outside the suite, a
part with a property made false (``p_budget`` without its lowered-budget exception, or
``p_rule_prefix`` excluding every domain granted) fails. The wrapper's bench (``fv_inrush_s1``,
``fv_inrush_s2``: 40,000 cycles at ``NUM_PD`` 3) runs every property and cover in simulation
and passes. The whole ``make formal`` was not run.

``fv_wkup_timer``: wake-up timer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Configuration: ``NUM_WKUP_CMP`` 2, ``NUM_PD`` 3 (the Bring-up size); ``prove_phone``: 4 and 24.
Every input free (comparator registers and attributes may change in any cycle). Prove:
k-induction (``smtbmc bitwuzla``, depth 2) with lemma ``l_tp`` (the compare's previous timestamp
``{hi, lo delayed}`` equals the model's); yices leaves the induction step at 3 or more
comparators undecided for minutes, bitwuzla takes seconds. Cover: depth 12 from reset;
``cover_deep``: depth 8 from a deposit of the counter flops (a nonzero low half, no carry
pending, the previous low half one below it, the model's counts equal to them).

Model: the reference counter T, 64 bits, 0 in the first cycle after reset and plus one in every
cycle (modulo 2^64), and TP, the previous cycle's T (0 in the first cycle after reset); per
comparator the hit of rule 1 (``E`` and ``TP >= V``).

Properties: ``{ts_hi_o, ts_lo_o}`` equals T in every cycle (the split timestamp, the carry of the
low half taken by the high half a cycle later); the match, late (``TP > V``) and wake pulses of
rule 2 in the cycle after a hit and only then, the wake of a domain only through a comparator
whose attribute may wake it; the update port of rules 3 and 4 in the hit's cycle (a one-shot hit
clears the enable, a periodic hit advances the value by ``max(I, 1)`` modulo 2^64). The unit's
own single-expression assertions are proved with them.

Covers (from reset): a one-shot hit at its value, a late periodic hit with its match, two matches
in one cycle, a wake bit dropped by the attribute, the count at 5, and the unit's cover points
(one-shot, periodic, late, catch-up, two matches, masked wake). From the deposit: the cycle after
the low half's carry (``c`` set, ``ts_hi_o`` the new high word), a hit compared across the carry,
the wrap of the 64-bit count.

``fv_energy_acc``: energy counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Configuration: ``NUM_PD`` 2; ``prove_phone``: 24. Every input free (any 24-bit weight, any clear).
Prove: k-induction (``smtbmc yices``, depth 2; ``prove_phone`` on bitwuzla, three times faster
there), no lemma. Cover: depth 8 from reset; ``cover_deep``: depth 8 from a deposit of the
counter flops (any value, no carry pending, not saturated, the unit's checker registers with no
previous cycle).

Model: rule 7 of the counters per domain, a 48-bit counter E and its flag S: a clear gives 0 and
clears S; otherwise E becomes ``min(E + pw, 2^48 - 1)`` and S is set when ``E + pw`` exceeds
2^48 - 1.

Properties: the split form read as the microarchitecture gives it (saturated when ``sat`` is set
or ``hi`` is all ones with the carry set, the value then 2^48 - 1; otherwise
``(hi + carry) x 2^24 + lo``) equals ``{S, E}`` in every cycle, for every domain; the package's
read form ``arp_en_cnt_val`` (the read path's and the snapshot's) equals it; the unit's own
assertions (the value grows by the weight, a clear gives zero, a saturated counter holds).

Covers (from reset): a carry pending above 2^24, a clear with a carry pending, two carries taken.
From the deposit: the cycle the pending carry meets an all-ones high half (saturation seen), a
saturated counter holding under a weight, a clear of a saturated counter, both domains saturated,
and the unit's saturation cover (removed from the cover task from reset, where it is 2^24 cycles
away).

``fv_regs_sec``: security violation record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Configuration: the unit's default sizes; ``prove_phone``: 24 domains, 4 DVFS domains, 8 PLLs, 4
comparators. Prove: k-induction (``smtbmc yices``, depth 2) with lemma ``l_rec`` (the model's
record equals the unit's valid flag, count, and address and direction while valid). Cover: depth
16.

Environment (the register block's rules at the range port): one access per cycle; writes only to
the RW registers and to SEC_VIOL_CLR (its strobes all set, as for every CMD register); reads only
of mapped registers; a word address with each violation; and, in ``prove``, ``prove_phone`` and
``cover``, one command per cycle: no violation in the cycle of an access of the range. The tasks
``prove_same`` and ``cover_same`` drop that rule, so that a violation may share its cycle with a
SEC_VIOL_POP read or a SEC_VIOL_CLR (the specification gives the outcome: the clear takes the old
record, the violation starts the new one); the unit's own assertion that the two never meet
states the rule and is removed from those two tasks' model (``chformal``).

Model: the record kept per the specification (valid, the word address and direction of the first
violation after a clear, a count saturating at 255), cleared by SEC_VIOL_CLR with bit 0 set or by
a SEC_VIOL_POP read; an account since the last SEC_VIOL_CLR of the violations seen and of the
counts the SEC_VIOL_POP reads returned (taken from the read word, modulo 2^10), and whether a
record reached 255.

Properties: a SEC_VIOL_POP read returns the record as it stood before its cycle (valid, address,
direction, count in [27:20]; zero when empty); SEC_VIOL_INFO and SEC_VIOL_COUNT reads show the
record; lossless: while no record saturated since the last SEC_VIOL_CLR, the violations since
then equal the counts returned by SEC_VIOL_POP plus the record's count, so a violation landing
between two reads and clears, or in a read's own cycle (``prove_same``), is in exactly one
returned count or in the record: neither lost nor counted twice; the SEC_VIOL event pulses in the
cycle after each violation and only then. A saturated record's later violations are not counted,
as specified; the account then makes no claim.

Covers: a read returning three violations with a nonzero address; a read right after a violation
returning two or more; a violation right after a read with two or more returned before; a read
of an empty record after violations; a SEC_VIOL_CLR after reads and violations; with the
same-cycle tasks a violation in the cycle of a read of a valid record and in the cycle of a
SEC_VIOL_CLR. In simulation only (255 violations are beyond the cover depth): a read of a
saturated count.

``fv_irq``: interrupt block
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Configuration: 4 sources of 2 instances: source 0 with both instances, source 1 with one
(instance 1 absent), source 2 secure only, source 3 not served (``SRC_IMPL`` clear, no
instance). Prove: k-induction (``smtbmc yices``, depth 2) with lemma ``l_pend`` (the model's
pending bits are the unit's). Cover: depth 10.

Environment: a secure-only source's instances are secure in both attribute inputs; the attribute
in effect in a cycle is the next-cycle attribute given in the cycle before (the security range's
registers; secure after reset). Events, clears of both banks and enable writes are free.

Model: a pending bit per source and instance, set by its event, cleared by a write-one-to-clear
of the bank of its attribute in effect, an event in the cycle of the clear winning; per bank
IRQ_RAW (the OR of the source's pending bits of that world; the non-secure bank without the
secure-only sources), IRQ_EN (written whole, only the sources served, the non-secure one only the
sources with a non-secure bank) and IRQ_STATUS.

Properties: both banks' IRQ_RAW, IRQ_EN and IRQ_STATUS equal the model in every cycle; each line
equals the OR of its own bank's IRQ_STATUS in every cycle, also in the cycle an attribute changes,
so a pending bit reaches only the line of its world (``p_irq_s``, ``p_irq_ns``); set priority: an
event's pending bit is in the bank of its attribute in the next cycle whatever clear of either
bank shared its cycle; a secure-only source never shows in the non-secure bank, a source not
served has no bit; the unit's own assertions (each line its bank's OR).

Covers: an event winning over a clear of its bank; a pending bit moving from the secure line to
the non-secure one in one cycle and back; a secure clear of a source leaving its non-secure bit
pending; both lines high.

The interrupt block is being changed on another line of work at the time of this proof: the proof
is of the RTL of this landing.

``fv_sys_state``: system power-state controller, sleep handshake
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Configuration: 2 power domains, 1 DVFS domain of 2 points, 1 wake input, 1 comparator, 2 rows;
``prove_bringup``: 3, 1 of 4, 4, 2, 4 rows; ``prove_phone``: 24, 4 of 16, 32, 4, 8 rows. Every
input free (commands, rows, configuration, the request, wake sources, the policy units' status and
drops, the emergency and the trip), except the row index fields (SLEEP_ROW, each row's wake row),
which the register file keeps below NUM_SYS_ROW. Prove: k-induction (``smtbmc yices``, depth 2)
with lemmas ``l_st`` (the model's state against the unit's state register, in the unit's
encoding, and its served, HOLD, return, drop and first synchronizer flops), ``l_lvl`` (a
handshake in progress has its request served; an entry or an acknowledge in a high level of the
request means that request was served) and ``l_rows`` (the model's state and rows are in range).
Cover: depth 20.

The unit is read with FORMAL: its own single-expression assertions (``a_load_act``,
``a_load_rel`` and the rest) are proved with the wrapper's, and its cover points (among them
``c_load_after_leave`` and ``c_load_drop_rise``, each one expression over a registered previous
value) must be reached by the cover task. Its concurrent properties (``a_ack_rise``,
``a_ack_fall`` and the others written with implications) run in simulation only.

Model, from "Controller states", the transitions, "Wake condition" and "Sleep handshake": the
state (IDLE, MOVE, ENTER, SLEEP, EXIT), the request's two synchronizer flops, the served flag, the
acknowledge, the current and target rows, HOLD, the return flag, the move's drop, per domain the
system target (``act``, ``tgt``) and its load pulse, the wake cause and the events. A domain is
reached, leaves (a drop not standing in its load's cycle, FAULT, the emergency, the trip) and a
move completes as the section defines. The specification leaves four same-cycle orders open; the
model takes: a sleep request over a SYS_CMD of its cycle (the command refused with CMD_ERR), a
SYS_CMD over the completion of the move it replaces, a wake over the completion of the entry it
reverses, and the request seen low outside a handshake (IDLE or MOVE) as what lets a new request
be taken (inside a handshake the low is a wake cause). The unit agrees with each.

Properties: the acknowledge is high exactly in SLEEP and EXIT; it falls only in the cycle after an
exit completed (every domain of the exit reached or left); it rises at most once while the
synchronized request stays high, and an entry starts at most once in a high level and only while
the request is high (one taken request per high level); SYS_STATUS.REQ is the request two edges
late. Behind them, against the model in every cycle: every domain's system target (valid, mode,
load pulse), the current and target rows, ENTRY, EXIT, SLEEP, HOLD, the wake cause and the event
pulses (MOVE_DONE, WAKE_DONE, PARTIAL, CMD_ERR). SYS_PARTIAL, the counts and the DVFS requests
are not compared.

Covers: a sleep ended by a wake input with WAKE_DONE; an entry reversed by a wake other than the
request's fall; a partial entry returning to the wake row (cause [20]); the request withdrawn
during a sleep (cause [19]); the request kept high after the acknowledge fell, not taken again;
a second sleep.

Not proved
----------

- The policy unit's request queue: it is not a separate module (its pointers sit in
  ``arp_pd_policy``), so it has no proof of its own; its single-expression assertions run in
  simulation.
- No credit counter exists in the design; the counter block proved is the sequencer's timers.
- The FIFO and handshake CDC proofs do not model metastability or a reset of one end alone
  (outside the cells' contract); they take one configuration each.
- Wake-up timer: the register file (``arp_wkup_regs``: the timestamp snapshots, the comparator
  registers' write merge with the hardware update, the event registers) has no proof; the unit
  bench covers it. The count's carry and wrap are reached from a deposit, not from reset (2^32
  and 2^64 cycles).
- Energy unit: only the counters; the weight update (``arp_energy_wupd``) and the budget throttle
  (``arp_energy_thr``) have no proof. Saturation is reached from a deposit (2^24 cycles at the
  largest weight from reset).
- Security range: only the violation record and its event; the attributes, the lock and
  SEC_CTRL are not properties here (the unit's concurrent assertions on the lock run in
  simulation). The loss of a violation between a SEC_VIOL_INFO or SEC_VIOL_COUNT read and a
  later SEC_VIOL_CLR is specified (the reason for SEC_VIOL_POP) and not a property.
- Interrupt block: one small configuration (4 sources of 2 instances); the top level's 23
  sources of up to 24 instances are not run formally.
- System power-state controller: SYS_PARTIAL, the saturating counts and the DVFS requests are not
  compared with the model; the unit's concurrent properties written with implications run in
  simulation only.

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
``fv_wkup_timer``  ``ts_hi_o`` from ``hi``, not ``hi + c``             FAIL (induction), ``p_ts``,
                                                                       ``l_tp``, ``p_upd``
``fv_wkup_timer``  the compare ``TP > V`` instead of ``TP >= V``       FAIL (induction),
                                                                       ``p_upd``
``fv_wkup_timer``  the carry registered from bits 30:0 of ``lo``       FAIL (induction), ``p_ts``
``fv_energy_acc``  the high half does not add the carry                FAIL (induction),
                                                                       ``p_cnt``, the unit's
                                                                       ``a_add``
``fv_energy_acc``  saturation seen only by the flag, not by the        FAIL (induction),
                   carry into an all-ones high half                    ``p_cnt``, the unit's
                                                                       ``a_sat_hold``
``fv_energy_acc``  the counter held while a carry is pending and the   PASS: an equivalent change
                   weight is zero                                      (the carry waits in its
                                                                       flop, the value is the
                                                                       same)
``fv_regs_sec``    a clear restarts the count at zero despite a        FAIL (``prove_same``),
                   violation in its cycle                              ``l_rec``
``fv_regs_sec``    a SEC_VIOL_POP read does not clear the record       FAIL, ``l_rec``,
                                                                       ``p_info_word``
``fv_regs_sec``    a violation in a clear's cycle does not record its  FAIL (``prove_same``),
                   address                                             ``l_rec``
``fv_irq``         a clear wins over an event of its cycle             FAIL, ``l_pend``; the bench
                                                                       too
``fv_irq``         the non-secure line from the attribute in effect,   FAIL, ``p_irq_ns``, the
                   not the next one                                    unit's ``a_irq_ns_level``
``fv_irq``         a clear by the next attribute, not the one in       FAIL, ``l_pend``,
                   effect                                              ``p_raw_ns``
``fv_sys_state``   the served flag never set (a request taken again    FAIL, ``l_st``; without the
                   in its high level)                                  lemma, bounded search from
                                                                       reset: ``p_cause``,
                                                                       ``p_evt``, ``p_rows``,
                                                                       ``p_tgt`` (step 8); the
                                                                       bench: ``l_st``
``fv_sys_state``   the acknowledge dropped by a wake during EXIT       FAIL, ``p_ack_fall``
``fv_sys_state``   a domain reached without its effective target at    FAIL, ``l_st``, ``p_tgt``,
                   the system target                                   ``p_evt``, ``p_exit``; the
                                                                       bench: ``p_evt``
=================  ==================================================  ===========================

"FAIL (induction)": the induction step failed and the task ended UNKNOWN, a failure of ``make
formal``; the base case of depth 2 does not reach the fault. The energy fault marked PASS changes
no value at the ports: the counter's value is ``(hi + carry) x 2^24 + lo`` whether the pending
carry moves into ``hi`` now or with the next weight.

Run times
---------

Last run of ``make formal`` on the shared machine (load average about 70 on 8 cores), prove /
cover, seconds: ``fv_qch`` 7 / 5 to 8, ``fv_async_fifo`` 9 to 12 / 6, ``fv_hs_cdc`` 7 / 10 to 14,
``fv_inrush`` 198 (``NUM_PD`` 3; earlier runs timed out), 39 to 69 (``NUM_PD`` 2) and 5 to 6
(``NUM_PD`` 1) / 6 to 7 (the arbiter of one grant per cycle; for the present one see its
section), ``fv_seq_timer`` 2 / 1 to 2. The whole target took about 3.5 minutes,
nearly all of it the arbiter at three domains; a time-out stops the task's solvers as well.

The proofs of release 2.0 and after, ``python3 dv/formal/run_formal.py fv_wkup_timer
fv_energy_acc fv_regs_sec fv_irq fv_sys_state`` (18 tasks, four at a time, load average about 22
on 8 cores), seconds per task: ``fv_wkup_timer`` prove 3, prove_phone 5, cover 3, cover_deep 2;
``fv_energy_acc`` prove 3, prove_phone 25 (69 with yices in an earlier run), cover 1, cover_deep 2;
``fv_regs_sec`` prove 2, prove_phone 2, prove_same 2, cover 2, cover_same 2; ``fv_irq`` prove 2,
cover 2; ``fv_sys_state`` prove 2, prove_bringup 4, prove_phone 10, cover 4. Every task passed.
The whole ``make formal`` with them has not been run; the target's figure above is the release
1.0 run's. Their benches (``fv_wkup_timer_s1`` to ``fv_sys_state_s2`` in
``dv/formal/tests.txt``, two seeds each, 20,000 cycles, 30,000 for the system state) pass.
