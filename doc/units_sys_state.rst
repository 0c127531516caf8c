System power-state controller (arp_sys_state)
==============================================

This section specifies the system power-state controller of the release after the next: a table
of system states whose rows move many power domains and DVFS domains at once, a hardware sleep
handshake with the system control processor, and the wake of the whole system by the block alone.
It gives the interface, the registers, the cycle behaviour, the latency budget and the errors, so
that a reference model and tests can be written from it. Everything runs in aon_clk and is reset
by the block's power-on reset only. Types are in ``arp_pkg``, addresses and reset values in
``arp_reg_pkg``. Two modules: ``arp_sys_state`` (the controller) and ``arp_sys_regs`` (its
register file, range 9).

Overview
--------

- A table of NUM_SYS_ROW rows (Phone 8, Bring-up 4; parameter ``NUM_SYS_ROW`` of the top level
  and both wrappers). Row r holds, per power domain d, a target mode and a participation bit;
  per DVFS domain k, an operating point and a participation bit; and the index of the row to wake
  to.
- A *move* to row r gives every participating power domain the row's mode as its *system
  target* (``sys_tgt`` of its policy unit, below) in the same cycle, and sends every
  participating DVFS domain's point to its DVFS controller. Each domain gets there through its own
  policy unit, exactly as for any other target: quiescence first, deny and rollback, the
  dependency matrix ordering parents and children (a child's ON raises its parents first, a parent
  leaves ON only once its children have), independent domains in parallel under the inrush
  arbiter. The DVFS points go through the DVFS controllers' request path (voltage before
  frequency, caps and the emergency as for a software request).
- A move starts on a secure write of SYS_CMD (a *software move*), on a sleep request (the
  *sleep entry*, to the sleep row), on a wake (the *sleep exit*, to the sleep row's wake row), and
  after a partial entry when software chose to return (the *return*, to the wake row).
- Hardware sleep: ``sys_sleep_req_i`` / ``sys_sleep_ack_o``, a four-phase handshake with the
  system control processor, raised by it once it has stopped. The unit enters the sleep row (which
  may hold the processor's own domain), raises the acknowledge, and brings the system back on its
  own: an enabled wake input, an enabled wake-up timer match or an enabled interrupt line moves
  every participating domain to the wake row, then the acknowledge falls, with the wake cause in
  SYS_STATUS and the SYS interrupt source.
- A domain whose move is denied, aborted short of its target, or that enters FAULT or is taken by
  the thermal emergency leaves the move: the system state is then *partial*, SYS_PARTIAL names
  the domains, and SYS_CTRL.PARTIAL_BACK selects going back to the wake row at once or holding.

System target of a policy unit
------------------------------

Each policy unit takes ``sys_tgt_i`` (``arp_sys_tgt_t``: ``valid``, ``mode``, ``load``), a flop
of ``arp_sys_state``; ``load`` is a one-cycle pulse in the cycle a move gives the domain its
target (``act[d]`` set by a load, below). While ``valid`` is high the domain's own target is ``mode``, whatever its
policy mode (software or dynamic), and the cluster hold does not apply. The precedence of the
effective target, highest first:

1. emergency OFF (thermal manager);
2. the debug hold (ON while the domain's debug power request is high, :doc:`units_dbg`);
3. the dependency raise (ON while a child needs the domain);
4. the system target, while ``valid``;
5. the cluster hold (the lower of the own target and the cluster's idle mode) and the own
   target (queue head or dynamic target).

While ``valid`` is high:

- the request queue is held empty: software pushes are accepted and dropped, as in dynamic mode
  and during an emergency (the register block never stalls on them);
- the software target follows the settled mode, and the dynamic target's hold follows the settled
  mode with its hysteresis count at zero, as while dynamic mode is off;
- a deny, an abort or a FAULT of the domain's transition drops the system target inside the policy
  unit until ``valid`` falls or the next ``load`` (so a denied move is not retried by itself, and
  a later move, a return loaded in the cycle after the deny among them, is followed); from then
  on, until that next load, the domain follows its own target, which the deny or abort has set
  to the settled mode and a FAULT to OFF (a FAULT ends at OFF: after its clear the domain stays
  OFF, whatever mode the failed transition left). A drop raised in the cycle of a load (a deny
  event of the earlier move in that same cycle) is cleared by the load: the load is the later
  decision.

When ``valid`` falls, a dynamic-mode domain resumes its own decisions from its settled mode (its
hysteresis starts then); a software-mode domain keeps the mode reached (its software target is the
settled mode) until the next software request. A transition in progress when ``valid`` rises or
falls completes first; the policy unit then starts towards the new effective target. The
software target is the settled mode of the last cycle in which ``valid`` was high: when ``valid``
falls during a transition (a RELEASE, or a move that no longer names the domain), that is the
mode before the transition, so the domain returns to it once the transition completes, as after
any change of the effective target during a transition (dynamic mode turned off during a
transition behaves alike).

Whether a domain's entry (its device entry when leaving ON) can be aborted is decided as before:
in dynamic mode with the abort enabled, or under a cluster hold. A domain whose entry is not
abortable completes it and comes straight back when the target returns to ON.

Registers (range 9, 0x4400)
---------------------------

The whole range is secure only: a non-secure access reads zero, is ignored on write and is a
violation (:doc:`registers`, "Security split"). Offsets from 0x4400; any offset not listed, a row
past NUM_SYS_ROW, and SYS_ROW_MODE1 in a configuration of 16 power domains or fewer, decode
UNMAPPED.

===============  ===============  =====  =====  ==================================================
Offset           Name             Class  Reset  Fields
===============  ===============  =====  =====  ==================================================
0x000            SYS_CTRL         RW     0      [0] SLEEP_EN: the sleep handshake is served;
                                                [1] PARTIAL_BACK: a partial entry returns to the
                                                wake row at once (0: holds); [10:8] SLEEP_ROW:
                                                row entered on a sleep request
0x004            SYS_CMD          CMD    -      [2:0] row, [8] HOLD (keep the participating
                                                domains at the row's modes after the move), [31]
                                                RELEASE (release every held domain; row and HOLD
                                                ignored)
0x008            SYS_WAKE_EN      RW     0      bit i: wake input i wakes the system (i <
                                                NUM_WAKE)
0x00C            SYS_WAKE_SRC     RW     0      [7:0] bit j: wake-up timer comparator j wakes the
                                                system (j < NUM_WKUP_CMP); [16] the secure
                                                interrupt line wakes; [17] the non-secure line
                                                wakes
0x010            SYS_STATUS       RO     0      [2:0] current row, [6:4] target row, [8] ENTRY
                                                (software move or sleep entry in progress), [9]
                                                EXIT (sleep exit or return in progress), [10]
                                                PARTIAL (SYS_PARTIAL is not zero), [11] SLEEP
                                                (the acknowledge), [12] HOLD
                                                (a domain is held), [13] REQ (synchronized sleep
                                                request), [20:16] wake cause
0x014            SYS_PARTIAL      RO     0      bit d: domain d left a move since the last
                                                software move or sleep entry started
0x018            SYS_COUNT        RO     0      [15:0] sleep entries, [31:16] partial entries;
                                                each saturating
0x01C            SYS_EVT          W1C    0      [0] MOVE_DONE, [1] WAKE_DONE, [2] PARTIAL, [3]
                                                CMD_ERR
0x100 + 0x20 r   SYS_ROW_MASK     RW     0      bit d: power domain d participates in row r
0x104 + 0x20 r   SYS_ROW_CFG      RW     0      [2:0] wake row, [11:8] bit k: DVFS domain k
                                                participates
0x108 + 0x20 r   SYS_ROW_OPP      RW     0      [4k+3:4k] operating point of DVFS domain k
0x110 + 0x20 r   SYS_ROW_MODE0    RW     0      [2d+1:2d] mode of power domain d, d < 16
                                                (``arp_mode_e``: 0 OFF, 1 MEM_RET, 2 FULL_RET, 3
                                                ON)
0x114 + 0x20 r   SYS_ROW_MODE1    RW     0      [2(d-16)+1:2(d-16)] mode of power domain d, d >= 16
===============  ===============  =====  =====  ==================================================

Fields past the configured counts (power domains, DVFS domains, wake inputs, comparators) read
zero and ignore writes. A row index field (SLEEP_ROW, the wake row of SYS_ROW_CFG) keeps its old
value when a write gives it a value at or above NUM_SYS_ROW; the write's other fields are taken.
A DVFS point at or above NUM_OPP is not requested (that DVFS domain is left where it is).

Wake cause (SYS_STATUS [20:16]), the reasons seen in the cycle the exit started, one bit each:
[16] an enabled wake input, [17] an enabled timer comparator match, [18] an enabled interrupt
line, [19] the sleep request fell before the exit (a protocol error of the requester, served as a
wake), [20] the return after a partial entry. Cleared when the next sleep entry starts.

Current row: the row of the last move that completed (0 after reset, before any move). Target
row: the row of the move in progress, or of the last move.

Events and interrupt: SYS_EVT bits are set by hardware in the cycle after the condition (with
priority over a same-cycle clear) and cleared by writing ones. MOVE_DONE: a software move
completed (after its return, if it had one). WAKE_DONE: a sleep exit completed (the acknowledge
fell). PARTIAL: a move ended with a domain that left it. CMD_ERR: a SYS_CMD was refused. Any
event sets the pending bit of interrupt source 20 (SYS), one instance, secure only (secure line
``irq_s_o``).

Controller states
-----------------

=======  ===========================================================================================
State    Meaning
=======  ===========================================================================================
IDLE     no move; domains of the last move may be held (HOLD)
MOVE     software move (or its return) in progress
ENTER    sleep entry in progress, acknowledge low
SLEEP    sleep row reached (complete or partial, held), acknowledge high
EXIT     sleep exit or return to the wake row in progress, acknowledge high
=======  ===========================================================================================

Per power domain the controller keeps ``act[d]`` (the domain has the system target: ``valid`` of
its ``sys_tgt``) and ``tgt[d]`` (the mode). A move to row r sets, in one cycle, ``act[d]`` to the
row's participation bit and ``tgt[d]`` to its mode for every d; a domain outside the row is
released.

A domain with ``act[d]`` is *reached* when its status shows the settled mode equal to ``tgt[d]``,
no transition in progress, no FAULT, and the effective target equal to ``tgt[d]``. It *leaves*
the move (``act[d]`` falls, and its SYS_PARTIAL bit is set unless it is reached) in the cycle its
policy unit reports a DENIED or ABORTED completion (the event pulse), while its status shows
FAULT, while the emergency requests it OFF, and for every domain once the thermal trip has frozen
the policy units. A drop that an earlier move left (``sys_drop_i`` still high in the cycle of a
load, before the load clears it) is not a leave of the new move: a domain leaves a move only by
an event, a FAULT, the emergency or the freeze seen from the move's load onwards. A move is *complete* in the cycle in which every domain with ``act[d]`` is
reached or leaves; the move had a *drop* if a domain left it not reached.

A domain held above its row's mode by the dependency raise (a child outside the row that needs it
ON) or the debug hold is not reached: the move stays in progress until the child or the debug
request lets it go. Rows should include the children of the domains they turn off.

Transitions (each in the cycle after its condition; "load r" is a move to row r):

- IDLE or MOVE, a sleep request (synchronized ``sys_sleep_req_i`` high, the request not yet
  served, SLEEP_EN set): load SLEEP_ROW, ENTER; a software move in progress is replaced. The
  request is served once: the next sleep starts only after the request has been seen low.
- IDLE or MOVE, SYS_CMD with RELEASE: every ``act[d]`` falls; IDLE (a move in progress is
  abandoned, the current row unchanged).
- IDLE or MOVE, SYS_CMD with a row below NUM_SYS_ROW: load the row, MOVE, HOLD taken from the
  command (a move in progress is replaced). With a row at or above NUM_SYS_ROW: refused
  (CMD_ERR), nothing changes.
- MOVE complete: with a drop, PARTIAL_BACK set and this move not itself a return: load the wake
  row of the target row as a return (released when it completes), PARTIAL event, partial entry
  counted. Otherwise IDLE, the current row becomes the target row, MOVE_DONE event (and PARTIAL
  if the move had a drop; counted when the move was not a return); every domain is released
  unless the command had HOLD.
- ENTER, a wake condition (below): load the wake row of the sleep row, EXIT, the acknowledge
  rises (the entry is reversed: domains on their way down come back as their policy units allow).
- ENTER complete: with a drop and PARTIAL_BACK set: load the wake row, EXIT, wake cause [20], the
  acknowledge rises, PARTIAL event, partial entry counted. Otherwise SLEEP, the acknowledge rises,
  the current row becomes the sleep row, the sleep entry counted (and with a drop: PARTIAL event,
  partial entry counted). The participating domains stay held.
- SLEEP, a wake condition: load the wake row of the current row, EXIT, the wake cause recorded.
- EXIT complete: IDLE, the acknowledge falls, every domain released, the current row becomes the
  wake row, WAKE_DONE event (and PARTIAL with a drop).
- ENTER, SLEEP, EXIT: SYS_CMD is refused (CMD_ERR); a wake condition during EXIT changes
  nothing.

Wake condition: any of

- a synchronized wake input i with SYS_WAKE_EN bit i (the wake inputs' synchronizers of the
  register block, the same levels PD_WAKE_MASK uses);
- ``wkup_match_i[j]`` (wake-up timer comparator j, a level or pulse of the timer in aon_clk) with
  SYS_WAKE_SRC bit j;
- ``irq_s_o`` with SYS_WAKE_SRC [16], ``irq_ns_o`` with SYS_WAKE_SRC [17] (the registered
  interrupt lines: an enabled pending interrupt of any source, SYS among them);
- the synchronized sleep request low (withdrawn before the exit).

The wake condition is a level: one present when the sleep request arrives reverses the entry at
once. An interrupt pending with its line enabled as a wake source wakes at once, so software
clears or masks what it does not want to wake on before raising the sleep request.

DVFS domains: every load sends, for each DVFS domain k the row names, its point as a one-cycle
request on the software request path of DVFS controller k (the governor's software input;
with the governor selected (GOV_CTRL select), its decisions replace it as they replace a software
request's). A software DVFS_REQ written in the same aon_clk cycle as a row's request is kept and
served after it: the row's point takes the request path in that cycle, the software point in the
next cycle without a row request, so it replaces the row's as a later request replaces an
earlier one (requests coalesce) and the software's point is the one that stays; a further
DVFS_REQ before it is served supersedes it. No request is lost (``arp_dvfs_req_merge``, one per
DVFS domain, between the two sources and the governor's software input). The move's completion
does not wait for the DVFS domains; their status is in their own range.

Sleep handshake
---------------

``sys_sleep_req_i`` is asynchronous and enters through the two-flop synchronizer
(``arp_sync2``); ``sys_sleep_ack_o`` is a flop. The requester's rules, four-phase:

::

   req  ____/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\_______________
   ack  ______________/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\_____________________
            |  entry  |      asleep        |  exit   |
                                        wake

- req rises once the processor has stopped, and stays high until ack has risen and fallen;
- ack rises when the entry ends (complete, partial and held, or partial with the return
  starting) or is reversed by a wake; it falls when the exit to the wake row completes;
- req falls after ack has fallen; a new request is served only after req has been seen low;
- req falling while ack is low during the entry, or while ack is high before the exit, is a
  protocol error: it is served as a wake (cause [19]).

Timing
------

aon_clk cycles, from the cycle a condition is seen:

- A move: ``sys_tgt`` of every participating domain and the DVFS requests change two cycles
  after the SYS_CMD write's execute cycle (the register file registers the command), and one
  cycle after the sleep request's synchronized rise. SYS_STATUS shows the move (the entry or exit
  flag, the target row) from the same cycle, so a read behind the SYS_CMD write, which executes
  five or more cycles after it (:doc:`registers`, "Access classes"), shows it.
- A wake condition: ``sys_tgt`` changes one cycle after the synchronized wake input, which is the
  same cycle the domain's own masked wake level (``pd_wake``, a flop of the synchronized input)
  changes. So the path from a wake pin to a domain's start is the domain wake path of the wake
  target (:doc:`architecture`, targets), with no added cycle: synchronizer (2 to 3 cycles), one
  flop (``sys_tgt`` in place of ``pd_wake``), then the policy unit's start, the sequencer's steps
  and the device exit as for a dynamic-mode wake. That path was measured at 34 cycles (Phone, step
  delays removed) against the target of 40; the wake of a system in sleep is designed to the same
  figure: a wake input during system sleep deasserts QREQn of the first domain of the wake row
  within 40 cycles plus its programmed step delays. The timer match and the interrupt lines are
  aon_clk levels and skip the synchronizer.
- With every domain in the wake row, the domains start in the same cycle and share the inrush
  arbiter as in the inrush target (all domains requesting ON at once), so the whole wake is
  designed to finish within 1.1 times the bound set by the inrush budget, the figure measured for
  the inrush target (1.050 x bound, Phone). The dependency matrix adds the parents' sequence
  before their children's, as for any request.
- Completion of a move is seen in the cycle the last domain's status shows it reached; the state
  change, the acknowledge and the events follow one cycle later.

These are design figures: the top-level tests that measure them are not written yet (see
"Verification").

Errors
------

+-----------------------------------------------+--------------------------------------------------+
| Case                                          | Response                                         |
+===============================================+==================================================+
| SYS_CMD row at or above NUM_SYS_ROW           | refused, CMD_ERR event, nothing changes          |
+-----------------------------------------------+--------------------------------------------------+
| SYS_CMD during a sleep handshake              | refused, CMD_ERR event                           |
+-----------------------------------------------+--------------------------------------------------+
| a domain denied, aborted short of its target, | it leaves the move, SYS_PARTIAL bit, PARTIAL     |
| in FAULT, taken by the emergency              | event at the end of the move, return or hold by  |
|                                               | PARTIAL_BACK                                     |
+-----------------------------------------------+--------------------------------------------------+
| the thermal trip (policy units frozen)        | every held domain leaves the move at once        |
+-----------------------------------------------+--------------------------------------------------+
| sleep request withdrawn early                 | served as a wake (cause [19])                    |
+-----------------------------------------------+--------------------------------------------------+
| a non-secure access to the range              | violation, as for every secure-only register     |
+-----------------------------------------------+--------------------------------------------------+

Targets
-------

Phone, aon_clk cycles, measured at the pins:

- a wake input during system sleep deasserts QREQn of the first domain of the wake row within 40
  cycles plus its programmed step delays (from the wake pin's edge);
- with every domain in the wake row, the whole wake (the last domain's sequence finished) within
  1.1 times the bound set by the inrush budget (the inrush target's bound).

Interface
---------

``arp_sys_state`` (parameters NUM_PD, NUM_DVFS, NUM_OPP, NUM_WAKE, NUM_WKUP_CMP, NUM_SYS_ROW):

+-----------------------+-----+----------------------------+---------------------------------------+
| Port                  | Dir | Type                       | Function                              |
+=======================+=====+============================+=======================================+
| aon_clk_i, aon_rst_ni | in  | logic                      | always-on clock, power-on reset       |
+-----------------------+-----+----------------------------+---------------------------------------+
| cfg_i                 | in  | ``arp_sys_cfg_t``          | SYS_CTRL, wake enables (registers)    |
+-----------------------+-----+----------------------------+---------------------------------------+
| row_i                 | in  | ``arp_sys_row_t`` x ROW    | the state table (registers)           |
+-----------------------+-----+----------------------------+---------------------------------------+
| cmd_i                 | in  | ``arp_sys_cmd_t``          | SYS_CMD, one-cycle valid              |
+-----------------------+-----+----------------------------+---------------------------------------+
| sts_o                 | out | ``arp_sys_sts_t``          | SYS_STATUS, SYS_PARTIAL, SYS_COUNT    |
+-----------------------+-----+----------------------------+---------------------------------------+
| evt_o                 | out | ``arp_sys_evt_t``          | one-cycle event pulses                |
+-----------------------+-----+----------------------------+---------------------------------------+
| sleep_req_i           | in  | logic                      | ``sys_sleep_req_i`` (asynchronous)    |
+-----------------------+-----+----------------------------+---------------------------------------+
| sleep_ack_o           | out | logic                      | ``sys_sleep_ack_o`` (flop)            |
+-----------------------+-----+----------------------------+---------------------------------------+
| wake_sync_i           | in  | NUM_WAKE                   | synchronized wake inputs              |
+-----------------------+-----+----------------------------+---------------------------------------+
| wkup_match_i          | in  | NUM_WKUP_CMP               | wake-up timer matches (the timer's    |
|                       |     |                            | ``wkup_match_o``)                     |
+-----------------------+-----+----------------------------+---------------------------------------+
| irq_s_i, irq_ns_i     | in  | logic                      | the interrupt lines                   |
+-----------------------+-----+----------------------------+---------------------------------------+
| pd_sts_i              | in  | ``arp_pd_sts_t`` x NUM_PD  | policy units' status                  |
+-----------------------+-----+----------------------------+---------------------------------------+
| sys_drop_i            | in  | NUM_PD                     | policy units' drop of the system      |
|                       |     |                            | target (a level; it rises in the      |
|                       |     |                            | cycle of the DENIED or ABORTED event  |
|                       |     |                            | pulse or of FAULT's entry)            |
+-----------------------+-----+----------------------------+---------------------------------------+
| emerg_off_i, frozen_i | in  | NUM_PD, logic              | the emergency OFF request and the     |
|                       |     |                            | trip                                  |
+-----------------------+-----+----------------------------+---------------------------------------+
| sys_tgt_o             | out | ``arp_sys_tgt_t`` x NUM_PD | system target of each policy unit     |
|                       |     |                            | (``valid``, ``mode`` flops; ``load``  |
|                       |     |                            | a one-cycle pulse)                    |
+-----------------------+-----+----------------------------+---------------------------------------+
| dvfs_req_valid_o,     | out | NUM_DVFS                   | one-cycle request of a point to DVFS  |
| dvfs_req_opp_o        |     |                            | controller k                          |
+-----------------------+-----+----------------------------+---------------------------------------+

``arp_sys_regs`` serves range 9 (``sub_req``, ``sub_rsp``: read data registered, ``evt[0]`` the
SYS source's pulse), holds the table and SYS_CTRL, SYS_WAKE_EN, SYS_WAKE_SRC, and the event bits.

Verification
------------

The unit bench ``dv/unit/sys`` (``tests.txt`` there) drives ``arp_sys_state`` with one
behavioural policy unit per power domain, written from "System target of a policy unit": it
settles to its effective target after a programmable number of cycles, and on command completes
a transition denied (the mode kept) or in FAULT (left at OFF by a clear), either of which drops
the system target until its valid falls; a raise holds it ON. A reference model written from
"Controller states" and "Wake condition" predicts, after every rising edge, every flop the section
names (the system target of every domain, the acknowledge, SYS_STATUS, SYS_PARTIAL, SYS_COUNT, the
event pulses and the DVFS requests), and the bench compares them in every cycle. Both sizes run:
``tb_sys_pd3`` (Bring-up: 3 domains, 1 DVFS domain of 4 points, 4 wake inputs, 2 comparators, 4
rows) and ``tb_sys_pd24`` (Phone: 24, 4 of 16, 32, 4, 8).

===========  =====================================================================================
Test         What it drives and checks besides the model
===========  =====================================================================================
rand         30,000 cycles: commands (rows, HOLD, RELEASE, rows past the table), a requester that
             follows the handshake and now and then withdraws early, short wake, timer and
             interrupt pulses, denies, FAULTs and clears, raises, emergencies, configuration and
             table rewrites, the trip in the last 300 cycles. Fails unless the run reached sleep
             entries, wakes, reversals, partial moves, returns, completed software moves, refused
             commands and releases.
sleep        A move to an all-ON row (MOVE_DONE, its DVFS point requested, domains released);
             a sleep request to an all-OFF row: the acknowledge only once every domain is OFF,
             domains held while asleep; a wake input changes the system targets one cycle after it
             is sampled, the acknowledge falls only once every domain is ON, cause wake input; a
             sleep request with the wake input still high is reversed (acknowledge, no sleep
             counted).
partial      A row past the table refused (Bring-up); a deny during the sleep entry: holding
             (acknowledge, SYS_PARTIAL names the domain alone, PARTIAL event and count, the
             denied domain released and still ON, a command during the handshake refused) and
             returning (acknowledge, exit at once with cause [20], every domain ON at its end).
===========  =====================================================================================

Faults planted one at a time in a scratch copy of ``arp_sys_state`` (never in the product), each
seen to fail the named tests:

- partial entries not counted at the end of a sleep entry: ``partial`` and ``rand`` fail;
- the early withdrawal of the sleep request not a wake cause: ``rand`` fails (``sleep`` passes:
  it never withdraws early);
- a domain's drop (``sys_drop_i``) not taken as leaving the move: ``partial`` and ``rand`` fail;
- the exit from SLEEP loading the current row instead of its wake row: ``sleep`` and ``rand``
  fail.

The unit bench's behavioural policy unit clears its drop on the system target's ``load`` pulse,
and its reference model takes a drop standing in a domain's load cycle as no leave and checks the
load pulse (the text above); the seven tests of ``tests.txt`` run in ``make test``.

The top-level tests of the feature (the wake latency and whole-wake targets through the real
policy units, sequencers and arbiter, the registers through APB, the system state in random
traffic) are in the system state test plan (:doc:`testplan_sys`), with what each covers and what
is not covered yet.
