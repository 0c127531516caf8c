Power sequences
===============

The switch steps come from the paper "Low Power Design Using Arm Low Power IP Components", Section
6.2: Table 1 (logic transitions), Table 2 (RAM transitions) and Table 3 (power mode transitions).
``arp_pkg::arp_step_list`` and ``arp_pkg::arp_step_ctrl`` hold them as constant tables.

Modes
-----

====================  =========  =========  =========  =========  ================================
Mode                  lgcpwrn    lgcretn    rampwrn    ramretn    Meaning
====================  =========  =========  =========  =========  ================================
ON                    0          1          0          1          logic and RAM powered
FULL_RET              1          0          1          0          logic and RAM in retention
MEM_RET               1          1          1          0          logic off, RAM retained
OFF                   1          1          1          1          everything off
====================  =========  =========  =========  =========  ================================

All four controls are active low. The clock-gated idle state inside ON is ON with every clock of
the domain gated by idle auto-gating; it is reported (``PD_STATUS.clk_idle``), not a mode.

Step table
----------

=========================  =======================================================================
From -> to                 Steps (each followed by its programmable delay)
=========================  =======================================================================
OFF -> ON                  LGC_ON, RAM_ON (Table 3)
FULL_RET -> ON             LGC_RET_ONRET, LGC_ONRET_ON, RAM_RET_ONRET, RAM_ONRET_ON (Table 3)
MEM_RET -> ON              LGC_ON, RAM_RET_ONRET, RAM_ONRET_ON (Table 3)
ON -> OFF                  RAM_OFF, LGC_OFF (Table 3)
ON -> FULL_RET             RAM_ON_ONRET, RAM_ONRET_RET, LGC_ON_ONRET, LGC_ONRET_RET (Table 3)
ON -> MEM_RET              RAM_ON_ONRET, RAM_ONRET_RET, LGC_OFF (Table 3)
FULL_RET -> MEM_RET        LGC_OFF (retention switch of the logic off)
FULL_RET -> OFF            RAM_OFF, LGC_OFF
MEM_RET -> OFF             RAM_OFF
OFF -> MEM_RET             OFF -> ON, then ON -> MEM_RET
OFF -> FULL_RET            OFF -> ON, then ON -> FULL_RET
MEM_RET -> FULL_RET        MEM_RET -> ON, then ON -> FULL_RET
X -> X                     nothing; the request completes at once with DONE
=========================  =======================================================================

The three pairs through ON run the full up sequence to ON and then the full down sequence, with
every ordering rule below applied to each half. The devices are not exited in between: the domain
passes through ON with its devices quiesced. The dependency rule treats the whole transition as a
transition involving ON (``arp_pair_uses_on``).

Kinds of step
-------------

The step's controls after the step are given by Table 1 or 2. Compared with the controls before it:

- **power switch on** (``pwrn`` 1 -> 0: LGC_ON, LGC_RET_ONRET, RAM_ON, RAM_RET_ONRET): the
  retention control is set to its new value, then the switch chain's segments are turned on one at
  a time, in index order: request the inrush arbiter (``ram`` selects the RAM weight), on the
  grant pulse drive the segment enable high, wait for its synchronized acknowledge high (timeout),
  pulse the arbiter release (which frees the weight) while requesting the next segment. The
  ``pwrn`` output falls when the first segment is enabled.
- **power switch off** (``pwrn`` 0 -> 1: LGC_OFF from ON, LGC_ONRET_RET, RAM_OFF from ON,
  RAM_ONRET_RET): every segment enable of the chain falls in one cycle, ``pwrn`` rises with them,
  then the unit waits for every segment acknowledge low (timeout). No grant is needed.
- **retention only** (``pwrn`` unchanged: LGC_ON_ONRET, LGC_ONRET_ON, RAM_ON_ONRET, RAM_ONRET_ON,
  LGC_OFF from FULL_RET, RAM_OFF from a retention state): only ``retn`` changes.

Each step then runs its programmable delay: ``PD_DLYn`` byte of the step (index ``arp_step_e``) in
delay ticks. A tick is a pulse every (``DLY_PRESCALE`` + 1) aon_clk cycles from a free-running
prescaler. A delay of N ticks ends with the N-th tick after the cycle in which the step completed,
and the next action may start in that tick's cycle: with a prescale of zero the delay is exactly N
cycles; with a prescale P it lasts from (N - 1)(P + 1) + 1 to N(P + 1) cycles. A delay of zero adds
no cycle. The segment enables follow the table: a chain's enables are all high exactly when its
``pwrn`` is 0 and the step that turned it on has finished walking.

Ordering around the steps
-------------------------

Going down from ON (to OFF, MEM_RET or FULL_RET), after the policy unit has quiesced every device
and bridge slot of the domain:

1. Clocks stop: request ``CLKD_STOP`` from the clock controller; each clock of the domain runs
   its own Q-Channel entry (QREQn low, QACCEPTn low) and then closes its gate. If a clock device
   denies, the sequencer requests ``CLKD_RUN`` back, waits for it, and completes the request with
   result DENIED; nothing has been switched.
2. Isolation on (``iso_en_o`` high), then the ``STEP_ISO`` delay.
3. FULL_RET only: retention save, ``ret_save_o`` high for the ``STEP_SAVE`` delay (at least one
   cycle), clocks stopped.
4. Reset asserted for every reset domain of the power domain (``rst_req`` high, wait for
   ``rst_ack`` high). Retention flops keep their shadow state through reset.
5. The switch steps of the table, with their delays.

A cancel of an abortable transition before step 5 is undone as "Abort of a down leg and its undo"
(below) states.

Going up to ON (from OFF, MEM_RET or FULL_RET):

1. The switch steps of the table, with their delays; reset stays asserted, isolation stays on.
   The first segment's inrush request is made in the cycle the sequencer sees the request.
2. Clocks open: ``CLKD_OPEN`` (gates open, each clock's QREQn still low) is requested as soon as
   every logic step of the leg has completed with its delay, which is when the first RAM step
   starts: the clocks open while the RAM steps run, with reset asserted and isolation on.
3. FULL_RET only: retention restore, ``ret_restore_o`` high for the ``STEP_RESTORE`` delay (at
   least one cycle), once every step is done and the clocks are open, before reset release.
4. Reset release (``rst_req`` low), once every step and delay is done and the clock controller
   reports OPEN (and the restore is over): the reset controller releases the domain's reset
   domains in release-stage order, each synchronized in its target clock and acknowledged back;
   wait for ``rst_ack`` low.
5. The ``STEP_ISO`` delay, counted from the cycle the reset acknowledge is seen low, then
   isolation off; ``CLKD_RUN`` is requested in the cycle the reset acknowledge is seen low.
6. In the cycle isolation goes off the sequencer acknowledges the policy unit (an internal
   hand-off, result DONE), and the policy unit exits the devices (QREQn high, P-Channel PSTATE
   ON) while the clock Q-Channels exit (QREQn high, wait for QACCEPTn high). The sequencer's
   hardware mode reads ON once every clock of the domain reports RUN, and it takes no further
   request before that. The request completes to software (DONE status and event, busy low) only
   when both the device exit is answered and the hardware mode reads ON; a timeout of the clocks'
   RUN completes it as FAULT (never DONE followed by FAULT).

For a pair through ON the up leg ends only when the clocks report RUN and isolation is off; then
the down leg starts (its devices are not exited in between).

Ordering rules, and why the overlaps keep them:

- Power before clocks open: the clocks of a domain open only once its logic is powered (every
  logic segment acknowledged, the logic steps' delays done). They may open while the RAM segments
  of the same domain are still turned on, because the RAMs' inputs, the clock among them, come
  from the domain's logic, which is held in reset: no RAM access can start. Table 3 already powers
  the logic before the RAM, so the RAM inputs are driven while the RAM is off in every up
  sequence; the clock is one more such input.
- Reset held until the clocks run: reset is released only after every switch step (logic and
  RAM) with its delay is done and the clock controller reports OPEN. The reset synchronizers run
  on the ungated clocks, so releasing earlier would take the logic out of reset without clock
  edges; the release therefore waits for OPEN.
- Ungate before exit: the gates are open (OPEN) before any device or clock Q-Channel exits.
- Device exit after reset release: a Q-Channel device leaves reset with QACCEPTn low, so QREQn
  must still be low when its reset is released (the interface leaves reset stopped); the device
  exit therefore waits for the reset acknowledge, and for isolation off. The clock Q-Channels
  and the device channels exit in parallel: neither waits for the other, and both find the gates
  open and reset released.
- Quiescence first on the way down: unchanged (devices, then clocks, then isolation, save, reset,
  switches).

Between the lower modes (MEM_RET -> OFF, FULL_RET -> MEM_RET, FULL_RET -> OFF) clocks stay stopped,
isolation stays on and reset stays asserted: only the switch steps run.

While a domain is OFF, MEM_RET or FULL_RET: clocks ``CLKD_STOP``, isolation on, reset asserted,
device Q-Channels QREQn low, P-Channel PSTATE at the mode the devices accepted.

Abort of a down leg and its undo
--------------------------------

A transition leaving ON that the policy unit marks abortable (under a cluster hold, or in dynamic
mode with PD_CTRL abort enable set) is cancelled when its target is raised back to ON before its
point of no return, the start of the first switch step of its down leg (:doc:`uarch_policy`,
"Abort"). The sequencer takes the cancel in steps 1 to 4 of the way down (clock stop, isolation
and its delay, retention save, reset assertion), answers the request ABORTED with mode ON, and
the domain's settled mode is ON throughout. This section is the one statement of the undo's
order; every other section refers to it.

The undo brings the domain back to ON by the way up from its clocks-open stage, with the same
ordering rules (clocks open before the reset release, restore after a save before the reset
release, isolation off after both, the devices exit last). A step of the list applies only when
the cancelled leg has done what it undoes; the others are skipped:

1. Clock stop in flight: a cancel during step 1 of the way down lets the stop complete (a clock
   Q-Channel handshake cannot be withdrawn before its answer); a clock deny instead completes
   the request DENIED, as for any deny. With nothing else done, the clocks are then requested
   ``CLKD_RUN`` as after a deny, and steps 2 to 5 are skipped.
2. Clocks open: ``CLKD_OPEN`` is requested (gates open, each clock's QREQn still low), with
   isolation on and, after a reset assertion, reset held (an assertion in flight is first
   acknowledged high, four-phase); the clock controller must report OPEN.
3. Retention restore, after a reset assertion of a leg to FULL_RET (its save complete): the
   reset has taken the logic's state, which the retention flops hold; ``ret_restore_o`` high
   for the ``STEP_RESTORE`` delay (at least one cycle), clocks open, reset held, isolation on.
   A cancel during the save needs no restore: the logic was never reset and keeps its state;
   the save strobe ends at the end of the cycle the cancel is taken in.
4. Reset release, after a reset assertion: ``rst_req`` low once the clocks report OPEN and the
   restore is over; wait for ``rst_ack`` low.
5. ``CLKD_RUN`` is requested, and the ``STEP_ISO`` delay starts, in the cycle the reset
   acknowledge is seen low (without a reset assertion: the cycle the clocks are seen OPEN);
   isolation goes off at the end of the delay (at once with a zero delay).
6. The request is answered ABORTED, with mode ON, in the cycle after isolation is off and the
   clocks report RUN; the policy unit then exits the devices, as after a deny.

The domain's switches and retention controls (``lgcretn``, ``ramretn``) never change in a cancelled
leg. Each wait of the undo has the acknowledge timeout of the same wait on the way up; a timeout
puts the domain in FAULT as on any path. The stage reported with the ABORTED result (``PD_STATUS``
abort stage) is the step of the way down in which the cancel was taken: CLK_STOP (step 1), ISO
(step 2, with its delay), SAVE (step 3), RST (step 4, until its acknowledge high, in the cycle of
the acknowledge included). From the first switch step on, a cancel is ignored: the leg completes.

Reset state
-----------

After ``por_ni`` every domain is OFF: all four controls high, every segment enable low, isolation
on, save and restore low, reset requested, clocks requested ``CLKD_STOP``. The domain's devices
see QREQn low and PREQ low with PSTATE OFF.

FAULT
-----

A timeout waiting for a switch segment acknowledge (either level), for the clock controller to
reach the requested state, or for the reset controller's acknowledge puts the domain in FAULT:

- every output holds its value at the moment of the timeout; isolation is held on if it was on and
  is turned on if it was off; the arbiter request is dropped and any weight held is released;
- ``rsp.fault`` goes high with the step (``fault_step``, or the step name of the ordering stage:
  ``STEP_ISO`` for clock and reset waits) and the code (``arp_fault_e``); the policy request
  completes with result FAULT and a fault interrupt;
- a system reset (warm, watchdog or software) that holds a domain's reset release longer than
  ``ACK_TIMEOUT`` ends the up leg in FAULT (step ``STEP_ISO``, code ``FLT_RST``), which stays
  after the system reset until software clears it;
- the domain takes no request until software writes ``PD_FAULT_CLR``. The clear never removes
  power from a domain whose devices or clocks have not stopped:

  1. Devices. If the FAULT came after the domain's device exit was answered (a timeout of the
     clocks' RUN on the way up to ON, which the devices' exit runs beside), the clear first runs
     the device entry to OFF through the device channel controller (Q-Channel QREQn low,
     P-Channel PSTATE OFF, in the channel's distributor order), with the domain still in FAULT
     (isolation on, reset as it was, switches as they were). If a device denies, the channel
     backs out the slots that accepted, as for any denied entry, and the clear is refused: the
     domain stays in FAULT with its devices running, the deny is reported (status last result
     DENIED, the deny event and interrupt), the fault report is unchanged, and nothing else
     happens; software may write ``PD_FAULT_CLR`` again. A fault at any other point leaves the
     devices quiesced (entered, or never exited), so this step is skipped and the clear reaches
     the sequencer in the cycle it is written, as before.
  2. Clocks and switches. The sequencer drives the domain to OFF without grants: isolation on,
     reset asserted, save and restore low, clocks ``CLKD_STOP`` requested. If the clocks were not
     requested and reported stopped at the clear (a fault after the clocks were asked to open,
     from the first RAM step of an up leg on, or during a clock wait), the switches stay as they
     are until the clock controller reports STOP, a wait bounded by the acknowledge timeout. If
     it expires the clear is abandoned: the domain stays in FAULT with the switches, isolation,
     reset and the ``CLKD_STOP`` request as they are, and the fault report becomes step
     ``STEP_LGC_OFF`` with code ``FLT_CLK`` (the clear's switch-off waiting for the clocks, a
     pair no other wait reports); the fault level stays high (no new fault event), and the
     abandon is reported by the domain's ``PD_FCLR_FAIL`` bit and interrupt source FCLR_FAIL
     (the sequencer's one-cycle abandon pulse, seen by the register block two cycles after the
     timeout cycle); software may
     write ``PD_FAULT_CLR`` again, which drops the switches at once if the clocks have reported
     STOP by then, or waits again. Then every segment enable low and all four controls high; the
     fault clears and the mode reads OFF once every segment acknowledge is low. A timeout of that
     wait re-enters FAULT and abandons the clear the same way: the fault report becomes the
     segment's switch-off step and code (``STEP_LGC_OFF`` with ``FLT_SW_LGC``, or ``STEP_RAM_OFF``
     with ``FLT_SW_RAM``), the fault level stays high (no new fault event), and the domain's
     ``PD_FCLR_FAIL`` bit and interrupt source FCLR_FAIL report the abandon; software may write
     ``PD_FAULT_CLR`` again. In the cycle the domain leaves FAULT at OFF the policy unit reports
     the clear's completion: the domain's ``PD_FCLR_DONE`` bit and interrupt source FCLR_DONE.

  So power is removed only with the devices quiesced and the clocks requested and reported
  stopped, in a fault clear as on every down path.

The alternative of answering a transition to ON only after the clocks' RUN (device exit after the clock exit, so a
RUN timeout comes before any device exits) was not taken: it puts the clock Q-Channel exit
(about six cycles) back on the wake path, about 40 cycles against the limit of 40.

The acknowledge timeout is ``ACK_TIMEOUT`` aon_clk cycles, counted from the start of each wait;
zero disables it.

Wake latency budget
-------------------

The wake target (Phone: from a wake pin's edge to QREQn high on every Q-Channel device of an OFF
domain in dynamic mode, parents ON, no inrush contention, models answering at once, minus the
programmed step delays: at most 40 aon_clk cycles) sets the up path. A serial up path (each stage
waiting for the previous one, four cycles per segment) adds up to about 50 cycles at Phone (four
logic and two RAM segments), so the stages overlap where the ordering rules above allow it.

Candidates considered:

- Request the next segment's inrush grant while the current segment's acknowledge is in flight:
  taken. A segment then costs its enable flop and the two acknowledge synchronizer flops (3
  cycles, the first segment of a step 4). The arbiter holds two weights of the domain for those
  cycles, which is conservative against the budget; a second request of a domain is granted only
  in a cycle in which every waiting first request is granted too (or none waits), so it never
  delays another domain (the inrush bound is unaffected) and the invariant ``in_use`` <= budget
  holds (both weights count).
- Device channel exit in parallel with the clock Q-Channel exit, once the clocks are open and
  reset is released: taken (step 6 above), saving the clock exit handshake (about 6 cycles).
- Hand-off cycles between ordering stages: removed where the next stage's condition is known in
  the same cycle. The first inrush request is made in the cycle the request is seen; the reset
  release is requested in the cycle the last step ends if the clocks already report OPEN;
  isolation off (zero ``STEP_ISO`` delay), ``CLKD_RUN`` and the acknowledge to the policy unit
  are all decided in the cycle the reset acknowledge is seen low.
- Clocks opening (reset still held) in parallel with the RAM switch steps: taken, after the logic
  steps (see the ordering rules above). Opening them in parallel with the logic steps is not: the
  domain's clock tree and flops are in the logic power region.
- Releasing reset in parallel with the clocks opening: not taken; the reset synchronizers run on
  the ungated clock, so the release could reach logic whose clock gate is still closed.

Budget at Phone, immediate models, delays zero, cycle numbers counted from the wake pin's edge
(the aon_clk edge at or after it is edge 1):

+---------------------------------------------------------------+---------------------+
| Stage                                                         | Cycles (cumulative) |
+===============================================================+=====================+
| wake synchronizer (2 flops) and masked ``pd_wake`` register   | 3 (3)               |
+---------------------------------------------------------------+---------------------+
| policy decision, ``seq_req`` flop                             | 1 (4)               |
+---------------------------------------------------------------+---------------------+
| first logic segment: request, grant flop, enable flop, 2 sync | 4 (8)               |
+---------------------------------------------------------------+---------------------+
| logic segments 2 to 4, 3 cycles each                          | 9 (17)              |
+---------------------------------------------------------------+---------------------+
| clocks open (requested at the first RAM step), in parallel    | 7 (24)              |
| with the two RAM segments (4 + 3 = 7, ending at 24)           |                     |
+---------------------------------------------------------------+---------------------+
| reset release requested, released in the target clock,        | 6 (30)              |
| acknowledged back                                             |                     |
+---------------------------------------------------------------+---------------------+
| isolation off, ``CLKD_RUN``, acknowledge to the policy unit   | 1 (31)              |
+---------------------------------------------------------------+---------------------+
| policy ``devch_req`` flop, device QREQn flop                  | 2 (33)              |
+---------------------------------------------------------------+---------------------+

About 33 cycles against 40. The clock controller's OPEN answer and the reset controller's release
are theirs (:doc:`uarch_clk`, :doc:`uarch_rst`). A designer's scratch simulation of the Phone top
level (not a test of the suite; wake pin raised half a cycle before an aon_clk edge, every model
answering at once, delays zero) saw QREQn high on all four Q-Channel devices after the 34th edge,
against 51 to 52 before the overlaps. The wake latency test (``top_wakelat_phone``, ``make test``)
measures 34 cycles, the worst of its runs (every phase of the wake edge against the reference
clock, with and without step delays). Each unit's section gives its own cycle count.
