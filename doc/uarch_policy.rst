Domain policy unit microarchitecture (arp_pd_policy)
====================================================

One instance per power domain, in aon_clk. Behaviour at the ports: :doc:`units_power`, section
"Domain policy unit". This section gives the structure, the state machine and the cycle counts.

Structure
---------

``arp_pd_policy`` keeps the unit's ports and instantiates six sub-modules, one per function of
the sections below, each in its own file of ``rtl/policy/``; the types they share (the state
machine's states ``arp_pol_st_e`` and the outcome of its cycle ``arp_pol_res_t``) are in the
package ``arp_pd_policy_pkg``.

=================  ===================================================  ==============
Module             Function (section)                                   Lines of logic
=================  ===================================================  ==============
arp_pd_queue       request queue, immediate pop, software target        112
                   ("Request queue", "Own target")
arp_pd_dyn         dynamic target: activity, hysteresis, floor          59
                   ("Own target")
arp_pd_tgt         own base target, system target and its drop,         71
                   cluster hold and its deny flag, debug hold, raise,
                   emergency ("Cluster hold"; :doc:`units_sys_state`,
                   "System target of a policy unit"; :doc:`units_dbg`)
arp_pd_start       start rule, ``need_on_o``, ``is_on_o``, emergency    82
                   retry count ("Start rule and dependency outputs",
                   "Emergency OFF")
arp_pd_fsm         transition state machine, abort (pending abort and   359
                   the sequencer's cancel), fault clear, request flops
                   ("Transition state machine", "Abort")
arp_pd_sts         last result, last abort stage, event pulses, status  90
                   ("Status")
arp_pd_policy      ports, the queue flush, the instances, the checks    195
                   across sub-modules
arp_pd_policy_pkg  package: ``arp_pol_st_e``, ``arp_pol_res_t``         17
=================  ===================================================  ==============

Lines of logic: lines that are neither blank nor comments (ports, declarations, logic and
assertions). The split moved every register and expression unchanged; the old single-module
``arp_pd_policy`` (626 such lines) and the new hierarchy were proved equivalent (below, "What
was run").

::

   push_i --> arp_pd_queue (QDEPTH x arp_mode_e, software target) --own_sw--+
                                                                            v
   cfg_i.floor, dev_act_i, wake_i --> arp_pd_dyn (hold + hysteresis) --own_dyn--> arp_pd_tgt
                      own base = dyn_en ? dynamic : software
                      own target = system target (valid, not dropped), else
                                   min(own base, clu_mode_i) under the applied cluster hold
                      effective target = emergency ? OFF : (dbg_hold_i or raise_i) ? ON : own
                                                                            |
   parents_ready_i, children_clear_i, is_on (last cycle) --> arp_pd_start --start--> arp_pd_fsm
                                                   |                            |      |
                                        need_on_o, is_on_o             devch_req_o  seq_req_o
                                                                                |
                       outcome (result, FAULT entry, refused clear, next settled mode)
                       --> arp_pd_queue, arp_pd_dyn, arp_pd_tgt, arp_pd_start, arp_pd_sts
                                                                                v
                                                                  arp_pd_sts --> sts_o, evt_o

The state machine's outcome of a cycle (``arp_pol_res_t``: the result of a transition that
completes, RES_NONE when none does; FAULT entry; a fault clear's refused entry; the settled mode
of the next cycle) is the one signal that goes back from ``arp_pd_fsm`` to the target
sub-modules: a DENIED or ABORTED result resets the software target and the dynamic hysteresis
to the settled mode, a FAULT sets the software target to OFF, all three drop the system target,
a DENIED result under the cluster hold sets the hold's deny flag, and a DENIED result during an
emergency loads the retry count.

Every decision is combinational from registers and registered inputs and lands in a flop: the
request flops, the state, the settled mode, the event pulses. ``need_on_o`` and ``is_on_o`` are
combinational from this unit's registers and the registered inputs; the dependency matrix
registers them. The sub-module boundaries add no register and no cycle.

Request queue
-------------

A circular buffer of ``QDEPTH`` entries (write pointer, read pointer, fill count). The pointers
wrap by comparison with ``QDEPTH - 1`` (no modulo). ``push_ready_o`` is "not full" OR dynamic
mode. A push is stored only in software mode; in dynamic mode the queue is held empty (pointers
and count cleared every cycle) and pushes are accepted and discarded.

An entry is popped:

- at once, when the domain is idle, not in FAULT, in software mode and the head equals the
  settled mode (result DONE, no handshake);
- when the transition that served it completes (DONE, DENIED or FAULT). A transition serves the
  head when, at its start, the queue was non-empty in software mode and the head equalled the
  transition's target. A transition started by ``raise_i`` towards a mode other than the head's
  does not pop it: the head stays pending until the effective target reaches it.

Own target
----------

Software mode: the queue head; with an empty queue, the software target register, which holds the
mode of the last popped request. That register becomes the mode the domain stayed in after a
DENIED result, OFF from a FAULT on (while the queue is flushed too: the settled mode still shows
the mode the failed transition left, and a FAULT ends at OFF), and otherwise follows the settled
mode while the queue is flushed (dynamic mode, emergency, trip, system target). So a
parent whose OFF request completed, and which a child's raise then brought back ON, returns to
OFF when the raise falls, while a denied request is not retried by itself.

Dynamic mode: ``act_lvl`` = highest of ``floor_mode``, ``dev_act_i`` and (ON if ``wake_i``). A
held target ``dyn_hold`` and a 16-bit counter implement the hysteresis:

- ``act_lvl`` >= ``dyn_hold``: ``dyn_hold`` <= ``act_lvl``, counter cleared;
- ``act_lvl`` < ``dyn_hold``: the counter counts consecutive cycles; at the end of the
  ``idle_hyst``-th consecutive cycle (``idle_hyst`` = 0 acts as 1) ``dyn_hold`` <= ``act_lvl`` and
  the counter clears;
- a DENIED result, or dynamic mode off: ``dyn_hold`` <= settled mode, counter cleared (a deny
  restarts the hysteresis instead of retrying at once).

The own target in dynamic mode is ``max(act_lvl, dyn_hold)``: a rise takes effect in the same
cycle as the activity (no register stage), a fall in the cycle after the hysteresis expired. The
compare ``counter + 1 >= idle_hyst`` is one 17-bit add and compare.

Cluster hold
------------

Inputs ``clu_hold_i`` (level) and ``clu_mode_i`` (``arp_mode_e``, below ON), from the cluster
unit that names this domain as its cluster domain (:doc:`uarch_cluster`; low for every other
domain). While ``clu_hold_i`` is high the own target, software or dynamic, is replaced by the
lower of it and ``clu_mode_i``; the effective target keeps its order (emergency OFF, then
``raise_i``, then the own target). Nothing else changes: the queue, the software target register
and the dynamic held target keep their rules (a queued request above the idle mode waits at the
head until the hold falls), and leaving ON follows the start rule below. The minimum is one
2-bit compare and multiplexer in front of the effective target's multiplexer.

A deny under the hold. A transition that completes DENIED while ``clu_hold_i`` is high sets the
flag ``clu_deny_q``; while it is set the hold is not applied (the own target is the software or
dynamic one, which the deny has just set to the settled mode, ON), and it clears in the cycle
after the first cycle with ``clu_hold_i`` low. The cluster unit sees the deny through its
pipeline and drops the hold in the third cycle after the completion (:doc:`uarch_cluster`),
while this unit's handshakes may be back at zero from the second: without the flag the lowered
target would start the entry again before the hold fell, and the hold's fall would then abort
that attempt. With it, the next attempt waits for the cluster unit's new residency count and
hold: a deny restarts the count, as it restarts a dynamic-mode domain's hysteresis. The
status's effective target reads ON in the cycles between the deny and the hold's fall. One flop
and an AND gate in front of the minimum.

Start rule and dependency outputs
---------------------------------

With A the settled mode and B the effective target, a transition starts in a cycle where the state
is IDLE, ``seq_rsp_i.fault`` is low, A != B, both acknowledges (``devch_rsp_i.ack``,
``seq_rsp_i.ack``) are low (the previous four-phase handshakes have returned to zero), and:

- if B is ON or the pair runs through ON: ``parents_ready_i``;
- if A is ON and B is below ON: ``children_clear_i`` and ``is_on_o`` was low in the previous cycle.

``need_on_o`` = (A == ON) OR (B == ON) OR the pair (A, B) uses ON while idle, or the pair (A,
latched target) uses ON while a transition is in progress or the domain is in FAULT.

``is_on_o`` = (A == ON) AND state IDLE AND (B == ON) AND no fault. It is low as soon as the
domain wants to leave ON, before the transition starts.

Why the extra cycle on leaving ON: the dependency matrix registers its outputs, so a child's start
in cycle t uses ``parents_ready`` computed from the parent's ``is_on`` of cycle t-1, and the
parent's start in cycle t uses ``children_clear`` computed from the child's ``need_on`` of t-1.
Without a rule, a child could start towards ON in the same cycle as the parent starts leaving.
Requiring the parent's ``is_on_o`` to have been low for one cycle before it leaves makes the two
starts exclusive: the child needs the parent's ``is_on`` high at t-1, the parent needs it low at
t-1. Once the child's ``need_on_o`` is high, the parent sees ``children_clear`` low (and
``raise_i`` high) from the next cycle on. The cost falls on the leaving side only; a wake towards
ON pays nothing.

Transition state machine
------------------------

==========  ===============================================================================
State       Meaning
==========  ===============================================================================
IDLE        settled in mode A; no request outstanding
ENTRY       device channel entry into B (``devch_req`` high, mode B)
SEQ         sequencer request to B (``seq_req`` high, mode B)
EXIT        device channel exit (``devch_req`` high, mode ON): after DONE to ON, after the
            sequencer's DENIED (then the result is DENIED), or after an aborted entry or the
            sequencer's ABORTED (then the result is ABORTED); completes when the exit is
            answered and the sequencer's hardware mode reads ON
FAULT       waiting for ``seq_rsp_i.fault`` and ``seq_rsp_i.ack`` low
FCLR        fault clear of a domain whose devices were exited: device channel entry
            (``devch_req`` high, mode OFF) before the clear reaches the sequencer
==========  ===============================================================================

=========  =====================================================  ========  ======================
From       Condition (acknowledge seen with its request high)     To        Action
=========  =====================================================  ========  ======================
IDLE       ``seq_rsp_i.fault`` high                               FAULT     ``evt.fault``
IDLE       start, A == ON                                         ENTRY     latch B; devch_req
IDLE       start, A != ON                                         SEQ       latch B; seq_req
ENTRY      ack, denied                                            IDLE      result DENIED
ENTRY      ack, not denied, abort pending or abort condition      EXIT      devch_req (ON)
ENTRY      ack, not denied, otherwise                             SEQ       seq_req
SEQ        ack, result DONE, B == ON                              EXIT      devch_req (ON)
SEQ        ack, result DONE, B != ON                              IDLE      A <= B; result DONE
SEQ        ack, result DENIED                                     EXIT      devch_req (ON)
SEQ        ack, result ABORTED (a cancel taken)                   EXIT      devch_req (ON)
SEQ        ack, result FAULT                                      FAULT     result FAULT,
                                                                            ``evt.fault``
EXIT       exit answered (now or before) and ``seq_rsp_i.mode``   IDLE      A <= ON; result DONE
           ON, after DONE
EXIT       the same, after DENIED                                 IDLE      A <= ON; result DENIED
EXIT       the same, after an aborted entry or ABORTED            IDLE      A <= ON; result
                                                                            ABORTED
EXIT       exit answered and ``seq_rsp_i.fault``                  FAULT     result FAULT,
                                                                            ``evt.fault``
FAULT      fault low and ack low                                  IDLE      A <= OFF
FAULT      a clear (written now, or kept from EXIT), devices       FCLR      devch_req (OFF)
           exited
FCLR       ack, not denied                                        FAULT     clear to the
                                                                            sequencer next cycle
FCLR       ack, denied                                            FAULT     clear refused;
                                                                            DENIED, ``evt.denied``
=========  =====================================================  ========  ======================

A result sets ``last_result``, pulses the matching event and pops the head if the transition
served it. Every transition reports its result, whatever started it (queue head, dynamic target
or ``raise_i``). After a sequencer DENIED the settled mode is ON: for a pair leaving ON it never
changed; for a pair through ON the sequencer has brought the domain up to ON before the clock deny.
During FAULT the settled mode reads the old mode; it becomes OFF when the fault clears. The
devices keep what they accepted (a FAULT does not touch the device channel), and a fault clear
touches it only when the FAULT came after the device exit.

Fault clear (``fault_clr_i``, the PD_FAULT_CLR pulse; ``seq_clr_o``, the pulse to the
sequencer's ``fault_clr_i``). A flag ``dev_out`` is set when EXIT goes to FAULT (the exit was
answered, so the devices are out of their low-power state) and cleared when the clear's entry
is accepted or the fault clears. With no entry owed (``dev_out`` low, and the state neither EXIT
nor FCLR) ``seq_clr_o`` = ``fault_clr_i`` in the same cycle, as if the register block drove the
sequencer (the sequencer ignores a clear outside its FAULT). A clear written in EXIT while the
sequencer reports FAULT and the exit is still in flight is kept and served when EXIT goes to
FAULT; a clear in EXIT without a fault, or in FCLR, is dropped. In FAULT with ``dev_out`` a clear
starts FCLR: the device channel runs an entry to OFF (Q-Channel QREQn low, P-Channel PSTATE OFF,
distributor order as for any entry). Accepted: ``seq_clr_o`` pulses in the next cycle and the
sequencer's clear runs. Denied (the channel has backed out the slots that accepted, the devices
are running again): back to FAULT with ``dev_out`` kept, ``last_result`` DENIED and
``evt.denied`` (not a completed request: no queue pop, the software target stays OFF, no
emergency retry count), nothing sent to the sequencer; a later clear tries the entry again.
FCLR counts as busy in the status; ``fault`` stays high throughout. Busy is high for the whole
clear: a clear kept in EXIT (``clr_pend``, also in the one FAULT cycle before FCLR), FCLR, and the
clear at the sequencer from the cycle ``seq_clr_o`` pulses until the sequencer's fault level falls
(FAULT left at OFF, until the state leaves FAULT) or its abandon pulse ``clr_fail`` (a clock stop
or a switch-off acknowledge timeout of the clear: busy low from that pulse's cycle, in which a new
clear is taken).

Abort
-----

A transition leaving ON (A == ON, so it starts in ENTRY) is *abortable* when, in its start cycle,
the hold is applied (``clu_hold_i`` high and no deny under it, above: a cluster's entry) or the domain is in dynamic mode with PD_CTRL abort
enable set (``cfg_i.abort_en``); the flag ``abortable_q`` is latched at the start and cleared at
completion. Software-mode transitions outside a cluster hold are never aborted.

- Abort condition, in a cycle of ENTRY: ``abortable_q`` and the effective target is ON (a raise
  from a child, the cluster hold falling with the own target ON, or dynamic activity or wake).
  The flag ``abort_pend_q`` is set by the condition and kept until ENTRY is left; it is cleared
  while ``emerg_off_i`` is high (an emergency cancels a pending abort: the transition then goes
  on towards its target, and the emergency's OFF follows).
- At the entry acknowledge (``devch_req_q`` and ``devch_rsp_i.ack``): denied: result DENIED as
  before (the channel has backed out the accepted slots). Not denied, with ``abort_pend_q`` or
  the condition in that cycle: EXIT with ``abort_exit_q`` set; the device channel exit (mode ON)
  request rises in the third cycle after the acknowledge (the entry's request falls, its
  acknowledge falls, the exit request rises), and every slot exits (all of them accepted), in
  reverse chain order in sequencer mode: the slots a deny would back out. The sequencer is never
  asked; its hardware mode still reads ON, so EXIT completes with the exit's answer: settled mode
  ON, result ABORTED.
- Sequencer stages. With the acknowledge taken without an abort, ``seq_req`` rises in the next
  cycle. While the sequencer request of a down leg is high, ``abortable_q`` is set and the abort
  condition holds (``cancel_cond``: state SEQ, ``seq_req`` high, the effective target ON), the
  policy unit drives ``seq_req_o.cancel`` high: a flop (``seq_cancel_q``), high from the cycle
  after the condition is first seen and kept until the sequencer's acknowledge (it falls with
  ``seq_req``), whatever the effective target does meanwhile. The sequencer takes the cancel in
  its ordering stages before the first switch step and answers ABORTED with mode ON after undoing
  them; the policy unit then runs the device exit (EXIT with ``abort_exit_q`` set, as above; the
  exit request rises in the cycle after the acknowledge) and completes with result ABORTED. A
  cancel the sequencer no longer takes (its first switch step has started) is ignored: the
  sequencer answers DONE (or DENIED on a clock deny, or FAULT) and the transition completes as any
  other; with the effective target ON, the next transition starts towards ON once both
  acknowledges are low. A condition first seen in cycle c reaches the sequencer in c + 1, so a
  condition in the cycle before the first switch step starts is too late.
- Point of no return: the start of the sequencer's first switch step (:doc:`uarch_seq`,
  "Cancel"). ``PD_STATUS`` [26:24] (``arp_abort_stage_e``) shows where the last ABORTED
  transition was cancelled: 1 DEVCH (at the device channel entry), 2 CLK_STOP, 3 ISO, 4 SAVE,
  5 RST (in that sequencer stage); 0 until a transition is aborted, and kept until the next
  ABORTED result. Two registers: ``abort_stg_q``, the stage of the transition in EXIT (DEVCH at
  the entry's acknowledge, the sequencer's ``rsp.abort_stage`` at its ABORTED acknowledge), and
  ``last_abort_q``, loaded from it at the ABORTED completion (``sts_o.abort_stage``).
- ABORTED (``RES_ABORTED``, ``arp_result_e`` value 4): sets ``last_result``, pulses
  ``evt_o.aborted`` (neither ``done`` nor ``denied``), pops the head if the transition served it
  (a queued request can be aborted only under a cluster hold), sets the software target register
  to the settled mode (ON) and restarts the dynamic hysteresis, as a deny does; it loads no
  emergency retry count. The register block records no per-domain bit and raises no interrupt
  for it; the cluster unit counts the aborts of its cluster domain (CL_COUNT, CL_EVT, interrupt
  18).

Request flops: a request rises in the cycle its state is entered if its acknowledge is low (else
as soon as it is), stays high until its acknowledge is seen and falls in the next cycle; the state
machine only takes an acknowledge while its own request is high, so a late-falling acknowledge of
the previous handshake is never taken as an answer. ``devch_req_o.mode`` and ``seq_req_o.mode``
are stable while the request is high.

Latency (aon_clk cycles)
------------------------

+----------------------------------------------------------+---------------------------------------+
| Path                                                     | Cycles                                |
+==========================================================+=======================================+
| effective target change to ``seq_req_o`` /               | 1 (transition not leaving ON)         |
| ``devch_req_o``                                          |                                       |
+----------------------------------------------------------+---------------------------------------+
| effective target falls below ON to                       | 2 (``is_on_o`` low for one cycle)     |
| ``devch_req_o`` (entry)                                  |                                       |
+----------------------------------------------------------+---------------------------------------+
| ``wake_i`` (pd_wake) rise to ``seq_req_o``, dynamic mode | 1 (parents ready)                     |
+----------------------------------------------------------+---------------------------------------+
| push accepted to request (empty queue, idle)             | 2 (queue register, then decision)     |
+----------------------------------------------------------+---------------------------------------+
| device channel entry ack to ``seq_req_o``                | 1                                     |
+----------------------------------------------------------+---------------------------------------+
| sequencer ack to device channel exit ``devch_req_o``     | 1                                     |
+----------------------------------------------------------+---------------------------------------+
| last ack to ``evt_o`` pulse, ``sts_o`` settled, busy low | 1                                     |
+----------------------------------------------------------+---------------------------------------+
| request equal to the settled mode: head visible to       | 1                                     |
| ``evt``                                                  |                                       |
+----------------------------------------------------------+---------------------------------------+
| ``wake_i`` rise to ``evt.wake``                          | 1                                     |
+----------------------------------------------------------+---------------------------------------+
| completion to the next transition's request              | 3 (request falls, acknowledge falls,  |
|                                                          | decision)                             |
+----------------------------------------------------------+---------------------------------------+
| entry acknowledge with an abort to the device exit       | 3 (request falls, acknowledge falls,  |
| request                                                  | exit request)                         |
+----------------------------------------------------------+---------------------------------------+
| abort condition during the sequencer request to          | 1 (``seq_cancel_q``)                  |
| ``seq_req_o.cancel``                                     |                                       |
+----------------------------------------------------------+---------------------------------------+
| sequencer ABORTED acknowledge to the device exit request | 1                                     |
+----------------------------------------------------------+---------------------------------------+
| dynamic fall: last cycle of activity at the higher level | ``idle_hyst`` (at least 1) + 1 to the |
| to request                                               | request                               |
+----------------------------------------------------------+---------------------------------------+

Wake budget share: pd_wake high in cycle T, ``seq_req_o`` high in T+1; after the sequencer's
acknowledge in cycle S (given once reset is released and isolation is off, while the clock
Q-Channels still exit, :doc:`sequences`), ``devch_req_o`` is high in S+1 and an expander-mode
Q-Channel device sees QREQn high in S+2 (see :doc:`uarch_devch`).

Emergency OFF
-------------

Inputs ``emerg_off_i`` (level), ``emerg_retry_i`` (cycles) and ``frozen_i`` (level), from the
thermal manager's emergency sequence (``arp_emg_pd_t``: the domain's bit of ``off``,
``retry_ival`` and ``frozen``, the trip flop).

- ``frozen_i`` high: no start, for any target, until power-on reset (``frozen_i`` never falls
  before it); a transition in progress completes, its rollback included; the queue is flushed
  (pushes accepted and dropped) as in an emergency.

- ``eff_tgt`` = OFF while ``emerg_off_i`` is high, ahead of ``raise_i`` and the own target; so
  ``is_on_o`` is low and no transition starts towards ON.
- ``q_flush`` = ``dyn_en`` OR ``emerg_off_i`` OR ``frozen_i`` OR the system target's ``valid``
  (formed in ``arp_pd_policy``, taken by ``arp_pd_queue`` and ``arp_pd_fsm``): the queue
  pointers and count are cleared every cycle, pushes are accepted and dropped, nothing pops;
  the software target register and the dynamic held target follow the settled mode.
- The start rule is unchanged apart from the retry wait: a transition in progress completes; a
  domain in FAULT stays in FAULT; leaving ON waits for ``children_clear_i`` and for ``is_on_o``
  low in the previous cycle. ``need_on_o`` keeps its definition: with the target OFF it is high
  only while the settled mode is ON or a transition that uses ON is in progress, so a parent
  never leaves ON under a child that is still ON.
- Retry counter ``retry_cnt_q`` (``TIMEOUT_W`` bits): loaded at a DENIED completion while
  ``emerg_off_i`` is high with ``emerg_retry_i`` - 1 (0 for an interval of 0), decremented every
  cycle, cleared while ``emerg_off_i`` is low; a start needs it at zero. A deny in cycle c thus
  allows the next start from cycle c + ``emerg_retry_i`` (and never before c + 3, the return of
  the handshakes to zero). The denied attempt reports DENIED and the denied event as any other.
- ``emerg_off_i`` falling: the retry wait ends, the effective target is the normal one again
  (the software target is the settled mode; dynamic mode and raises act at once).

Latency: ``emerg_off_i`` rising in cycle t with the domain idle in a mode below ON: ``seq_req_o``
in t+1 (as any target change); with the domain ON: ``devch_req_o`` (entry) in t+2, ``is_on_o``
having been low for a cycle.

Status
------

``cur_mode`` settled mode; ``tgt_mode`` effective target (combinational, after the cluster
hold); ``busy`` state ENTRY, SEQ, EXIT or FCLR, or a fault clear in progress (above); ``fault``
state FAULT or ``seq_rsp_i.fault``;
``last_result`` (3 bits: PD_STATUS [7:6] its low bits, [15] its high bit); ``q_level`` fill
count; ``clk_idle`` = ``clk_idle_i`` while the settled mode is ON; ``fault_step`` and
``fault_code`` from the sequencer; ``raise`` and ``parents_ready`` from the dependency matrix;
``abort_stage`` (``arp_abort_stage_e``, PD_STATUS [26:24]) the stage of the last ABORTED result.
``evt_o`` is a register: each field a one-cycle pulse.

Errors
------

- Device deny: the device channel backs out; DENIED; mode unchanged; the own target becomes the
  settled mode (software target register, or the dynamic hysteresis restarts).
- Clock device deny (sequencer DENIED): devices exited to ON, then DENIED.
- Sequencer FAULT: FAULT result and event; no transition until the sequencer's fault level falls
  (software clears it through PD_FAULT_CLR); then OFF. Pushes are still queued meanwhile.
- A timeout of the clocks' RUN in a transition to ON comes after the devices were exited (the
  device exit runs in parallel with the clock exit): the FAULT clear then runs the device entry
  to OFF first (FCLR above), so no device sees its power removed without being quiesced; a deny
  of that entry refuses the clear. Every other FAULT happens with the devices quiesced, and its
  clear goes to the sequencer at once.

Assertions
----------

Concurrent (simulation): push valid held with its mode while not ready; for both handshakes: the
request rises only with the acknowledge low, falls only after it, its mode is stable while high;
the acknowledge rises only while requested and falls only after the request fell. Single
expressions (simulation and formal): queue level at most ``QDEPTH``; a sequencer acknowledge
carries a result; never both requests high; a start towards ON only with ``parents_ready_i``; a
start leaving ON only with ``children_clear_i``; ``need_on_o`` high during every transition that
uses ON; an abort only for an abortable transition, only from ENTRY and only without a deny;
the sequencer's cancel only during the sequencer request of an abortable transition from ON to a
lower mode (``a_cancel_down``); ABORTED from the sequencer only to a cancel and with a sequencer
stage (``a_abort_seq``); an abort exit always has its stage (``a_abort_stg``);
``clu_mode_i`` below ON while ``clu_hold_i``; after a deny under the hold, no transition leaving
ON while that hold stands but by the own target itself, the system target or an emergency
(``a_clu_deny_no_retry``); an ABORTED completion with the settled mode ON;
``is_on_o`` only while idle; DONE, DENIED and ABORTED events never together; during an
emergency, a start only towards OFF, the queue empty and a start only with the retry counter at
zero. Known-value checks on the requests, the dependency outputs, status and events. Cover points
of the abort (``ARP_COVER``): :doc:`uarch_cluster`.

Each check sits in the sub-module whose signals it reads: the queue's in ``arp_pd_queue``, the
handshakes, the fault clear and the abort in ``arp_pd_fsm``, the dependency rule, the emergency's
start and retry checks and the trip in ``arp_pd_start``, the cluster hold's mode and the system
target's drop in ``arp_pd_tgt``, the events in ``arp_pd_sts``; ``arp_pd_policy`` keeps those that
span sub-modules (the deny under the hold, and the queue flush during an emergency and while
the system target is valid). The emergency's and the system target's queue checks now read:
the flush is on (``arp_pd_policy``) and, while flushed, the queue's next fill level is zero
(``a_flush_empty`` in ``arp_pd_queue``). Checks added with the split: a completion that pops
the head finds the queue non-empty (``a_head_done``); the hysteresis count never reaches all
ones, so it never wraps (``a_hyst_no_wrap``), and is zero in the cycle after dynamic mode is off
(``a_hyst_off``); a refused fault clear is never a completion in the same cycle
(``a_clr_denied_alone``). The cover points keep their names, in ``arp_pd_fsm`` (the abort),
``arp_pd_tgt`` (the system target's drop, the deny under the hold and the hold's fall after it)
and ``arp_pd_policy`` (``c_clu_deny_blocked``).

What was run
------------

Verilator lint (-Wall) and slang with ``QDEPTH`` 1, 2, 4, 8; Yosys elaboration check (no latch,
loop, undriven or multiply driven net) with 2 and 4; a smoke simulation (not part of the test suite)
with behavioural sequencer, devices and dependency model (software requests of every kind, deny at
each chain position in both distributor modes, clock deny, fault and clear, parent and child
requests at several relative offsets, dynamic wake, activity and hysteresis).

Emergency OFF and the completion of a transition to ON at the clocks' RUN: lint at ``QDEPTH`` 4;
a designer's scratch simulation (outside the repository) with behavioural responders: target OFF
and queue flushed during an emergency, pushes accepted, raise and dynamic wake ignored, a domain
left OFF when the emergency falls, denied attempts retried exactly ``emerg_retry_i`` cycles after
the completion cycle, a parent waiting for ``children_clear_i``.

Cluster hold and abort: ``make lint`` and ``make elab`` on both configurations; the power-path
top-level tests listed in :doc:`uarch_cluster` ("What was run") with clusters disabled and abort
enable off (unchanged results; top_wakelat_phone 34 cycles); a designer's scratch probe of an
abort under a cluster hold and of a wake past the point of no return on both configurations,
and on Phone of a dynamic-mode domain whose wake rose again during its entry (devices answering
after 40 cycles): ABORTED with PD_CTRL abort enable set, the entry completed and the domain came
back up (DONE) with it clear.

The sequencer's cancel (``seq_req_o.cancel``, the ABORTED answer, ``abort_stage`` and PD_STATUS
[26:24]): ``make lint`` and ``make elab`` on both configurations; the Bring-up top-level tests
listed in :doc:`uarch_cluster` ("What was run"), with clusters disabled and abort enable off, so
that the cancel is never raised there. The cancel path of this unit has not been simulated at
the top level in the suite; a designer's scratch probe on Bring-up (:doc:`uarch_cluster`,
"What was run") took an abort under a cluster hold in each of the stages DEVCH, CLK_STOP, ISO
and SAVE (last result ABORTED, PD_STATUS [26:24] the stage, settled ON) and a wake past the
point of no return (DONE, then back up). Its tests are not written by this change.


The deny under the cluster hold (``clu_deny_q``): ``make lint`` and ``make elab`` on both
configurations, and the top-level tests listed in :doc:`uarch_cluster` ("What was run"), with the
scratch probe's trace of a deny under the hold there.

The split into sub-modules (no change of function, the same port list): eqy (strategy sat, depth 5)
of the old single-module ``arp_pd_policy`` against the new hierarchy, both read with ``SYNTHESIS``
defined (so without the assertions) and flattened, the new sub-modules' registers matched to the old
ones by name: equivalent for ``QDEPTH`` 2 (Bring-up, 95 partitions) and 4 (Phone, 97 partitions),
and also for 1 and 8, every output and register of the unit among the proved partitions; the same
check fails on a one-line fault planted in a scratch copy of ``arp_pd_sts`` (the last result of an
immediate pop set to DENIED). The proof's configuration and the old module stayed outside the
repository. ``make lint`` and ``make elab`` on both configurations; Verilator -Wall and slang of
``arp_pd_policy`` alone with ``QDEPTH`` 1 and 8. No unit bench includes the policy unit. Top-level
tests, all passed: on Bring-up 72 (the power tests of ``dv/top`` and ``dv/tests/power``, the
cluster, system-state, wake-up timer and debug tests and the emergency tests of ``dv/tests/pdt``;
wake latency 28 cycles, cluster wake latency 67, system wake latency 28, system inrush 1.006 x
bound, as before); on Phone 10 (top_onoff, top_wakelat 34 cycles, top_dyn_act, top_deny, top_fclr,
top_cluster_lat 79 cycles, top_cluster_stage, top_sys_moves, top_dbg_entry, top_dbg_dyn). Mutant
M22, whose statement moved to ``arp_pd_fsm`` (``dv/mutants/run_mutants.py M22``): killed by
top_onoff_bringup, which passes unmutated; the queue's new ``a_head_done`` fires first, the test's
register model check after it.
