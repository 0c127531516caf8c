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
``arp_pd_seq``         ordering-stage state machine, step engine, controls, response, FAULT
``arp_seq_chain``      one per switch chain (logic: ``NUM_LGC_SEG``, RAM: ``NUM_RAM_SEG``): segment
                       walk under inrush grants, switch-off, acknowledge synchronizers
                       (``arp_sync2``), enables and ``pwrn``
``arp_seq_timer``      delay counter (delay ticks) and acknowledge-timeout counter (aon_clk cycles)
=====================  ===========================================================================

File list order: ``rtl/seq/arp_seq_timer.sv``, ``rtl/seq/arp_seq_chain.sv``,
``rtl/seq/arp_pd_seq.sv`` (after ``rtl/common/arp_sync2.sv``).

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
``PH_STEP``        step engine runs the leg's steps                     last step (and delay)
                                                                        done: up leg ->
                                                                        ``PH_CLK_OPEN``; else
                                                                        ack DONE, mode = leg end
``PH_STEP_DLY``    the running step's delay                             delay done -> next step
                                                                        or as above
``PH_CLK_OPEN``    ``clk_req_o`` = CLKD_OPEN                            state OPEN and
                                                                        ``rst_ack_i`` high
``PH_RESTORE``     ``ret_restore_o`` high (leg from FULL_RET only)      max(1, RESTORE delay)
                                                                        ticks
``PH_RST_OFF``     ``rst_req_o`` low                                    ``rst_ack_i`` low
``PH_EXIT``        ``clk_req_o`` = CLKD_RUN; in parallel STEP_ISO       state RUN and isolation
                   delay then ``iso_en_o`` low                          off: mode ON; second leg
                                                                        -> ``PH_CLK_STOP``; else
                                                                        ack DONE
``PH_FAULT``       outputs held, isolation on                           ``fault_clr_i`` ->
                                                                        ``PH_CLR``
``PH_CLR``         isolation on, reset requested, CLKD_STOP requested   both chains idle (every
                   (not waited for), every enable low, controls high,   acknowledge low): fault
                   strobes low                                          low, mode OFF, ``PH_IDLE``
=================  ===================================================  =========================

"next" after the isolation stage is ``PH_SAVE`` for a leg to FULL_RET, ``PH_RST_ON`` otherwise.
The reset release waits for ``rst_ack_i`` high before it drops ``rst_req_o`` (four-phase rule);
in practice the acknowledge has long been high. Any state with an acknowledge wait goes to
``PH_FAULT`` on a timeout (below).

The clock requests are state matches. A stale response cannot complete a wait: each new request
differs from the state the previous wait ended in (RUN -> STOP, STOP -> OPEN, OPEN -> RUN), and the
reset acknowledge is a flop of the reset controller that follows the request a cycle later at the
earliest.

Step engine
-----------

Registers: the leg's step list ``steps_q`` (``arp_step_list_t``), the index of the next step
``nxt_q``, the running step ``run_step_q`` with its kind and switch, and ``go_q`` (first step of a
leg). A step starts (``go``) in the first cycle of ``PH_STEP`` (``go_q``), in the cycle the previous
step completes when that step's delay is zero, or in the last cycle of the previous step's delay.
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

A step with delay n > 0 then spends n ticks in ``PH_STEP_DLY``; the next step's ``go`` is in the
last of them.

Chain walker (arp_seq_chain)
----------------------------

States: ``C_IDLE``, ``C_REQ`` (request of segment ``idx``), ``C_ON_WAIT`` (segment enabled, waiting
for its acknowledge), ``C_OFF_WAIT`` (enables dropped, waiting for all acknowledges low),
``C_HOLD`` (fault).

- ``C_IDLE`` -> ``C_REQ`` on ``on_i`` (``req`` already high in that cycle, segment 0);
  -> ``C_OFF_WAIT`` on ``off_i`` (enables and ``pwrn`` change at the end of the cycle).
- ``C_REQ`` -> ``C_ON_WAIT`` on the grant pulse: enable ``idx`` high and ``pwrn`` low at the end of
  the pulse cycle; ``req`` low from the next cycle.
- ``C_ON_WAIT``: when the synchronized acknowledge of ``idx`` is high: ``rel`` in that cycle, and
  for a segment that is not the last also ``req`` of ``idx + 1`` in that cycle (-> ``C_REQ``);
  the last one -> ``C_IDLE`` with ``done``.
- ``C_OFF_WAIT``: the acknowledges are looked at only from the third cycle after the drop, when
  the synchronizers show values sampled after it; then all low -> ``C_IDLE`` with ``done``.
- Any state -> ``C_HOLD`` on a fault; -> ``C_OFF_WAIT`` on a fault clear (enables low).

Both chains see the domain's grant pulse; a chain takes it only when it requested in the previous
cycle (only one chain requests at a time). A fault while a weight is held (``C_ON_WAIT``, or a grant
arriving in or after the fault cycle) gives one ``rel`` pulse in the cycle after.

Timers (arp_seq_timer)
----------------------

- Delay: loaded at a stage entry with n, decremented on each ``dly_tick_i``; done in the cycle the
  count is zero, or one with a tick. Loaded with n at ``PH_ISO_DLY``, ``PH_STEP_DLY`` and the
  exit isolation delay; with max(1, n) at ``PH_SAVE`` and ``PH_RESTORE``. With
  ``DLY_PRESCALE`` = 0 a delay of n adds exactly n cycles and a strobe of n lasts n cycles.
- Timeout: counts the cycles of the current wait; cleared when the stage changes, when a segment
  grant starts a segment wait, at a switch-off, and whenever nothing is awaited. The wait that
  began in cycle w and is still unanswered in cycle w + ``ACK_TIMEOUT`` - 1 enters FAULT at the end
  of that cycle. ``ACK_TIMEOUT`` = 0: never.

Waits and their fault report:

======================================  =============================  ===========================
Wait                                    ``fault_step``                 ``fault_code``
======================================  =============================  ===========================
clock STOP / RUN (back, exit) / OPEN    ``STEP_ISO``                   ``FLT_CLK``
reset acknowledge (assert, release;     ``STEP_ISO``                   ``FLT_RST``
and high before release)
segment acknowledge high or all low     the running step               ``FLT_SW_LGC`` /
                                                                       ``FLT_SW_RAM``
fault clear, acknowledges low           ``STEP_LGC_OFF`` /             ``FLT_SW_LGC`` /
                                        ``STEP_RAM_OFF``               ``FLT_SW_RAM``
======================================  =============================  ===========================

FAULT
-----

At the end of the timeout cycle: ``ph_q`` = ``PH_FAULT``, ``rsp_o.fault`` high with step and code,
the pending request acknowledged with result FAULT, ``iso_en_o`` high, every other output held; the
chains hold their enables and release a held weight (one ``rel`` pulse); the arbiter request is
low from the next cycle. A request arriving in ``PH_FAULT`` or ``PH_CLR`` is answered at once with
FAULT. ``fault_clr_i`` in ``PH_FAULT`` drives the OFF controls at the end of that cycle (no grant
is requested); ``rsp_o.fault`` falls and ``rsp_o.mode`` reads OFF once both chains have seen every
acknowledge low (four cycles after the clear pulse with switches that answer at once). A timeout
there re-enters FAULT.

Cycle counts
------------

aon_clk cycles, ``DLY_PRESCALE`` = 0, every delay zero, switch models answering in the cycle of the
enable (``ack`` = ``en``), no inrush contention. Cycle 0 is the first cycle in which the request is
high and the acknowledge low.

=====================================================  ==========================================
Event                                                  Cycles
=====================================================  ==========================================
same-mode request: acknowledge                         1
up or lower leg: first step starts                     1
down leg: CLKD_STOP requested                          1
power-on segment, from the previous segment's (or the  4 (request, grant flop, enable flop, two
step start's) acknowledge seen to its own              synchronizer flops: the arbiter decides in
                                                       the request cycle)
step boundary with zero delay                          0 (the next step starts in the cycle the
                                                       previous completes; a power-on step's
                                                       request is in that cycle)
retention-only step                                    1
power-off step (drop to acknowledges seen low)         3
each ordering-stage hand-off (a condition seen ->      1
next stage's outputs)
isolation on -> next stage (ISO delay n)               1 + n
``ret_save_o`` / ``ret_restore_o`` width               max(1, n)
exit: CLKD_RUN requested -> isolation off              1 + n
completion seen -> acknowledge                         1
a delay of n ticks                                     adds n ticks
acknowledge timeout L, wait starting in cycle w        FAULT and acknowledge visible in w + L
=====================================================  ==========================================

OFF -> ON at Phone (four logic and two RAM segments): the last RAM acknowledge is seen in cycle
1 + 6 x 4 = 25; then CLKD_OPEN requested (26), reset release requested one cycle after the clock
controller reports OPEN, CLKD_RUN requested one cycle after the reset acknowledge falls, isolation
off one cycle later, and the acknowledge one cycle after both isolation off and RUN are seen. The
sequencer's own share is 29 cycles plus the clock controller's OPEN and RUN answers and the reset
controller's release. With one-cycle clock and reset models the designer's smoke simulation
measured 32 cycles from the request to the acknowledge.

Assertions
----------

In ``arp_pd_seq``: the policy request is held (with its mode) until acknowledged; the acknowledge
rises only for a pending request; isolation and reset stay on unless all four controls are at
their ON values; save and restore never together, save only with clocks stopped and isolation
on, restore only with clocks open, reset held and isolation on; only one chain requests at a time;
a grant answers a request of the previous cycle; isolation on in FAULT; reset released only after
it was acknowledged; a step starts only with a step to run; known values on every output. In
``arp_seq_chain``: one command at a time, walk and drop only from idle, enables form a thermometer
code, ``pwrn`` low exactly when an enable is high, a grant finds the chain requesting, the request
falls in the cycle after the grant. ``ARP_ASSERT_EXPR`` is used for the single-expression ones.

What was run
------------

Verilator ``--lint-only -Wall`` at (4, 2), (2, 1) and (1, 1) segments; slang; Yosys
``read_slang -D SYNTHESIS`` with ``check -assert``; the Verible format check. A designer's smoke
simulation (not a unit test: the unit tests are written from the specification by someone else)
ran every mode pair, a clock deny, a switch timeout and its clear, six domains competing for the
budget and a weight above the budget. Timing was not run through synthesis.
