Reset controller: microarchitecture
===================================

Behaviour at the ports: :doc:`units_clock_reset`. One module, ``arp_rst_ctrl``
(``rtl/rst/arp_rst_ctrl.sv``), in aon_clk, with one ``arp_rst_sync`` per reset domain in that
domain's target clock (the ungated divider output of clock ``RST_CLK[r]``).

Structure
---------

- Pin synchronizers: ``warm_rst_ni`` and ``wdog_rst_ni`` through one ``arp_sync2`` (reset value
  high: inactive).
- System reset: causes of a cycle = warm pin low, watchdog pin low, ``sys_rst_req_i`` (single
  cycle pulse), ``thermal_trip_i`` (level). The system reset is active in every cycle with a cause
  and for MIN_HOLD - 1 cycles after the last one (a flop ``sys`` and a hold counter restarted by
  every cause), so every reset domain is asserted for at least MIN_HOLD aon_clk cycles.
  MIN_HOLD = 32 (160 ns at 200 MHz): more than three periods of a target clock of 20 MHz, so that
  a target domain sees clock edges while in reset, and far above the minimum pulse width of an
  asynchronous clear.
- Reset reason register: reset by power-on only (``aon_rst_ni``) to the ``por`` bit. The first
  cause of a new system reset replaces its value with the causes of that cycle; further causes
  during the same system reset are added. The PMU's own registers are not reset by a system
  reset.
- Per reset domain r: ``held[r]`` = system reset active (including the cycle of a cause) OR
  ``cfg_i[r].sw_assert`` OR ``pd_rst_req_i[RST_PD[r]]``. An aon flop ``assert_q[r]`` (reset:
  asserted) drives the asynchronous clear of the release synchronizer:
  ``arst_n[r] = NOT assert_q[r] AND por_ni``, so ``rst_no[r]`` falls without a target clock edge
  and ``por_ni`` clears it directly. The AND cannot glitch high: ``por_ni`` low also resets
  ``assert_q`` through ``aon_rst_ni``, and ``assert_q`` changes only at a flop edge.
- Release rule: ``assert_q[r]`` falls when r is not held and every reset domain of a lower stage
  that is not held is released and acknowledged; once released it stays released until it is
  held again (a lower stage that is reset later does not re-assert r). Per stage s (8 stages):
  ``stage_done[s]`` = every reset domain of stage s is held or released and acknowledged;
  ``lower_ok[s]`` = the AND of ``stage_done`` over the stages below s. Computed in the same cycle
  from the current ``held`` and acknowledges (about 15 gate levels over 32 reset domains), so a
  stage never sees a lower stage as done from a previous cycle's ``held``.
- Acknowledge: ``rel_ack`` of each ``arp_rst_sync`` (its ``rst_no`` through two aon_clk flops,
  cleared asynchronously with the clear). Released and acknowledged = ``assert_q`` low and
  ``rel_ack`` high; ``released_o`` is that, registered.
- ``pd_rst_ack_o[d]`` (a flop, reset high as every domain resets with its reset requested): rises
  when the request is high and every reset domain of d has ``assert_q`` high and ``rel_ack`` low;
  falls when the request is low and every reset domain of d is released and acknowledged. With no
  reset domain in d both conditions are true, so the acknowledge follows the request in the next
  cycle.

State of the system reset
-------------------------

======  ==========================  =======================================================
State   Condition                   Effect
======  ==========================  =======================================================
IDLE    ``sys`` low, no cause       reset domains follow their own holds
ACTIVE  a cause this cycle, or      every reset domain held; reason replaced at entry (a
        ``sys`` high and the hold   cause while ``sys`` is low), causes added while active;
        counter not zero            the hold counter restarts at MIN_HOLD - 1 on a cause
======  ==========================  =======================================================

ACTIVE -> IDLE when the hold counter is zero and there is no cause; the reset domains then
release by the release rule, stage after stage.

Crossings
---------

==================================  ======================  ======================================
Signal                              From -> to              Cell
==================================  ======================  ======================================
``warm_rst_ni``, ``wdog_rst_ni``    pin -> aon              ``arp_sync2``
reset domain assertion              aon -> target clock     ``arp_rst_sync`` asynchronous clear
                                                            (``assert_q`` AND ``por_ni``)
reset domain release                aon -> target clock     ``arp_rst_sync`` (2 stages)
release acknowledge                 target clock -> aon     ``arp_rst_sync`` acknowledge output
==================================  ======================  ======================================

Latency (aon_clk cycles)
------------------------

- Assertion: ``assert_q`` rises at the edge after ``held`` (pins: after their 2 to 3 cycle
  synchronizer), ``rst_no`` falls at once with it; ``pd_rst_ack_o`` rises one edge later (seen 3
  cycles from the request to the acknowledge in the smoke bench).
- Release of one stage: ``assert_q`` falls at the edge after the rule is met (1), ``rst_no``
  rises 2 target clock edges later, the acknowledge 2 to 3 aon_clk edges after that; the next
  stage follows at the next edge. ``pd_rst_ack_o`` falls one edge after the last acknowledge.
  Seen in the smoke bench: 10 cycles for a power domain with stage 0 on a 625 MHz and stage 1 on a
  150 MHz target clock; 9 to 12 for a single stage on a 50 MHz target clock.
- System reset: MIN_HOLD cycles after the last cause, then the staged release (seen: 55 cycles
  from a warm pin release to every reset domain released, three stages).

Errors
------

None of its own. A target clock that does not run keeps its reset domain unreleased and its
acknowledge low, so the power domain's ``pd_rst_ack_o`` does not fall and the sequencer's
acknowledge timeout reports a FAULT; higher stages wait for it unless it is held. A reset domain
held by software keeps its power domain's acknowledge high (the release never completes while it
is held).

Assertions
----------

Per power domain: the acknowledge rises only with the request high and falls only with it low;
the request is not withdrawn before the acknowledge follows it. Per reset domain: a held domain
is asserted from the next edge; a release happens only when the release rule is met. The
``por`` bit of the reason never returns once cleared. Known-value checks on the flops that drive
outputs.

What was run
------------

Verilator ``--lint-only -Wall``, slang and Yosys elaboration (``read_slang -D SYNTHESIS``,
``hierarchy``, ``proc``, ``check -assert``) with the Phone (24 power domains, 32 reset domains)
and Bring-up (3, 4) parameters and topology tables; Verible format check. A designer's smoke
simulation (power-on, staged release of two power domains, software reset of a stage-0 domain
with a released stage-1 domain left alone, warm pin, software system reset followed by a
watchdog pulse, power domain assert and release). It is not a test of the specification.
