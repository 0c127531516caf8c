Test plan
=========

This section lists what the top-level verification environment checks, how each performance
target is measured, which test covers which feature, and what is not covered yet. Unit test
benches of the hardest units have test plans of their own. The secure and non-secure register
split is tested as :doc:`testplan_security` describes.

Environment
-----------

Plain SystemVerilog classes, virtual interfaces and clocking blocks (no UVM library). The test
bench top ``tb_arp_pmu`` instantiates ``arp_pmu_phone`` (``+define+ARP_CFG_PHONE``) or
``arp_pmu_bringup`` (default), with aon_clk 200 MHz, apb_clk 400 MHz, a 250 MHz reference clock
and PLL clocks of 625, 500, 400 and 312.5 MHz. A test is chosen by ``+TEST=<name>``.

=============================  =====================================================================
Part                           Function
=============================  =====================================================================
APB4 agent                     Driver and monitor in one: back-to-back transfers (next setup phase
                               in the cycle the previous access completes) or idle gaps, reads and
                               writes, PSLVERR checked against the model, wait states counted per
                               access kind.
P-Channel / Q-Channel models   One of each per device slot; the Q-Channel model also serves every
                               bridge and every clock Q-Channel. Random or forced accept and deny,
                               random latency (zero included), fixed or random activity. LPI
                               compliant: they answer only a pending request and never show QDENY
                               with QACCEPTn low; P-Channel denies only entries below ON.
Switch segment model           Per segment: acknowledge a programmable or random charge time after
                               the enable rises, a discharge time after it falls; can withhold.
PLL, regulator, sensor models  Behind the interfaces of the integration section; idle while those
                               units are not built. Their design-side outputs are checked to stay at
                               reset values in every cycle.
Pin monitor                    Samples every always-on pin once per aon_clk cycle (falling edge) and
                               builds one transition record per domain transition: modes left and
                               reached, control tuples of every step, cycle of each ordering event,
                               device entry, deny and back-out order.
Register model                 Every register of the register section and of the PLL, DVFS and
                               thermal ranges, with the device channel timeout registers: names
                               (``arp_tb_reg_pkg``), access classes, reset values, read-back masks.
                               A range the specification reserves until its unit is built decodes
                               as unmapped until its flag is set.
Reference model                Request queues, own and effective targets, dependency table with its
                               cycle check, results, event registers, expected settled state and
                               status registers, command arrival bounds. Written from the
                               specification; it never reads the design. It predicts from its own
                               state: see "Reference model" below.
Scoreboard                     Ordering invariants every cycle, record checks at every transition,
                               model consistency, register reads against the model.
Assertions                     APB4 (requester and completer), LPI P-Channel and Q-Channel on every
                               device slot, bridge and clock Q-Channel (both sides), switch segment
                               enable rule, every control output known out of reset.
Clock monitors                 One per gated clock: no high or low phase shorter than the shortest
                               phase of the clock's old and new configuration.
Coverage                       Covergroups (mode pairs per domain, deny position per distributor
                               mode, dependency row shapes, inrush contention level, corner cases)
                               written by every test to its own coverage data file, and the same
                               points counted and printed (``COVERAGE`` lines). ``make test`` merges
                               the files of the passing tests per configuration and checks them
                               (below).
Watchdog                       Every test fails after a fixed number of aon_clk cycles; every
                               transition record fails after 20,000 cycles open; every APB access
                               fails after 20,000 apb_clk cycles without PREADY.
=============================  =====================================================================

Checks at the pins
------------------

Every aon_clk cycle, for every domain (the order of the specification's Power sequences section):

- A switch step (a change of ``lgcpwrn``, ``lgcretn``, ``rampwrn``, ``ramretn`` or of a segment
  enable) only with isolation on, every reset domain of the domain asserted, every clock stopped
  (QREQn and QACCEPTn low), every device slot quiescent, save and restore low.
- Retention save only with isolation on, clocks stopped, the domain powered and reset not yet
  asserted; restore only with isolation on, powered, clocks open (toggling) and reset held.
- A reset domain is asserted only after isolation on, clock stop, the end of the save strobe and
  device quiescence; released only when powered, with isolation on, clocks open and restore over.
  A reset domain held by its software reset (RST_CFG [8]) is outside these two rules from the
  assertion's register write until its release reaches the pin: the release edge must come after
  the release write has executed, within the release latency (the reference model's bound, as
  for RST_STATUS below, without the acknowledge), and with the domain powered ON; a domain ON
  and settled at the pins whose reset domain has not released by then fails. After the edge, or
  after the latency with the reset domain still held by its sequencer or a system reset, the
  rules apply again.
- Isolation rises only after the clocks stopped and the devices are quiescent; falls only when
  powered, with every reset released and the clocks running.
- A device exit (QREQn rising, or PREQ rising with PSTATE ON) only with isolation off, the gates
  open (every clock of the domain without idle auto-gating toggling) and resets released; the
  clock Q-Channels may still be exiting (they exit in parallel).
- A clock stop request (a clock without idle auto-gating) only when every device slot and every
  bridge of the domain is quiescent. No edge on ``gclk_o`` of a domain's clock while the domain
  must have its clocks stopped: going down from isolation on until the transition ends, and
  whenever the logic is not powered (lgcpwrn 0, lgcretn 1, every logic segment on); going up the
  clocks may open while the RAM steps run.
  QREQn of a clock rises only while the clock toggles, or with its first edge through the just
  opened gate at most one period of the clock (the period of its run window) plus one aon_clk
  cycle after the rise, the clock counting as running meanwhile; a clock in RUN toggles. (The
  gate enable is a flop on the divider output, so the first edge follows it by one period; a
  fault planted in a scratch copy, the gate kept closed after its disarm, failed
  ``energy_count_bringup`` and ``top_clkgate_bringup`` on this wait.)
- Segments turn on in index order, one per cycle at most, each after the previous one's
  acknowledge; ``pwrn`` follows the first enable; a chain turns off in one cycle.
- Inrush: the weights of the segments charging at the pins (enable high, acknowledge low) never
  exceed the budget (a necessary condition of the arbiter's invariant).
- A bridge runs (QACCEPTn high) only while every domain it joins is fully ON: so it is quiesced
  before either domain leaves ON.
- Dependency rule: a domain that is ON, or in a transition that uses ON, has every parent settled
  ON; except a parent newly added to an ON child (held until that parent is ON) and a child
  whose row write is in flight.

At the end of every transition: the control tuples equal the step table of the Power sequences
section (typed in by the test bench, pairs through ON included), one save strobe exactly for a
transition to FULL_RET, one restore strobe exactly for FULL_RET to ON; in expander mode every
present slot is requested in one cycle (a P-Channel request counts from the cycle PSTATE is set),
in sequencer mode one slot at a time in chain order and exits in reverse order. A denied
transition switched nothing, backed out every accepted slot (in reverse order in sequencer mode)
and stopped the sequencer walk at the denying slot. The model checks that the transition follows
from the queue head, the own target or a dependency raise, and advances.

Settled state: each test waits until every domain reaches the model's expected mode, then reads
PD_STATUS of every domain, PD_DONE, PD_DENY, PD_FAULT, IRQ_RAW and RST_STATUS and compares them
with the model.

Reference model
---------------

The model is one class per concern (``dv/env/arp_ref_*.svh``), held together by
``arp_ref_model``, which decodes every register access and passes it to the part it concerns:
command arrival windows and the register port check (``arp_ref_cmd_arrival``), the dependency
table and its history (``arp_ref_dep_table``), step delays and completion lag
(``arp_ref_step_timing``), the allowed states of every domain and its requests
(``arp_ref_dom_states``), bounds on dependency raises (``arp_ref_dep_raise``), closed records
against the states (``arp_ref_transitions``), the expected settled state (``arp_ref_settle``),
the event and interrupt registers (``arp_ref_events``), register reads (``arp_ref_reads``), the
dynamic-mode own target (``arp_ref_dyn_target``), the device channel timeout registers
(``arp_ref_devch_to``), IRQ_RAW bits 6 to 11 (``arp_ref_unit_irq``), the fault clear
outcomes (``arp_ref_fclr``), with the wake events
(``arp_wake_model``) and a generic W1C event-bit predictor (``arp_ref_evt_bits``).

The model keeps, per domain, the set of states (settled mode, queued requests, software target,
last result, event bits) that the specification allows after what has been observed. It uses
only the specification's timing bounds:

- a posted command reaches the aon_clk side between 2 and 8 aon_clk cycles after its APB
  completion (the register block's 4, at most 5, aon_clk edges, with the monitor's sampling
  offset), after every earlier command, one per cycle; a PD_REQ to a queue that holds
  QDEPTH requests waits until that queue pops, and every command written before a read or checked
  write has arrived when that read completes; PD_STATUS busy is compared low while no
  transition can be in flight (no record open at the pins, no request queued in any state: a
  read right behind a PD_REQ executes after the push and may see the transition started), high
  while the domain's record at the pins opened before the read's earliest execute cycle and is
  still open when the read completes (the policy unit is then in ENTRY, SEQ or EXIT; not in FAULT,
  a fault clear, after the thermal trip or in a system reset), and high for a read right behind a
  fault clear of a domain in FAULT (the clear cannot end within the ordering rule's hold); in
  FAULT behind a clear (PD_FAULT_CLR: busy from the clear until it ends) high for a read that
  completes while the pins show no end possible: no device or bridge deny since the clear's
  earliest arrival, and the devices not yet quiesced, or quiesced at t_q with the clocks not
  stopped at the pins and the read completing before t_q + ACK_TIMEOUT, or the clocks stopped at
  t_s with one segment acknowledge high at the pins since and the read completing before t_s +
  ACK_TIMEOUT; low for a read whose earliest execute cycle is past the window of an abandon
  predicted certain (below), with no clear of the domain since; not compared otherwise (a second
  clear written while one is followed ends the prediction for it);
- CLK_STATUS change in flight, source and ratio in use, from the read's window: per clock the
  settings written since the last one certainly complete, each change starting once its write
  has executed (its latest arrival) and the previous change is complete, and ending within the
  clock generator's bound on running sources, in source and aon_clk cycles: a ratio applied at
  the output period boundary after the crossing loaded it (the crossing's ready, about six
  destination and five aon_clk cycles, plus its four destination edges and the old ratio's
  period plus one source cycle), a switch within six cycles of the slower source, each wait's
  synchronizer back (four cycles), SW_START (three) and seven fixed cycles of the channel and
  sequencer; a read executing after every change before it is complete must show change in flight
  low and the last written setting, a read inside a window change in flight low with the last
  written setting (the ordering rule: a read behind a CLK_CFG write shows it as its effect or
  in flight) or high with in use one of the settings of the window. The model follows neither
  the DVFS controller's ratio nor a PLL fallback nor a stopped source: a checked read of such a
  clock inside its change would be reported as a mismatch (the tests that make them poll
  CLK_STATUS unchecked: ``clkrst_stop``, ``pdt_pll_mux``);
- RST_STATUS and RST_CFG [16] after a software release (RST_CFG [8] written 0) may stay low until
  the release and its acknowledge are done: the write's latest arrival, the release latency of
  the reset controller (three cycles and three target clock edges at the slowest setting the
  target clock may have, with the release of a lower stage still in flight waited for) and five
  cycles of acknowledge and status; after that they are compared. These read rules were each
  shown to fail once on a copy outside the repository (a change bound of zero, in use required
  to be the oldest setting of the window with change in flight low, busy expected low from the
  pins); each test's log prints how many reads each rule compared (``READ WINDOWS``);
- a domain's transition starts in the design after its previous transition completed, which is
  not before the previous record closed at the pins, and before its first activity at the pins;
  the design completes a transition within a bounded number of cycles after its record closes:
  16 cycles for the synchronizers, acknowledges, the policy unit's completion and a bridge exit
  (the specification gives no single figure for these), plus, for a transition ending below ON,
  the delay of its last step (the step table's last step; N (P + 1) cycles for N ticks at a
  prescale P, the specification's bound; a delay or prescale written while the transition ran
  counts with the larger of its old and new values);
- a dependency raise is certain while a child has been ON since before the window, possible
  while a child may have needed ON (ON, in a transition, recently out of one that used ON, or with
  a request or software target that uses ON, or itself possibly raised); a row write changes the
  table between its issue and its APB completion, and every earlier row of the child counts
  until the write that replaced it completed.

When a record closes, every way the design could have started that transition (how many of the
queued requests had arrived, a raise or none) is applied to every state: the policy rules of the
specification (requests for the settled mode at the head complete at once, effective target =
raise ? ON : head or software target, a transition serves the head if it equals its target,
results and software target after DONE, DENIED and FAULT, a denied pair through ON ends at ON)
give the next states; those that match the record are kept, equal ones merged. A record no state
explains is an error. A register read compares the bits on which every state agrees and then
drops the states it contradicts; a read that matches no state is an error. A request for the
settled mode completes at once when it has certainly arrived; if a transition could have started
unseen before it arrived, both outcomes are kept. A settled check waits until some state of every
domain has every request arrived and served (or, held ON by a child that is ON at the pins,
waiting for a lower mode) and the pins at the mode it expects. More than 64 states in one domain
fail the test (the model could no longer follow every allowed state).

Interpretations of the specification used by the model:

- Every completed transition reports its result (PD_DONE, PD_DENY, last result), also one that
  comes from a dependency raise or from following the own target after a raise.
- The own target follows the policy section: with the queue empty it is the mode of the last
  request served, the mode the domain stayed in after a DENIED result, and OFF after FAULT; a
  transition with no request of its own leaves it unchanged.
- A pair through ON whose down half is denied by a clock device ends at ON with the request
  DENIED and the own target ON. A clock deny counts as the domain's deny while a clock without
  idle auto-gating has QREQn low (the domain's stop request). In a domain with a clock that has
  idle auto-gating the pins cannot always tell the stop's deny from an idle-gating one (it can
  come a cycle before the other clocks' QREQn falls): there a record from below ON to ON may be
  either outcome, and both states are kept until a later record or read decides.
- In FAULT the settled mode, target and busy fields of PD_STATUS are not compared, nor the
  released bits (RST_STATUS, RST_CFG) of the domain's reset domains: every output holds its level
  at the timeout, and a timeout of the clocks' RUN comes after the reset release.
- PD_WAKE and IRQ_RAW bit 5 follow the register section: a rising edge of a domain's masked wake
  level (wake inputs AND PD_WAKE_MASK) sets its PD_WAKE bit and IRQ_RAW bit 5, a write of one
  clears, an event in the clear's cycle wins. From the register block's microarchitecture the
  masked level is a flop 3 to 4 aon_clk edges after the pin, the wake pulse and the event bit one
  edge each after it: a pin edge first seen by the monitor in cycle t sets the bit between t + 3
  and t + 7. A mask write and a clear take effect in their command's arrival window, a read
  samples in its own; a bit is compared only when every window gives the same value (checked
  once the read has completed). Every status check (``check_status``) reads PD_WAKE.
- Dynamic mode (policy section): the model computes the own target itself. act_lvl is the
  highest of the software floor (PD_CTRL), the device activity (each present P-Channel slot's
  highest PACTIVE bit, ON for a present Q-Channel slot's QACTIVE or the QACTIVE of a bridge the
  domain touches, slot types as PD_SLOT holds them) and ON while the masked wake level is high;
  the held target and its counter follow the specification (act_lvl at or above it: take it,
  counter cleared; below it: after the idle_hyst-th consecutive cycle, 0 acting as 1, take
  act_lvl; a DENIED result or dynamic mode off: the settled mode); the own target is the higher of
  act_lvl and the held target. Timing allowance: act_lvl reflects each input at the pins 2 to 5
  monitor cycles earlier, independently per input (the specification's 2-flop synchronizer, an
  asynchronous input being seen at the second or third rising edge, then the device channel's
  activity flop or the register block's masked wake flop: 3 to 4 aon_clk edges, with the
  monitor's half-cycle sampling offset on either side); a PD_CTRL write takes effect anywhere in
  its arrival window; a DENIED result restarts the hysteresis anywhere from the record's close to
  the end of its completion lag; the design's settled mode, used when dynamic mode is off, lags
  the pins' by up to that lag. The model keeps every (held target, counter) pair these allowances
  leave possible and records, per cycle, the own targets the domain may have had. A transition
  that may have started in dynamic mode is explained by any own target of its start window (the
  previous record's close to its own first activity); pushes written while PD_CTRL has dynamic
  mode on are discarded, and the queue is flushed at the arrival of the write that turns it on
  (at the close of a transition open then, after the transition has served its request). The
  software target follows the settled mode in dynamic mode and takes the design's settled mode at
  the arrival of a write that turns it off (every mode it may have had then is kept). A domain is
  settled in dynamic mode only when its target can no longer change without a change at the pins;
  PD_STATUS's effective target is compared when the own target had one value over the read's
  window. A domain idle in ON whose own target has certainly been below ON for more than 12
  cycles (after the completion lag of its last transition), with no child that may need it ON
  and no possible raise, the emergency, the trip or FAULT holding it, fails the test: a too late
  fall is caught as well as a too early one.
- IRQ_RAW bit 12 (device channel timeout), PD_DEVCH_TO and PD_TO_SLOT: external slots are
  followed at the pins (a Q-Channel handshake from its QREQn change to the answer, a P-Channel
  one from its PSTATE change or PREQ rise to PREQ, PACCEPT and PDENY low). From the device
  channel's latency table a handshake of p cycles at the pins lasts p + 2 to p + 6 cycles in the
  design; it has certainly timed out when p + 2 reaches DEVCH_TIMEOUT, possibly when p + 6 does,
  and the bit is set within 4 cycles of its start plus the timeout (a DEVCH_TIMEOUT write counts
  with both values in its arrival window; 0 is off). A bit is compared when every allowed timing
  gives the same value (a W1C clear in its arrival window, an event in the clear's cycle
  winning). A bridge slot's handshake is internal: it waits at most for two handshakes of the
  bridge at its pins plus the combiner's latency, so its bits are predicted zero while every
  bridge handshake at the pins lasts less than (DEVCH_TIMEOUT - 16) / 2 cycles and are not
  compared from a longer one until a clear after it.
- IRQ_RAW bits 6 to 11 (PLL, DVFS, thermal warm, hot, critical, sensor fail): every event the
  PLL, DVFS and thermal reference models report (``arp_pdt_irq_src``, added by the tests of those
  units) sets its bit within 10 cycles either side of the cycle the model sees it; a W1C clear
  takes effect in its arrival window. In a test without those models the bits are not compared.
- PD_FCLR_DONE, PD_FCLR_FAIL and IRQ_RAW bits 13 (FCLR_DONE) and 14 (FCLR_FAIL) (register
  section; sequences section, FAULT): a fault clear's record closing at OFF sets the domain's
  PD_FCLR_DONE bit and bit 13 from 2 cycles before the close to the end of the completion lag
  after it. A PD_FAULT_CLR write while the domain is in FAULT is followed at the pins: its wait
  for the clocks starts once every device slot is quiesced (after the clear's device entry, or at
  once), from the first such cycle t_q after the clear's earliest arrival; the clear is abandoned
  (PD_FCLR_FAIL and bit 14, within 15 cycles after t_q plus ACK_TIMEOUT) certainly when the
  domain's clocks are not all stopped at the pins (QREQn and QACCEPTn low) by t_q + ACK_TIMEOUT +
  12, not abandoned when they stop before t_q + ACK_TIMEOUT - 4, possibly in between. Once the
  clocks are stopped at the pins (from t_q on, at t_s) the clear's switch-off waits for every
  segment acknowledge low: abandoned (the same bits, within 15 cycles after t_s plus
  ACK_TIMEOUT) certainly when one segment acknowledge stays high at the pins from t_s through
  t_s + ACK_TIMEOUT + 12, not abandoned when every acknowledge is low before t_s + ACK_TIMEOUT -
  4, possibly otherwise. A certain abandon sets the fault report (STEP_LGC_OFF with FLT_CLK at
  the clocks; the held chain's switch-off step with FLT_SW_LGC or FLT_SW_RAM, not predicted with
  both chains held); the step and code are not compared for a read that may execute while the
  abandon is possible or inside its window, nor after a possible one until the domain leaves
  FAULT. A clear whose device entry is denied never quiesces the devices and is not abandoned.
  With ACK_TIMEOUT 0 no abandon is predicted. The model learns a completion from the clear's
  record: a clear that changes nothing at the pins (a FAULT with every switch off and every
  acknowledge already low, as a switch-off acknowledge timeout whose acknowledge falls before the
  clear leaves) closes none and the model would not expect its PD_FCLR_DONE bit; no test
  provokes such a clear (``fclr_busy_to`` writes its second clear before it releases the
  acknowledge).

Register port checks (every test): a posted write that meets APB wait states while no PD_REQ
could have found its queue full fails. After such a request is taken the APB side sees room again
within the register block's figure for a push to be seen freed (write pointer synchronizer, pop,
read pointer synchronizer: 27.5 ns, 6 aon_clk cycles) after the latest possible arrival of that
request, extended by the same 6 cycles after each write that completes in that window (a write
that keeps coming may find the FIFO full again).

Performance targets (Phone, aon_clk cycles)
-------------------------------------------

========================  ===============================  =========================================
Target                    Test                             Measurement
========================  ===============================  =========================================
Wake latency 40 + delays  none yet                         Not measured: dynamic mode and wake
                                                           inputs are not exercised by the top-level
                                                           tests yet.
Clock gate 4 cycles       top_clkgate_phone,               Per clock, from QACCEPTn falling at the
                          top_clkgate_lat_phone,           pin (driven by the model at a known time)
                          ``top_clkgate_lat_ref19_phone``  to the gate closing, seen at ``gclk_o``:
                                                           the enable falls after the last rising
                                                           edge that passes and before the first
                                                           suppressed one. The test fails if an edge
                                                           passes later than 4 aon_clk cycles after
                                                           QACCEPTn fell (a gate closing later than
                                                           the target always shows such an edge);
                                                           the first suppressed edge is reported as
                                                           the upper bound. top_clkgate_phone: idle
                                                           auto-gating on and off, and the domain's
                                                           own stop, at ratio 1 on 250 MHz
                                                           (reference), 625 and 500 MHz (PLL 0, 1).
                                                           top_clkgate_lat_phone: idle auto-gating,
                                                           six stops per setting with QACCEPTn 0 to
                                                           3 cycles after QREQn, PLL 0 (625 MHz) and
                                                           the 250 MHz reference clock at ratios 1
                                                           to 16. The target holds on sources of 200
                                                           MHz and faster whatever the ratio (clock
                                                           generator gate); on a slower source the
                                                           specification states it missed and gives
                                                           a limit of 4 source cycles, which
                                                           top_clkgate_lat_ref19_phone checks on the
                                                           19.2 MHz reference clock at ratios 1 and
                                                           2 (41.7 aon_clk cycles), printing each
                                                           setting's figure. The run window of the
                                                           scoreboard's RUN check and the shortest
                                                           phase allowed cover each change; between
                                                           ratio 1 and a divided ratio they cover it
                                                           until a rising edge after CLK_STATUS
                                                           shows the change complete, one source
                                                           cycle at most: the old setting's last
                                                           phase may still run then (clock
                                                           generator, ratio-change rule);
                                                           top_clkgate_lat_ref19_bringup_s11 reads
                                                           the status there at ratio 16 to 1 and at
                                                           ratio 1 to 2. Seen on Phone before the
                                                           gate enable moved to the mux output: 4.42
                                                           to 14.74 on PLL 0 at ratios 5 to 16, 4.46
                                                           to 36.66 on the 250 MHz reference at
                                                           ratios 2 to 16, 27.0 and 58.0 on the 19.2
                                                           MHz reference at ratios 1 and 2 (all
                                                           three tests fail). After it, on Bring-up
                                                           (the same generator): at most 0.94
                                                           (PLL 0) and 2.26 (250 MHz) at every
                                                           ratio, 29.16 and 30.68 on the 19.2 MHz
                                                           reference (limit 41.67); the Phone tests
                                                           were not run on it.
Inrush within 10 %        top_inrush_phone                 Weights 4 per segment, budget 16, charge
                                                           100 cycles (logic) and 120 cycles (RAM).
                                                           Each domain alone: cycles from its PD_REQ
                                                           write completing to the end of its
                                                           transition (every device exited). Then
                                                           all 24 PD_REQ writes back to back (they
                                                           land in 24 consecutive aon_clk cycles,
                                                           the closest the register port allows),
                                                           timed from the first write. Bound =
                                                           max(sum over all segments of weight x
                                                           measured charge time / budget, longest
                                                           domain alone); fails if the last domain
                                                           ends after 1.1 x bound.
APB zero wait             top_apb_phone                    72 PD_REQ writes back to back (three per
                                                           domain, each queue has room) and 48
                                                           posted configuration writes: each must
                                                           complete with PREADY high in its first
                                                           access cycle (wait states counted by the
                                                           agent); consecutive completions exactly
                                                           two apb_clk cycles apart (no idle cycle).
                                                           In every test the model fails a posted
                                                           write that waits while every queue has
                                                           room (above); top_random_* fill queues
                                                           past their depth so that the wait states
                                                           of a full queue occur and are checked.
DVFS 16 cycles            none yet                         Not measured: the DVFS controller is not
                                                           built. The clock monitors check every
                                                           gated clock for runt pulses in every
                                                           test.
========================  ===============================  =========================================

Tests
-----

Every test runs in both configurations (``top_<test>_phone``, ``top_<test>_bringup``).

===================  ==========================================================================
Test                 What it covers
===================  ==========================================================================
reset                Power-on reset from a random state (random pins during reset, random flop
                     values): every control output known and at reset, clocks gated; a sweep
                     of every word address of every range (global, per-domain with PD_TO_SLOT,
                     per-clock, per-reset-domain, PLL, DVFS and thermal ranges, and the first
                     instance past each configured count): every register reads its reset value
                     of the register tables (DEVCH_TIMEOUT and PD_DEVCH_TO included), every
                     other address answers PSLVERR, and the number of registers met equals the
                     map's; again after a reset under traffic with random values in the
                     read/write registers of the idle units; posted writes as the first accesses
                     after a reset (no wait state, effect seen).
onoff                OFF -> ON -> OFF of every domain alone and of all together, expander and
                     sequencer mode; the full order at the pins; status registers.
apb                  Zero-wait back-to-back policy and configuration writes; decode errors
                     (unmapped addresses including the reserved PLL, DVFS and thermal ranges and
                     indices past the configured counts, writes to read-only registers, partial
                     PSTRB on PD_REQ, PD_FAULT_CLR, SYS_RST and PD_DEP, PD_REQ modes 4 to 7, a
                     wrong SYS_RST key) answer PSLVERR with no wait state and no effect.
dep                  A child's ON raises its parents first; a parent's OFF waits (queued, raised);
                     cycle and self-dependency writes refused with the table unchanged
                     (DEP_STATUS, DEP_ERR); a parent removed and a parent added while transitions
                     are in flight; diamond and four-parent rows (Phone).
deny                 A deny at each device slot and at the bridge slot, expander and sequencer mode,
                     others accepting first: DENIED, back-out order, nothing switched, PD_DENY,
                     IRQ_RAW and irq_o; the same request then succeeds.
bridge               Each bridge runs only with all its domains ON; each domain of a bridge leaves
                     and returns alone and together.
timeout              Withheld logic and RAM segment acknowledges: FAULT within the timeout,
                     isolation and outputs held, fault step and code, PD_FAULT and irq_o;
                     PD_FAULT_CLR drives the domain OFF; ON works again.
inrush               The inrush target (above).
clkgate              The clock-gate target (above), auto-gating on and off.
clkgate_lat          The clock-gate target over the divided settings (above).
corner               A parent OFF and a child ON request in consecutive aon_clk cycles, both orders;
                     a deny after the other devices accepted, both distributor modes.
random               Fixed seeds 1 to 3 (all four modes) and 4 (OFF and ON only): random requests,
                     up to one more per domain than its queue holds (a request to a full queue is
                     written only when the model shows that queue draining without further
                     writes), most of them differing from the domain's last target so that a
                     lost write shows; every other round one queue filled past its depth followed
                     by back-to-back posted writes until the register port inserts wait states
                     (the test fails if none occur); dependency rows (refused ones included),
                     distributor modes, weights, budget, delays, latency classes; random device,
                     bridge and clock accept, deny, latency and activity (idle auto-gating on a
                     quarter of the clocks); random switch latencies; a power-on reset under
                     traffic; every domain runs OFF and ON at least once; status after every
                     round.
pairs                Every domain makes each of the twelve mode pairs once, all domains at
                     once, expander mode then sequencer mode; status after every group.
presetn              APB-only reset (presetn_i, held 3 to 6 apb_clk cycles) at a random point:
                     40 rounds of random register traffic, each ending in a read or a burst of
                     posted writes cut by the reset. Reads issued 0 to 3 apb_clk cycles after the
                     release (``top_presetn_gap4_*``: 4 to 7) must return their own register's
                     value (not a cut read's late response); writes completed on APB take effect;
                     a cut write leaves its old or new value; every register as the model holds
                     it; no domain moves; a domain then goes ON and OFF.
order_unit           Reads right behind commands of the unit ranges ("Reads behind commands"
                     below).
order_pd             Reads right behind commands of the register block's own registers, a
                     clock's configuration and the system state range (below).
pll_retry            The driver's PLL enable retried after a lock error (below).
===================  ==========================================================================

Reads behind commands
---------------------

The register section's ordering rule ("Access classes", "Read behind a command"): a read executes
no earlier than the fifth aon_clk cycle after the execute cycle of the command before it, and
every status shows every command executed five or more cycles before the read, as its effect, or
as pending or busy. Each case writes a command and reads its status right behind it: two APB
transfers back to back, the read's setup phase in the cycle in which the command's transfer
completes (the APB agent's ordinary back-to-back issue). The command order probe
(``arp_ord_probe``, bound into ``arp_regs``; it samples only the block's ports: the command
FIFO's head and pop, the response FIFO's write, the unit ranges' strobes, the policy queue pushes)
times each pair in aon_clk, and ``arp_order_pair`` checks it:

- the transfers back to back on APB;
- the read the next command taken after the command, at the FIFO head by the command's execute
  cycle (the cycle after its pop), so that nothing but the rule's hold separates the two;
- the read's execute cycle (its response's entry into the response FIFO less two cycles, the read
  latency of the register block's microarchitecture) five or more cycles after the command's,
  and no later than the rule's bound (at most four cycles added: exactly five with the read
  waiting at the head);
- for a unit range, the write strobe in the command's execute cycle and the read strobe in the
  read's; for a PD_REQ, the queue push in the command's execute cycle.

The value read is checked against the specification's statement of what the status shows, and
each case's precondition is read and checked before its command. ``order_unit`` (on the PLL, DVFS
and thermal test base with the AVS and governor models):

===================================================  ===============================================
Command (precondition)                               The read right behind it must show
===================================================  ===============================================
DVFS_DROOP enable cleared (a droop hold)             DVFS_STATUS [24] low (the hold is cleared at
                                                     once)
PLL_CTRL enable (an OFF PLL)                         PLL_STATUS request pending or a state past OFF
PLL_CMD clear (a lock loss counted)                  PLL_STATUS loss count zero
PLL_CTRL enable (the PLL in ERROR)                   PLL_STATUS pending or a state past ERROR
DVFS_REQ of another point, four times (domain idle)  DVFS_STATUS requested point the new one, busy
DVFS_CMD fault clear (a regulator timeout: FAULT)    DVFS_STATUS fault low
AVS_CTRL enable (loop OFF); disable (loop running)   AVS_STATUS past OFF; OFF (or ADJUST, which ends
                                                     its DVFS handshake first)
GOV_CTRL write (a window ended)                      GOV_STATUS valid and both run counts cleared
GOV_CMD clear (decisions counted)                    GOV_DECS zero
TH_TRIG (no emergency)                               TH_STATUS started by TH_TRIG, an emergency step
===================================================  ===============================================

``order_pd`` (on the system state test base): PD_REQ ON of an OFF domain (PD_STATUS busy, a queued
request or the target ON; also compared with the reference model); RST_CFG software assert of a
released reset domain (RST_STATUS bit low; the reference model predicts it too); PD_FAULT_CLR of a
domain in FAULT (PD_STATUS busy, "high from the clear until it ends"; the reference model predicts
busy for a read right behind a clear); CLK_CFG ratio change of a running clock outside the DVFS
domains (CLK_STATUS change in flight, or the new source and ratio), and the same with the change
written right behind another change of that clock (the case the register block's
microarchitecture names as not covered by the hold); SYS_CMD of a row that moves every domain
(SYS_STATUS ENTRY and the row as target row); SEC_VIOL_CLR after a violation (SEC_VIOL_COUNT
zero).

``pll_retry``: the driver's ``arp_pmu_pll_enable`` mirrored step by step in SystemVerilog (write
PLL_CTRL with enable and the setting; poll PLL_STATUS: the error bit returns the lock error,
LOCKED with request pending low and the setting in use returns OK, the poll bound a timeout).
The C driver itself is not run: Verilator 5.052 rejects timing controls in a DPI-exported task
("Unsupported: Timing controls inside DPI-exported tasks"), so its accessors cannot call the
bench's APB tasks. The PLL model fails the first lock attempt (PLL_TIMING: no retry) and locks on
the next; four rounds from OFF, a new setting each: the enable must return the lock error and the
retry out of ERROR, the specification's way out, must return OK. The first poll of each call is
timed as a read behind its command.

``order_pd`` reads PD_STATUS behind the fault clear without the reference model's compare: the
model applies the clear's record at the read's APB completion, and a clear as short as the test's
closes at OFF between the read's execute cycle and then.

Run on Bring-up (the design with the read hold): ``top_order_unit_bringup`` passes (14 pairs, each
read executed five cycles after its command, every value as specified), ``top_order_pd_bringup``
passes (7 pairs, five cycles each), ``top_pll_retry_bringup`` passes (4 of 4 retries return OK, 8
pairs). The Phone runs have not been completed.

Not covered by these tests: CL_CMD, EN_CMD, EB_CTRL, ST_CMD, STATS_CMD, TR_CMD and the W1C event
registers (their own tests' models check every read of those units cycle by cycle), SYS_RST, PD_DEP
(a checked write: its response carries the result), and a read behind a read.

Corner cases of the requirements
--------------------------------

========================================================  ==========================================
Corner case                                               Status
========================================================  ==========================================
a wake in the same cycle that QACCEPTn falls              not covered (dynamic mode not exercised)
a deny after other devices have accepted                  deny, corner
a parent OFF and a child ON request in the same cycle     corner (consecutive cycles: the register
                                                          port takes one command per aon_clk cycle)
a critical thermal trip in the middle of a voltage raise  not covered (thermal manager and DVFS
                                                          controller not built)
PLL lock loss during a clock mux switch                   not covered (PLL manager not built)
dependency reprogramming while transitions are in flight  dep
========================================================  ==========================================

Coverage check
--------------

Every test writes its covergroups (Verilator ``--coverage-user``) to
``build/test/cov/<build>/<test>.dat``; a failed test's file is removed, and a full run starts from
an empty folder. After the tests ``make test`` runs ``dv/cov_check.py``: it merges each
configuration's files with ``verilator_coverage --write`` and reads the merged cross bins. It
fails, naming every hole, unless on Phone and on Bring-up every domain has completed each of the
twelve mode pairs and a deny has been seen at every chain position (each device slot, and a bridge
slot) in both distributor modes; missing data fails too. ``top_pairs_*`` walks every pair on every
domain; ``top_deny_*`` denies at every position in both modes. The corner-case, dependency-shape
and inrush-level covergroups are printed but not checked.

Not covered yet
---------------

- The model learns the emergency OFF of the thermal manager from the thermal reference model
  (``emergency_off``), so only in the PLL, DVFS and thermal tests. A write of PD_SLOT changes the
  slot types the dynamic-mode activity uses at once, not in the write's arrival window.
- Where the pins cannot tell two allowed outcomes apart and no later record or read decides, the
  model accepts either; the status reads after every settled phase decide most of them.
- The check of wait states while every queue has room allows wait states for 24 aon_clk cycles
  after the latest possible arrival of a request that may have found its queue full (the
  command FIFO's depth plus its pointer synchronizer), extended while writes keep coming: a wait
  state inside that window is not failed.
- Failures of the design's own assertions end a test through the simulator's error output, not
  through the test's error count: a test can print TEST PASSED and still fail on those lines.

- Dynamic mode (activity, wake-driven transitions, idle hysteresis, software floor) and the wake
  latency target. Wake routing in software mode (WAKE_IN, PD_WAKE_MASK, PD_WAKE, the WAKE
  interrupt and irq_o) is checked by the wake test against the register section.
- In this environment's own tests: warm, watchdog and software resets, release stages, clock
  dividers and source switches. The clock and reset tests of their own test plan section cover
  them on the same environment. The DVFS divider target is not covered (no DVFS controller).
- Inrush latency-critical priority, ageing and a weight above the budget (INRUSH_CFG) are not
  checked for their order, only for the budget at the pins.
- Clock, reset and switch-off acknowledge timeouts (only switch-on timeouts are provoked).
- Slot types other than the reset values (absent slots, a P-Channel slot turned Q-Channel).
- PLL manager, DVFS controller and thermal manager: not built; only their outputs staying at reset
  are checked.
- The mode-pair cross (domain x from x to) includes the twelve-per-domain reachable pairs and the
  four unreachable same-mode bins per domain; the printed count and the coverage check exclude
  the same-mode bins.
- A record from below ON that closes at ON where the pins may not show a deny (a domain with
  idle auto-gated clocks) is sampled as a pair to ON only once the model decides that it was one;
  a denied pair through ON is never sampled as a pair, and a record left undecided at the
  domain's next record is not sampled.
