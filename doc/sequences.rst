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

Going up to ON (from OFF, MEM_RET or FULL_RET):

1. The switch steps of the table, with their delays; reset stays asserted, isolation stays on.
2. Clocks on: request ``CLKD_OPEN`` (gates open, each clock's QREQn still low), wait for it.
3. FULL_RET only: retention restore, ``ret_restore_o`` high for the ``STEP_RESTORE`` delay (at
   least one cycle), before reset release.
4. Reset release (``rst_req`` low): the reset controller releases the domain's reset domains in
   release-stage order, each synchronized in its target clock and acknowledged back; wait for
   ``rst_ack`` low.
5. Clock Q-Channels exit (request ``CLKD_RUN``: QREQn high, wait for QACCEPTn high) and, in
   parallel, the ``STEP_ISO`` delay followed by isolation off. The devices stay quiesced by their
   own channels meanwhile.
6. When both are done, acknowledge the policy unit, which then exits the devices (QREQn high,
   P-Channel PSTATE ON).

Between the lower modes (MEM_RET -> OFF, FULL_RET -> MEM_RET, FULL_RET -> OFF) clocks stay stopped,
isolation stays on and reset stays asserted: only the switch steps run.

While a domain is OFF, MEM_RET or FULL_RET: clocks ``CLKD_STOP``, isolation on, reset asserted,
device Q-Channels QREQn low, P-Channel PSTATE at the mode the devices accepted.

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
- the domain takes no request until software writes ``PD_FAULT_CLR``; the sequencer then drives
  the domain to OFF without grants: isolation on, reset asserted, clocks ``CLKD_STOP`` requested
  (not waited for), every segment enable low, all four controls high, save and restore low; the
  fault clears and the mode reads OFF once every segment acknowledge is low (a further timeout
  re-enters FAULT).

The acknowledge timeout is ``ACK_TIMEOUT`` aon_clk cycles, counted from the start of each wait;
zero disables it.

Wake latency budget
-------------------

The wake target (Phone: from a wake pin's edge to QREQn high on every Q-Channel device of an OFF
domain in dynamic mode, parents ON, no inrush contention, models answering at once, minus the
programmed step delays: at most 40 aon_clk cycles) is met only if every stage is short: wake
synchronizer and mask (3), policy decision and sequencer start (2), six segments of at most four
cycles each (24), clocks open, reset release, clock Q-Channel exit in parallel with isolation off,
and the device exit. Each unit's section gives its own cycle count.
