Switch sequencer microarchitecture (arp_pd_seq)
===============================================

One instance per power domain. Behaviour at the ports: :doc:`sequences` and the switch sequencer
section of :doc:`units_power`. The step lists are the constant functions of ``arp_pkg``
(``arp_step_list``, ``arp_step_ctrl``, ``arp_pair_via_on``), taken from the paper "Low Power Design
Using Arm Low Power IP Components", Section 6.2, Tables 1 to 3.

Structure
---------

=====================  ===========================================================================
Module                 Function
=====================  ===========================================================================
``arp_pd_seq``         the sequencer's ports: one instance of each module below, the delay
                       counter's load shared by the stages and the steps, the assertions at the
                       pins
``arp_seq_order``      ordering-stage state machine (``arp_seq_ph_e`` of ``arp_pkg``): hardware
                       mode, legs, the cancel and its undo, response, FAULT and its clear, the
                       step engine's load and start
``arp_seq_ctrl``       the control flops: clock request, reset request, isolation, retention
                       strobes, each changed at the stage boundary the table below gives
``arp_seq_wait``       the acknowledge waits: what each stage awaits, the wait and restart of the
                       shared timeout counter, the step and code a timeout reports, the fault
                       report registers
``arp_seq_steps``      step engine: the leg's step list, step start and kind, step delays (through
                       the shared delay counter), retention controls, the two chain walkers
``arp_seq_chain``      one per switch chain (logic: ``NUM_LGC_SEG``, RAM: ``NUM_RAM_SEG``): segment
                       walk under inrush grants, switch-off, acknowledge synchronizers
                       (``arp_sync2``), enables and ``pwrn``
``arp_seq_timer``      delay counter (delay ticks) and acknowledge-timeout counter (aon_clk cycles)
=====================  ===========================================================================

File list order: ``rtl/seq/arp_seq_timer.sv``, ``rtl/seq/arp_seq_chain.sv``,
``rtl/seq/arp_seq_steps.sv``, ``rtl/seq/arp_seq_ctrl.sv``, ``rtl/seq/arp_seq_wait.sv``,
``rtl/seq/arp_seq_order.sv``, ``rtl/seq/arp_pd_seq.sv`` (after ``rtl/common/arp_sync2.sv``).

``arp_seq_ctrl`` and ``arp_seq_wait`` see the present stage ``ph_q`` and the next one ``ph_d``
(the stage boundary), with ``undo`` (a cancel taken, below); their outputs are flops
(``arp_seq_ctrl``) or decodes of ``ph_q`` and inputs (``arp_seq_wait``'s wait), so no loop runs
through the ordering-stage machine (``arp_seq_order`` reads the controls' flops and the
wait's timeout expiry, which is the timer's count compared with the limit, gated by the wait).

The boundary between ``arp_seq_order`` and ``arp_seq_steps``: the ordering stages load a leg's step
list (``load_i``) and start it (``start_i``); the engine reports ``busy_o`` while a step or its
delay runs, ``end_o`` in the cycle the last step and its delay complete, ``ram_go_o`` when a RAM
step starts (the clocks-open point of an up leg), and its acknowledge wait (``wait_o``,
``restart_o``, step and fault code) for the shared timeout counter. Fault hold and fault clear
reach the engine and its chains as ``flt_i`` and ``clr_i``. ``PH_STEP`` of the ordering-stage
machine covers both a running step and a step's delay.

Every pin output (controls, segment enables, isolation, strobes, ``rst_req_o``, ``clk_req_o``,
``rsp_o``) is a flop. The arbiter request ``arb_req_o`` is the exception by design: its ``req`` and
``rel`` bits are gates of flops (the chain state and the acknowledge synchronizer output), so that
the release of one segment and the request of the next are in the cycle the acknowledge is seen;
a registered request would add a cycle to every segment. ``arb_req_o`` goes to the arbiter only,
never to a pin.

Ordering-stage state machine
----------------------------

Register ``ph_q``. A request is taken in ``PH_IDLE`` when ``req_i.req`` is high and ``rsp_o.ack``
low. The transition is split into legs, each a direct pair of the step table: one leg, or for the
pairs through ON (``arp_pair_via_on``) an up leg to ON and a down leg from ON. A leg from ON to a
lower mode is a *down* leg, a leg to ON an *up* leg, any other a *lower* leg.

=================  ===================================================  =========================
State              Action (at entry, visible in its first cycle)        Leaves when
=================  ===================================================  =========================
``PH_IDLE``        none                                                 request: same mode ->
                                                                        ack DONE; down leg ->
                                                                        ``PH_CLK_STOP``; up or
                                                                        lower leg -> ``PH_STEP``
                                                                        (first step started in
                                                                        the request's cycle)
``PH_CLK_STOP``    ``clk_req_o`` = CLKD_STOP                            ``denied`` ->
                                                                        ``PH_CLK_BACK``; state
                                                                        STOP -> ``PH_ISO``
``PH_CLK_BACK``    ``clk_req_o`` = CLKD_RUN                             state RUN and not denied
                                                                        -> ``PH_IDLE``, ack DENIED
``PH_ISO``         ``iso_en_o`` high (one cycle)                        ISO delay zero -> next;
                                                                        else ``PH_ISO_DLY``
``PH_ISO_DLY``     STEP_ISO delay (n ticks)                             delay done -> next
``PH_SAVE``        ``ret_save_o`` high (leg to FULL_RET only)           max(1, SAVE delay) ticks
``PH_RST_ON``      ``rst_req_o`` high                                   ``rst_ack_i`` high ->
                                                                        ``PH_STEP``
``PH_STEP``        step engine runs the leg's steps; in an up leg       last step (and delay)
                   ``clk_req_o`` = CLKD_OPEN from the start of the      done: up leg ->
                   first RAM step                                       ``PH_CLK_OPEN``, or past
                                                                        it when the clocks are
                                                                        already OPEN; else ack
                                                                        DONE, mode = leg end
``PH_CLK_OPEN``    ``clk_req_o`` = CLKD_OPEN (already requested by the  state OPEN and
                   first RAM step)                                      ``rst_ack_i`` high
``PH_RESTORE``     ``ret_restore_o`` high (leg from FULL_RET only)      max(1, RESTORE delay)
                                                                        ticks
``PH_RST_OFF``     ``rst_req_o`` low                                    ``rst_ack_i`` low:
                                                                        ``clk_req_o`` = CLKD_RUN;
                                                                        STEP_ISO delay zero:
                                                                        ``iso_en_o`` low, ack
                                                                        DONE ->
                                                                        ``PH_RUN_WAIT`` (pair
                                                                        through ON:
                                                                        ``PH_EXIT``); else delay
                                                                        loaded -> ``PH_EXIT``
``PH_EXIT``        STEP_ISO delay, then ``iso_en_o`` low                delay done: ack DONE ->
                                                                        ``PH_RUN_WAIT`` (or mode
                                                                        ON, ``PH_IDLE`` if RUN);
                                                                        pair
                                                                        through ON: state RUN and
                                                                        isolation off: mode ON,
                                                                        second leg ->
                                                                        ``PH_CLK_STOP``
``PH_RUN_WAIT``    request answered; no new request taken               state RUN: mode ON ->
                                                                        ``PH_IDLE``
``PH_FAULT``       outputs held, isolation on                           ``fault_clr_i``: clocks
                                                                        requested and reported
                                                                        STOP -> ``PH_CLR``; else
                                                                        ``PH_CLR_CLK``
``PH_CLR_CLK``     isolation on, reset requested, CLKD_STOP requested,  state STOP -> ``PH_CLR``;
                   strobes low; enables and controls held               timeout -> ``PH_FAULT``
``PH_CLR``         isolation on, reset requested, CLKD_STOP requested,  both chains idle (every
                   every enable low, controls high, strobes low         acknowledge low): fault
                                                                        low, mode OFF, ``PH_IDLE``;
                                                                        timeout -> ``PH_FAULT``
=================  ===================================================  =========================

"next" after the isolation stage is ``PH_SAVE`` for a leg to FULL_RET, ``PH_RST_ON`` otherwise.
With a cancel taken (below) the stages are left differently: ``PH_CLK_STOP`` on state STOP ->
``PH_CLK_BACK``; ``PH_ISO``, ``PH_ISO_DLY`` and ``PH_SAVE`` at once, and ``PH_RST_ON`` on
``rst_ack_i`` high, -> ``PH_CLK_OPEN``; ``PH_CLK_OPEN`` on state OPEN -> ``PH_RESTORE`` (reset
requested, leg to FULL_RET), ``PH_RST_OFF`` (reset requested) or, with no reset requested,
``PH_EXIT`` (delay loaded) or ``PH_CLK_BACK``; ``PH_RST_OFF`` on ``rst_ack_i`` low -> ``PH_EXIT``
(delay loaded) or ``PH_CLK_BACK``; ``PH_EXIT`` at the end of the delay -> ``PH_CLK_BACK``;
``PH_CLK_BACK`` answers ABORTED instead of DENIED.
The reset release waits for ``rst_ack_i`` high before it drops ``rst_req_o`` (four-phase rule);
in practice the acknowledge has long been high. Any state with an acknowledge wait goes to
``PH_FAULT`` on a timeout (below).

The request to ON is answered once reset is released and isolation is off, while the clocks
are still on their way from OPEN to RUN: the policy unit then exits the devices in parallel with
the clock Q-Channels. ``rsp_o.mode`` becomes ON only when the clocks report RUN (the end of
``PH_RUN_WAIT``, or at the answer if they already run); the policy unit completes the request
when it sees that. ``PH_RUN_WAIT`` keeps the next request out until every clock of the domain
runs, so a down leg never finds its clocks between OPEN and RUN.

The clock requests are state matches. A stale response cannot complete a wait: each new request
differs from the state the previous wait ended in (RUN -> STOP, STOP -> OPEN, OPEN -> RUN), and the
reset acknowledge is a flop of the reset controller that follows the request a cycle later at the
earliest.

Cancel
------

``req_i.cancel`` (level, from the policy unit, only with ``req_i.req`` high in a down leg from ON)
is taken in a cycle in which the request is pending (``rsp_o.ack`` low) and ``ph_q`` is
``PH_CLK_STOP``, ``PH_ISO``, ``PH_ISO_DLY``, ``PH_SAVE`` or ``PH_RST_ON``, before the first switch
step (in ``PH_RST_ON`` a cancel in the cycle the reset acknowledge arrives is taken: the switch
step would start in the next cycle). The register ``cncl_q`` (``arp_abort_stage_e``) keeps the
stage it was taken in until the answer: CLK_STOP for ``PH_CLK_STOP``, ISO for ``PH_ISO`` and
``PH_ISO_DLY``, SAVE, RST. Taken, it runs the undo in the order :doc:`sequences`, "Abort of a
down leg and its undo", gives, through the stages of the way up (``undo`` is high from the cycle
of the cancel to the answer):

- ``PH_CLK_STOP``: the stop in flight is not withdrawn: a clock Q-Channel handshake cannot be
  taken back before the device answers, and the clock controller reports no state between RUN
  and STOP, so a CLKD_RUN request before STOP is reached would find RUN reported at once while
  the clocks are still stopping. The stage waits for STOP as without a cancel and then turns the
  clocks back as after a clock deny (``PH_CLK_BACK``). If the clock controller denies the stop
  instead, the answer is DENIED, as for any clock deny (a deny takes precedence over the cancel,
  as at the device channel entry).
- ``PH_ISO``, ``PH_ISO_DLY``, ``PH_SAVE``: ``PH_CLK_OPEN`` from the next cycle, ``clk_req_o`` =
  CLKD_OPEN with isolation on; a delay counting in ``PH_ISO_DLY`` is abandoned; the save strobe
  ends at the end of the cycle of the cancel. No reset was requested, so the stage waits for
  state OPEN only.
- ``PH_RST_ON``: the stage waits for ``rst_ack_i`` high as without a cancel (four-phase; at once
  if it is high in the cycle of the cancel), then ``PH_CLK_OPEN``, ``clk_req_o`` = CLKD_OPEN with
  the reset held and isolation on.
- ``PH_CLK_OPEN`` of an undo: on state OPEN (and ``rst_ack_i`` high with the reset requested),
  with the reset requested, ``PH_RESTORE`` in a leg to FULL_RET (its save completed before the
  reset) or else ``PH_RST_OFF``, as on the way up; with no reset requested, ``clk_req_o`` =
  CLKD_RUN and the STEP_ISO delay loaded, ``PH_EXIT``, or with a zero delay isolation off and
  ``PH_CLK_BACK``.
- ``PH_RESTORE`` and ``PH_RST_OFF`` as on the way up, except that ``PH_RST_OFF`` of an undo, on
  ``rst_ack_i`` low, requests CLKD_RUN and goes to ``PH_EXIT`` with the STEP_ISO delay loaded or,
  with a zero delay, turns isolation off and goes to ``PH_CLK_BACK``.
- ``PH_EXIT`` of an undo: isolation off at the end of the delay, then ``PH_CLK_BACK``; the delay
  awaits nothing (the clocks' RUN is awaited in ``PH_CLK_BACK``).
- ``PH_CLK_BACK``: when the clocks report RUN (not denied) the request is answered in the next
  cycle with result ABORTED, ``rsp_o.mode`` ON (the hardware mode never left ON) and
  ``rsp_o.abort_stage`` the stage of ``cncl_q``.

A cancel seen in ``PH_STEP`` or later, or in ``PH_CLK_BACK`` after a deny, is ignored: the leg
runs on and is answered DONE (or DENIED, or FAULT). No switch step of a cancelled leg starts, so
the switches and retention controls never change in it. Each undo wait has the acknowledge
timeout of its stage (reset acknowledge high and low: ``STEP_ISO``, ``FLT_RST``; clocks STOP,
OPEN and RUN: ``STEP_ISO``, ``FLT_CLK``); a timeout is FAULT as on the way up (answered FAULT,
abort stage NONE, isolation forced on). ``rsp_o.abort_stage`` is set with the ABORTED answer and
held with the result; with every other result it is ABORT_NONE.

Cycle counts of the undo (aon_clk cycles, ``DLY_PRESCALE`` = 0, STEP_ISO delay n, STEP_RESTORE
delay m of at least 1; the cancel taken in cycle t):

+-----------------------------------------------------+------------------------------------------+
| Event                                               | Cycles                                   |
+=====================================================+==========================================+
| cancel in ``PH_ISO``, ``PH_ISO_DLY`` or ``PH_SAVE`` | t + 1 (save strobe low in t + 1)         |
| -> CLKD_OPEN visible                                |                                          |
+-----------------------------------------------------+------------------------------------------+
| cancel in ``PH_RST_ON``, acknowledge high in a >= t | a + 1                                    |
| -> CLKD_OPEN visible                                |                                          |
+-----------------------------------------------------+------------------------------------------+
| state OPEN seen in o, reset requested, leg to       | restore high in o + 1 to o + m,          |
| FULL_RET                                            | ``rst_req_o`` low in o + m + 1           |
+-----------------------------------------------------+------------------------------------------+
| state OPEN seen in o, reset requested, other legs   | ``rst_req_o`` low in o + 1               |
+-----------------------------------------------------+------------------------------------------+
| reset acknowledge seen low in b (or state OPEN seen | CLKD_RUN visible in b + 1, isolation off |
| in b with no reset requested)                       | visible in b + 1 + n                     |
+-----------------------------------------------------+------------------------------------------+
| cancel in ``PH_CLK_STOP``, STOP seen in s >= t ->   | s + 1                                    |
| CLKD_RUN visible                                    |                                          |
+-----------------------------------------------------+------------------------------------------+
| clocks' RUN seen in r in ``PH_CLK_BACK`` (isolation | r + 1                                    |
| off) -> acknowledge ABORTED visible                 |                                          |
+-----------------------------------------------------+------------------------------------------+

Step engine (arp_seq_steps)
---------------------------

Registers (in ``arp_seq_steps``): the leg's step list ``steps_q`` (``arp_step_list_t``), the index
of the next step ``nxt_q``, the running step ``run_step_q`` with its kind and switch, ``run_q`` (a
step runs) and ``in_dly_q`` (its delay counts); ``go_q`` (first step of a down leg) is in
``arp_seq_order``. A step starts (``go``) in the cycle ``PH_IDLE`` takes the request of an up or lower
leg (the step list then comes from the request and the hardware mode, ``idle_go``), in the first
cycle of ``PH_STEP`` after a down leg's reset (``go_q``), in the cycle the previous step completes
when that step's delay is zero, or in the last cycle of the previous step's delay.
At ``go`` the step's controls come from ``arp_step_ctrl``; its kind from the chain's current
``pwrn``:

=============  ==============================================================  =================
Kind           Action                                                          Done
=============  ==============================================================  =================
power on       retention control set (it never changes in such a step); the    last segment's
               chain walks its segments (``on_i``); the first request is in    acknowledge seen
               the ``go`` cycle
power off      every enable of the chain low and ``pwrn`` high at the end of   every acknowledge
               the ``go`` cycle (``off_i``)                                    low, seen
retention      retention control set at the end of the ``go`` cycle            the next cycle
=============  ==============================================================  =================

A step with delay n > 0 then spends n ticks counting its delay (engine flag ``in_dly_q``, still
``PH_STEP``); the next step's ``go`` is in the last of them.

Chain walker (arp_seq_chain)
----------------------------

States: ``C_IDLE``, ``C_REQ`` (request of segment ``idx``), ``C_ON_WAIT`` (segment enabled, waiting
for its acknowledge), ``C_OFF_WAIT`` (enables dropped, waiting for all acknowledges low),
``C_HOLD`` (fault).

- ``C_IDLE`` -> ``C_REQ`` on ``on_i`` (``req`` already high in that cycle, segment 0);
  -> ``C_OFF_WAIT`` on ``off_i`` (enables and ``pwrn`` change at the end of the cycle).
- ``C_REQ`` -> ``C_ON_WAIT`` on the grant pulse: enable ``idx`` high and ``pwrn`` low at the end of
  the pulse cycle; ``req`` low from the next cycle.
- ``C_ON_WAIT``, segment ``idx`` not the last: the grant of ``idx + 1`` is requested early, from
  the second cycle after the grant of ``idx`` (``req`` is low in the cycle after every grant
  pulse) until its pulse; the pulse sets ``pre`` (grant held, segment not enabled). The arbiter
  then holds two weights of the domain.
- ``C_ON_WAIT``: when the synchronized acknowledge of ``idx`` is high: ``rel`` in that cycle;
  for a segment that is not the last, ``idx + 1`` is enabled at the end of that cycle if its
  grant is held (``pre``, or its pulse in this cycle; stays ``C_ON_WAIT``), otherwise its request
  stays high (-> ``C_REQ``); the last one -> ``C_IDLE`` with ``done``.
- ``C_OFF_WAIT``: the acknowledges are looked at only from the third cycle after the drop, when
  the synchronizers show values sampled after it; then all low -> ``C_IDLE`` with ``done``.
- Any state -> ``C_HOLD`` on a fault; -> ``C_OFF_WAIT`` on a fault clear (enables low).

Both chains see the domain's grant pulse; a chain takes it only when it requested in the previous
cycle (only one chain requests at a time). A fault releases every weight the chain holds, one
``rel`` pulse per cycle from the cycle after the fault: the segment waiting in ``C_ON_WAIT``, an
early grant held or arriving in the fault cycle, and a grant arriving in ``C_HOLD`` for a request
of the fault cycle (a count of owed pulses, at most two).

Timers (arp_seq_timer)
----------------------

- Delay: loaded at a stage entry with n, decremented on each ``dly_tick_i``; done in the cycle the
  count is zero, or one with a tick. Loaded with n at ``PH_ISO_DLY``, by the engine at the end of
  a step with a delay, and for ``PH_EXIT`` (in the cycle the reset acknowledge is seen low); with
  max(1, n) at ``PH_SAVE`` and ``PH_RESTORE``. With ``DLY_PRESCALE`` = 0 a delay of n adds
  exactly n cycles and a strobe of n lasts n cycles.
- Timeout: counts the cycles of the current wait; cleared when the stage changes, when a segment
  grant starts a segment wait, at a switch-off, and whenever nothing is awaited. The wait that
  began in cycle w and is still unanswered in cycle w + ``ACK_TIMEOUT`` - 1 enters FAULT at the end
  of that cycle. ``ACK_TIMEOUT`` = 0: never.

Waits and their fault report:

============================================================  ====================  ================
Wait                                                          ``fault_step``        ``fault_code``
============================================================  ====================  ================
clock STOP / RUN (back, exit, after the answer) / OPEN        ``STEP_ISO``          ``FLT_CLK``
reset acknowledge (assert, release; and high before release)  ``STEP_ISO``          ``FLT_RST``
segment acknowledge high or all low                           the running step      ``FLT_SW_LGC`` /
                                                                                    ``FLT_SW_RAM``
fault clear, clocks STOP                                      ``STEP_LGC_OFF``      ``FLT_CLK``
fault clear, acknowledges low                                 ``STEP_LGC_OFF`` /    ``FLT_SW_LGC`` /
                                                              ``STEP_RAM_OFF``      ``FLT_SW_RAM``
============================================================  ====================  ================

FAULT
-----

At the end of the timeout cycle: ``ph_q`` = ``PH_FAULT``, ``rsp_o.fault`` high with step and code,
the pending request acknowledged with result FAULT (in ``PH_RUN_WAIT`` the request has been answered
DONE already: the fault level alone reports it), ``iso_en_o`` high, every other output held; the
chains hold their enables and release a held weight (one ``rel`` pulse); the arbiter request is low
from the next cycle. A request arriving in ``PH_FAULT``, ``PH_CLR_CLK`` or ``PH_CLR`` is answered at
once with FAULT. ``fault_clr_i`` in ``PH_FAULT`` requests isolation on, reset and CLKD_STOP at the
end of that cycle. If the clocks were requested and reported STOP, the switches and controls go to
OFF in that same cycle (no grant is requested) and ``PH_CLR`` follows; otherwise ``PH_CLR_CLK``
holds the enables and controls until the clock controller reports STOP, and the drop happens at
the end of the cycle STOP is seen. If STOP is not seen within ``ACK_TIMEOUT`` cycles, the clear is
abandoned at the end of the timeout cycle: ``PH_FAULT`` again, every output as it is (isolation on,
reset requested, CLKD_STOP requested, enables and controls held), the report step
``STEP_LGC_OFF`` and code ``FLT_CLK``, ``rsp_o.fault`` still high, ``rsp_o.clr_fail`` a one-cycle
pulse in the next cycle; the next ``fault_clr_i``
starts the clear again (straight to ``PH_CLR`` if the clocks report STOP by then). No segment
enable ever falls unless the clocks are requested and reported STOP in the cycle before
(assertion). The device entry that a clear may need first (:doc:`sequences`) is the policy
unit's: it passes the clear pulse on to ``fault_clr_i`` only once the devices are quiesced.
``rsp_o.fault`` falls and ``rsp_o.mode`` reads OFF once both chains have seen every acknowledge low
(four cycles after the drop with switches that answer at once). A timeout there abandons the clear
as the clock STOP timeout does: ``PH_FAULT`` again with the segment's switch-off step and code
and the abandon pulse ``rsp_o.clr_fail``.

Cycle counts
------------

aon_clk cycles, ``DLY_PRESCALE`` = 0, every delay zero, switch models answering in the cycle of the
enable (``ack`` = ``en``), no inrush contention. Cycle 0 is the first cycle in which the request is
high and the acknowledge low.

+----------------------------------------------------+---------------------------------------------+
| Event                                              | Cycles                                      |
+====================================================+=============================================+
| same-mode request: acknowledge                     | 1                                           |
+----------------------------------------------------+---------------------------------------------+
| up or lower leg: first step starts                 | 0 (its first inrush request is in cycle 0)  |
+----------------------------------------------------+---------------------------------------------+
| down leg: CLKD_STOP requested                      | 1                                           |
+----------------------------------------------------+---------------------------------------------+
| first power-on segment of a step, from the step's  | 4 (grant flop, enable flop, two             |
| start to its acknowledge seen                      | synchronizer flops; the arbiter decides in  |
|                                                    | the request cycle)                          |
+----------------------------------------------------+---------------------------------------------+
| further power-on segment, from the previous        | 3 (enable flop, two synchronizer flops: its |
| segment's acknowledge seen to its own              | grant was requested early and has come)     |
+----------------------------------------------------+---------------------------------------------+
| step boundary with zero delay                      | 0 (the next step starts in the cycle the    |
|                                                    | previous completes; a power-on step's       |
|                                                    | request is in that cycle)                   |
+----------------------------------------------------+---------------------------------------------+
| retention-only step                                | 1                                           |
+----------------------------------------------------+---------------------------------------------+
| power-off step (drop to acknowledges seen low)     | 3                                           |
+----------------------------------------------------+---------------------------------------------+
| up leg: first RAM step starts -> CLKD_OPEN         | 1                                           |
| requested                                          |                                             |
+----------------------------------------------------+---------------------------------------------+
| up leg: last step done with the clocks OPEN ->     | 1 (``rst_req_o`` low in the next cycle)     |
| reset release requested                            |                                             |
+----------------------------------------------------+---------------------------------------------+
| each other ordering-stage hand-off (a condition    | 1                                           |
| seen -> next stage's outputs)                      |                                             |
+----------------------------------------------------+---------------------------------------------+
| isolation on -> next stage (ISO delay n)           | 1 + n                                       |
+----------------------------------------------------+---------------------------------------------+
| ``ret_save_o`` / ``ret_restore_o`` width           | max(1, n)                                   |
+----------------------------------------------------+---------------------------------------------+
| reset acknowledge seen low -> isolation off,       | 1 + n (isolation off and the acknowledge in |
| CLKD_RUN and acknowledge visible                   | the same cycle)                             |
+----------------------------------------------------+---------------------------------------------+
| completion seen -> acknowledge                     | 1                                           |
+----------------------------------------------------+---------------------------------------------+
| a delay of n ticks                                 | adds n ticks                                |
+----------------------------------------------------+---------------------------------------------+
| acknowledge timeout L, wait starting in cycle w    | FAULT and acknowledge visible in w + L      |
+----------------------------------------------------+---------------------------------------------+

OFF -> ON at Phone (four logic and two RAM segments): the logic acknowledges are seen in cycles
4, 7, 10 and 13; the RAM step starts in cycle 13 with CLKD_OPEN visible in 14; the RAM
acknowledges are seen in 17 and 20. The reset release is requested at the end of the cycle in
which both the last step is done and the clock controller reports OPEN (cycle 20 when OPEN is
seen by then, its own answer taking six to seven cycles from 14), and the acknowledge to the
policy unit is visible in the cycle after the reset acknowledge is seen low. The sequencer's own
share is 21 cycles plus the clock controller's OPEN answer beyond cycle 20 and the reset
controller's release; the clock Q-Channel exit is no longer on the path to the acknowledge.

Assertions
----------

In ``arp_pd_seq`` (at the pins) and ``arp_seq_order`` (the handshake, the stages and the cancel):
the policy request is held (with its mode) until acknowledged; the acknowledge rises only for a
pending request; isolation and reset stay on unless all four controls are at their ON values; the
clocks leave STOP only with the logic controls at ON; reset is released only with every control at
ON and the clocks requested and reported OPEN in the previous cycle, in a cancel's undo as on the
way up (``a_rst_rel_open``); no reset release while a retention save is owed a restore
(``a_rst_rel_restored``: a save followed by the reset assertion is owed until a restore strobe, or
until the logic is neither powered nor retained); only one chain requests at a time; a grant
answers a request of the previous cycle; isolation on in FAULT; a segment enable falls only with
the clocks requested and reported STOP in the previous cycle; ``PH_CLR_CLK`` is left only for
``PH_CLR`` with STOP seen or back to ``PH_FAULT``; reset released only after it was acknowledged; a
step starts only with a step to run; known values on every output. The cancel: only with a request
(``a_cancel_req``), and while the request is pending only in a down leg from ON (requested mode
below ON, hardware mode ON; ``a_cancel_down``); no step starts during an undo
(``a_cancel_no_step``); no undo in ``PH_STEP``, ``PH_RUN_WAIT``, FAULT or the clear
(``a_cancel_late``); an undo only in a leg from ON to a lower mode (``a_cancel_leg``); the abort
stage is one of CLK_STOP, ISO, SAVE, RST with result ABORTED and NONE with any other result
(``a_abort_stage``); an ABORTED answer carries mode ON (``a_abort_mode_on``); an undo enters
``PH_RESTORE`` only after a reset assertion of a leg to FULL_RET (``a_undo_restore``) and
``PH_RST_OFF`` only from ``PH_CLK_OPEN`` with state OPEN or from its restore (``a_undo_rel``). In
``arp_seq_ctrl``: save and restore never together, save only with clocks stopped and isolation on,
restore only with clocks open, reset held and isolation on; the clocks requested RUN only with the
reset released (``a_run_rst_released``); the reset release decided only with the clocks requested
OPEN (``a_rel_req_open``); known values. In ``arp_seq_wait``: a timeout expires only during a wait,
and its report carries a fault code; known values. In ``arp_seq_chain``: one command at a time,
walk and drop only from idle, enables form a thermometer code, ``pwrn`` low exactly when an enable
is high, a grant finds the chain requesting, the request falls in the cycle after the grant, an
early grant is held only while a segment with a successor waits, at most two release pulses are
owed after a fault.
``ARP_ASSERT_EXPR`` is used for the single-expression ones.

Cover points (``ARP_COVER``, in ``arp_seq_order``): a cancel taken in ``PH_CLK_STOP``
(``c_cancel_clk_stop``), ``PH_ISO`` (``c_cancel_iso``), ``PH_ISO_DLY`` (``c_cancel_iso_dly``),
``PH_SAVE`` (``c_cancel_save``), ``PH_RST_ON`` before the acknowledge (``c_cancel_rst_wait``) and
in its cycle (``c_cancel_rst_ack``); a clock deny after a cancel (``c_cancel_denied``); an
undo's restore (``c_undo_restore``); a cancel
ignored in ``PH_STEP``, past the point of no return (``c_cancel_ignored``); an ABORTED answer
(``c_aborted``).

What was run
------------

Verilator ``--lint-only -Wall`` at (4, 2), (2, 1) and (1, 1) segments; slang; Yosys
``read_slang -D SYNTHESIS`` with ``check -assert``; the Verible format check. A designer's smoke
simulation (not a unit test: the unit tests are written from the specification by someone else)
ran every mode pair, a clock deny, a switch timeout and its clear, six domains competing for the
budget and a weight above the budget. Timing was not run through synthesis.

For the overlapped up path and the split into ``arp_pd_seq`` and ``arp_seq_steps``: the same lint
and elaboration checks; a designer's scratch simulation (outside the repository) of one sequencer
on the arbiter with immediate switches and clock and reset models of six and five cycles (every
mode pair used by the up and down paths, step and isolation delays, a withheld logic acknowledge
with two grants held, its FAULT and clear: the weights return to zero), with identical cycle
traces before and after the split; and the top-level benches of main with the new RTL, whose
failures were the ordering checks that the previous specification stated. The unit benches of
``dv/unit/seq`` follow the new contract once their models are updated.

For the abandoned clear (a clock STOP timeout during a fault clear returns to FAULT) and the
policy unit's device entry before a clear: the same lint and elaboration checks; the sequencer's
unit tests, every Bring-up top-level test of the test plan's lists, and of Phone the timeout,
wake latency and wake-accept tests with the clock, reset, PLL and emergency tests (the other
Phone tests were not run to their end for these changes); and a
designer's scratch probe at the top level of Bring-up (outside the repository, not a test of the
suite): a clock device whose exit takes 3000 cycles makes the clocks' RUN wait time out after the
devices exited; the clear then entered the devices to OFF (QREQn low, PSTATE OFF) with the
switches on, its clock stop timed out and it returned to FAULT with step ``STEP_LGC_OFF`` and code
``FLT_CLK``, the switches still on; once the clock exit had completed a second clear took the
domain to OFF. With the devices denying, the clear was refused (last result DENIED, devices
running, switches on), and a later clear with the devices accepting went to OFF. No design
assertion fired; the reference model of the test bench does not yet know these sequences.

For the cancel (``req_i.cancel``, ABORTED with ``abort_stage``) and the split into
``arp_seq_order``, ``arp_seq_ctrl`` and ``arp_seq_wait``: ``make lint`` and ``make elab`` on both
configurations; the sequencer's unit tests of ``dv/unit/seq`` (29 tests, all pass; their driver
holds the cancel low, so they check that nothing changed without it); the four sequencer mutants
of the mutant table on the moved lines (M03, M11, M15, M26: all killed by their named tests). A
designer's scratch simulation (outside the repository, not a unit test) of one sequencer with
two logic and one RAM segment, immediate switches, a registered grant, and clock and reset
models answering five and four cycles after a request change: requests from ON to OFF, MEM_RET
and FULL_RET with STEP_ISO and STEP_SAVE delays of 0, 2 and 3 ticks, each with the cancel raised
in one of the 1st to 39th cycles after the request (351 cases): ABORTED with the stage of the
cycle the cancel was taken in (CLK_STOP, ISO, SAVE, RST), the domain back at ON (isolation off,
reset released, clocks RUN, every enable high, retention controls unchanged) up to the cycle the
reset acknowledge arrives, DONE from the first switch step on; the cycle counts of that RTL's undo
read from its traces; a clock deny after a cancel (DENIED) and a reset acknowledge withheld in
the undo (FAULT, ``STEP_ISO``, ``FLT_RST``). No design assertion fired, and the traces were
identical before and after the ordering stages moved to ``arp_seq_order``. The top-level runs of
this change are listed in :doc:`uarch_cluster` ("What was run"). The cancel's unit and top-level
tests are not written by this change.


For the ordering stages' code brought together (``PH_ISO`` and ``PH_ISO_DLY`` in one branch, the
end of an up leg's steps and ``PH_CLK_OPEN`` in one, and one choice of the isolation-off stage for
the cancel's undo in ``PH_ISO``, ``PH_ISO_DLY``, ``PH_SAVE`` and ``PH_RST_OFF`` and for the up
leg's reset release; no change of function): ``make lint`` and ``make elab`` on both
configurations; the sequencer's unit tests of ``dv/unit/seq`` (29 tests, all pass); the top-level
tests listed in :doc:`uarch_cluster` ("What was run") for the deny under the hold, which ran on
this RTL; ``make formal`` (five proofs, all pass, the sequencer timer's among them).

For the undo by the way up (the order of :doc:`sequences`, "Abort of a down leg and its undo"):
``make lint`` on both configurations (clean); the sequencer's unit tests of ``dv/unit/seq`` (29
tests, all pass; their driver holds the cancel low); a designer's scratch simulation (outside the
repository, not a unit test) of one sequencer with two logic and one RAM segment, immediate
switches, a registered grant, clock and reset models answering five and four cycles after a
request change, requests from ON to FULL_RET, OFF and MEM_RET with STEP_ISO and STEP_SAVE delays
of 0, 2 and 3 ticks and a STEP_RESTORE delay of 3, the cancel raised in each of the 1st to 39th
cycles after the request (1053 cases: ABORTED in CLK_STOP 162, ISO 72, SAVE 18, RST 135, DONE
666), with checks of its own at the pins (the reset released only with the clocks reported OPEN
in the previous cycle, never after a save and a reset assertion without a restore, isolation off
only with the reset released and the gates open, ABORTED only with isolation off, the reset
released, the clocks RUN and mode ON): no failure and no design assertion; the cycle counts of
the table above read from its traces. The same bench on the previous RTL reported 135 releases
with the clocks stopped, 45 without the restore and 225 isolation falls with the gates closed;
with the previous cancel in ``PH_RST_ON`` planted in a copy of this RTL, ``a_rst_rel_open``,
``a_rel_req_open``, ``a_undo_rel`` and ``a_rst_rel_restored`` fired. With the cancel held low
the same bench gave cycle-identical traces (stage, strobes, reset, isolation, clocks, answer) on
this RTL and the previous one over 1053 transitions down and back up. ``make elab`` on both
configurations (clean). Top level on Bring-up: the cluster tests (``cluster_cfg``,
``cluster_devch``, ``cluster_fault``, ``cluster_idle``, ``cluster_lat``, ``cluster_past``,
``cluster_random`` seed 1, ``cluster_restart``, ``cluster_two``, ``dbg_cluster``,
``cluster_stage``) and ``deny``, ``pairs``, ``fclr``, ``dbg_dyn``, ``dbg_fclr``, the five
``dyn_`` tests, ``sys_cut``, ``sys_redeny``, ``rststage_pd``, ``clkrst_stage`` and
``wakelat``: all pass but ``cluster_stage`` and ``dbg_cluster``, whose scoreboard checks the
previous undo (the domain's clocks held stopped until isolation is off, and no restore in a
cancelled transition) and so fails on the order above; the tests' own checks (the abort stage
over the offsets, the point of no return) pass. In a scratch copy of that bench (outside the
repository) the reset-stage cancel of a leg to FULL_RET showed at the pins: save, reset
asserted, clocks opened and toggling with the reset held, OPEN, one restore cycle, reset
released with the clocks running, isolation off after the STEP_ISO delay, RUN, ABORTED. On
Phone: ``wakelat`` 34 cycles worst (limit 40) and ``cluster_lat`` 79 cycles worst (limit 80),
as before. The cancel's unit and top-level tests are not written by this change.
