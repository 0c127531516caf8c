DVFS controller: microarchitecture
==================================

Behaviour at the ports, the registers and the frequency-change measurement:
:doc:`units_pll_dvfs_thermal`; the regulator pins: :doc:`integration`. Everything runs in aon_clk
and is reset by the block's power-on reset only.

Modules (``rtl/dvfs/``):

==================  ===========================================================================
Module              Function
==================  ===========================================================================
``arp_dvfs``        one DVFS domain: requested index, effective target, step state machine,
                    regulator, relock and divider handshakes, status, events, emergency done;
                    ``arp_sync2`` on ``vreg_ack_i``
``arp_dvfs_regs``   register file of the DVFS range (every domain) behind ``arp_sub_req_t`` /
                    ``arp_sub_rsp_t``; holds the operating-point tables
==================  ===========================================================================

Parameters: ``arp_dvfs`` ``NUM_OPP`` (2 to 16; Phone 16, Bring-up 4); ``arp_dvfs_regs``
``NUM_DVFS`` (1 to 4) and ``NUM_OPP``; each checked at elaboration.

Ports
-----

``arp_dvfs`` (one per DVFS domain k):

===================  ===  =======================  ============================================
Port                 Dir  Type                     Connection
===================  ===  =======================  ============================================
``opp_i``            in   ``arp_opp_t [NUM_OPP]``  ``arp_dvfs_regs.opp_o[k]`` (OPP_i) with the
                                                   voltage code ``arp_avs.vcode_eff_o`` of k
``timing_i``         in   ``arp_dvfs_timing_t``    ``arp_dvfs_regs.timing_o[k]`` (DVFS_TIMING)
``req_valid_i``      in   1                        ``arp_dvfs_gov.req_valid_o`` of k: DVFS_REQ
                                                   or the governor's request
``req_opp_i``        in   ``OPP_W``                ``arp_dvfs_gov.req_opp_o`` of k
``fault_clr_i``      in   1                        ``arp_dvfs_regs.fault_clr_o[k]``: DVFS_CMD[0]
``sts_o``            out  ``arp_dvfs_sts_t``       ``arp_dvfs_regs.sts_i[k]`` (DVFS_STATUS)
``evt_o``            out  ``arp_dvfs_evt_t``       ``arp_dvfs_regs.evt_i[k]``: one-cycle pulses
``avs_req_i``        in   1                        ``arp_avs.avs_req_o`` of k
``avs_ack_o``        out  1 (flop)                 ``arp_avs.avs_ack_i`` of k
``settled_o``        out  1                        ``arp_avs.settled_i`` of k: IDLE at the target,
                                                   no emergency
``cap_i``            in   ``OPP_W``                ``arp_energy`` cap of k: the lower of
                                                     the thermal and throttle caps
``emerg_i``          in   1                        ``arp_thermal`` emergency
``emg_done_o``       out  1 (flop)                 ``arp_thermal`` emergency done of k
``pll_req_o``        out  ``arp_pll_cfg_req_t``    ``arp_pll_mgr.cfg_req_i[DVFS_PLL[k]]``
``pll_rsp_i``        in   ``arp_pll_cfg_rsp_t``    ``arp_pll_mgr.cfg_rsp_o[DVFS_PLL[k]]``
``pll_cfg_cur_i``    in   ``PLL_CFG_W``            ``arp_pll_mgr.cfg_cur_o[DVFS_PLL[k]]``
``div_req_o``        out  1 (flop)                 ``arp_clk_ctrl.dvfs_div_req_i[k]``
``div_m1_o``         out  ``DIV_W`` (flop)         ``arp_clk_ctrl.dvfs_div_m1_i[k]``
``div_ack_i``        in   1                        ``arp_clk_ctrl.dvfs_div_ack_o[k]``
``vreg_req_o``       out  1 (flop)                 pin
``vreg_code_o``      out  ``VCODE_W`` (flop)       pin
``vreg_ack_i``       in   1                        pin, asynchronous
===================  ===  =======================  ============================================

``arp_dvfs_regs``: ``sub_req_i`` / ``sub_rsp_o`` to the register block (``evt[0]`` sets IRQ_DVFS,
``evt[3:1]`` are zero) and, per domain, the mirror of the first seven rows above (the table and
the request before the AVS unit and the governor) and ``opp_wr_o[k]``, a flop: an OPP_i of k was
written in the cycle before (the AVS unit reloads its effective codes).

State
-----

Requested index ``req_q`` (reset 0; a DVFS_REQ index at or above NUM_OPP is refused in apb_clk and
ignored here), ``volt_q`` (``volt_opp``), ``freq_q`` (``freq_opp``), the state (``arp_dvfs_st_e``)
and the regulator phase (SET, HI, LO) inside VREG, the step's target point, the frequency step's
plan (relock needed, divider first, divider done), the re-apply flag, the AVS step flag and the
AVS acknowledge flop, the flops of every output
(``vreg_req_o``, ``vreg_code_o``, ``div_req_o``, ``div_m1_o``, the relock request and setting),
a flag "a code has been acknowledged since reset", a 16-bit phase counter (1 in the first cycle of
a phase, saturating), the "a step was made" flag of the done event, the event flops and the
emergency-done flop.

The effective target ``T = emerg ? 0 : min(req, cap)`` is combinational from flops (``cap`` and
``emerg`` are flops of the thermal manager). Table entries are read through AND-OR muxes of the
16 entries at T, at ``volt_opp``, at ``freq_opp`` and at the step's target.

Step state machine
------------------

==========  ============================================  =========================================
State       Does                                          Leaves when (at the next edge)
==========  ============================================  =========================================
IDLE        compares the voltage and frequency points     differ: voltage up if the code of T is
            with ``(T, T)``                               above the code at the pins (``vreg_code_o``
                                                          once acknowledged, else the code of
                                                          ``volt_opp``); else
                                                          frequency if ``freq_opp != T``; else
                                                          voltage down. A voltage step goes to
                                                          VREG, or is taken at once when the code
                                                          of T is the code at the pins
VREG        SET: ``vreg_code_o`` loaded (at the step      SET: request high (HI). HI: acknowledge
            start); HI: ``vreg_req_o`` high; LO:          seen: request low (LO). LO: acknowledge
            request low                                   seen low: SETTLE. ``timeout`` (non-zero)
                                                          cycles in HI or LO: FAULT
SETTLE      counts ``settle`` cycles (at least one)       then ``volt_opp`` = the step's point;
                                                          IDLE, or the re-apply's frequency step
PLL         relock request high with the setting, once    acknowledge: request low; ok low: FAULT;
            the previous acknowledge has fallen           else the divider (DIV) if not done yet,
                                                          else the step ends
DIV         divider request high with the ratio, once     acknowledge: request low; the relock
            the previous acknowledge has fallen           (PLL) if it comes second, else the step
                                                          ends: ``freq_opp`` = the step's point
FAULT       requests and code hold                        fault clear: regulator request low,
                                                          RECOVER
RECOVER     regulator request low                         at least 4 cycles and the acknowledge
                                                          seen low: re-apply (VREG to
                                                          ``vcode[freq_opp]``, then the frequency
                                                          step to ``freq_opp``); ``timeout``
                                                          cycles with the acknowledge high: FAULT
==========  ============================================  =========================================

A frequency step to point F (from ``cur = freq_opp``) reads ``pll_cfg[F]``, ``div_m1[F]`` and
``div_m1[cur]`` when it starts: relock when ``pll_cfg[F]`` differs from ``pll_cfg_cur_i``; with a
relock and ``div_m1[F] > div_m1[cur]`` the divider goes first. The divider command is sent in
every frequency step. Only one of the three requests is high at any time, and each request rises
only with its acknowledge low, so a step that follows another at once waits one cycle for the
previous acknowledge to fall.

Latency. A step starts at the edge after the cycle in which IDLE sees a difference. The step that
completes on an acknowledge (divider, relock, regulator low phase) ends at the edge after the
cycle in which the acknowledge (for the regulator: its synchronized image) is seen; the registers,
the step field and the done event show it from that edge. The points and busy of ``sts_o`` look
one edge ahead at a step's end only: the frequency point is the step's point in the cycle the
frequency step ends (``go_fend``), the voltage point in that cycle when the code is unchanged and
in the last SETTLE cycle, and busy is low in that cycle if both are then at T. So, for the
frequency-change measurement, the status shows the new point in the cycle the clock controller's
acknowledge flop is high, with no cycle of its own; the clock controller's hook takes the rest.
A voltage point taken at once in IDLE (no handshake) is not looked ahead and shows one edge
later. The look-ahead is a short path: the acknowledges, the state and step flops, one compare of
the step's point with T and the 16-entry code mux at the step's point, into the status mux. Regulator step: request high one cycle after the code, then the
regulator's time, 2 to 3 cycles of synchronizer each way, and ``settle`` cycles.

Readings of the specification
-----------------------------

- Voltage step to an unchanged code (the specification's rule): a voltage step, up or down,
  whose target code equals the code last acknowledged at the pins takes ``volt_opp = T`` with no
  regulator handshake: in IDLE in one cycle, and at the end of a frequency step to T in the same
  edge as ``freq_opp`` (so a change at fixed voltage ends with the divider's acknowledge). After
  reset, and after a regulator timeout, no code counts as acknowledged until a handshake
  completes; the re-apply after a fault clear always makes the handshake.
- ``busy`` = not FAULT and (a step in flight that does not end in this cycle, or the points
  shown differ from ``(T, T)``), so software never sees busy low before a step it caused has
  started. ``capped`` = ``T < req``. In the cycle a step ends the status may show busy low and the
  new points while the step field still shows DIV, PLL or SETTLE (the step field is the state
  flop).
- Voltage before frequency is decided against the code at the pins: after software rewrites the
  code of the point in use, a step up whose code is above the acknowledged one starts with the
  regulator handshake, even if the table says the voltage point already has a higher code.
- The step field shows RECOVER only while the regulator request is released, then VREG, SETTLE,
  PLL and DIV of the re-apply. A fault clear outside FAULT is ignored.
- After a fault clear the release waits at least 4 cycles (synchronizer latency plus one), then
  for the synchronized acknowledge to be low, so an acknowledge that rose at the pin just before
  the release is seen and waited for before the code changes. An acknowledge that rises after the
  release (against the pin protocol) is not guarded against.
- A relock that ends in ERROR leaves ``freq_opp`` unchanged; if the divider went first, the ratio in
  use is already the target's. The re-apply after a clear sends the divider of ``freq_opp`` and asks
  the PLL manager again; while the PLL stays in ERROR that request answers ok low and the domain
  returns to FAULT. Software recovers the PLL through PLL_CTRL first.
- ``settle`` = 0 gives one settle cycle.
- AVS step: in IDLE with the points at ``(T, T)`` and an AVS request pending (``avs_req_i`` high,
  the acknowledge flop low), the controller acknowledges at once when the emergency is high or a
  code has been acknowledged and equals the effective code of T; otherwise it starts a voltage
  step to T (``go_volt``) with the AVS flag set, so that the end of SETTLE raises the acknowledge
  flop and clears the flag. The step does not raise ``step_start``: no ``done`` event follows.
  In FAULT a pending request is acknowledged and the flag cleared (a regulator timeout in the AVS
  step clears it at the edge into FAULT). A due DVFS step always goes before the AVS request.
  DVFS_STATUS [23] is the flag.
- ``emg_done_o`` is a flop: ``emerg`` and (next state FAULT, or next state IDLE at points 0 and 0),
  so it rises in the edge the domain reaches point 0 and falls one cycle after ``emerg`` falls or
  the domain leaves that condition.

Register file (``arp_dvfs_regs``)
---------------------------------

Per domain: DVFS_TIMING (byte enables honoured, reset ``0x01000010``), DVFS_EVT ([0] done, [1]
fault; write one to clear per byte lane, set over clear), OPP_i for i < NUM_OPP (bits 19:0 stored,
byte enables honoured, reset voltage code ``0x40 + 8 i``, PLL setting 0, ratio minus one
``NUM_OPP - 1 - i``), DVFS_STATUS (``sts_i`` as read), DVFS_REQ and DVFS_CMD (registered one-cycle
pulses, read zero). ``sub_rsp_o.evt[0]`` is a flop: any event of any domain in the cycle before.
Read data: per domain a select by offset, then the domain, into one register loaded on ``rd``.
The tables are 4 x 16 x 20 = 1280 flops at Phone (below the RAM wrapper's threshold).

Timing
------

The longest path of ``arp_dvfs`` is IDLE's decision: the 4-bit min of the target, the 16-entry
muxes of 20 bits at T and at ``volt_opp``, an 8-bit compare and the next-state logic into the step
registers, about 20 gate levels. The register file's read path is an 84-word mux into one
register at Phone. Synthesis (see the synthesis section): ``arp_dvfs`` alone at 16 operating
points, slow corner, worst setup slack +2458.8 ps of the 5000 ps aon_clk period,
``arp_dvfs_regs`` +3506.4 ps; the whole Phone design, wired, has no negative aon_clk slack.

Assertions
----------

One request at a time (regulator, divider, relock), each only in its own states. A frequency
step starts only to a point whose code is at or below the code acknowledged at the pins (when one
is). The status points equal the registers' values one edge later (the voltage point taken at once
in IDLE excepted). Regulator pins:
the code changes only with the request and the synchronized acknowledge low in the cycle before,
and is stable while either is high; the request rises only with the acknowledge low and falls
only after it was seen, or on a fault clear. Divider hook and relock request: data stable while
the request is high; the request rises only with the acknowledge low and falls only after it.
Requested index in range; the points stay inside the table; state encoding valid; known values on
every output. AVS request: the acknowledge rises only with the request high and falls only after
it fell, the request is held until acknowledged, the AVS flag only in VREG or SETTLE at the points
in use (see :doc:`uarch_avs`). Register file: no read and write in one cycle, writes only to writable registers,
reads only of mapped registers, DVFS_REQ index in range, known outputs.

What was run
------------

Verilator ``--lint-only -Wall`` (with ``lint/verilator.vlt``) of ``arp_dvfs`` at NUM_OPP 4 and 16
and of ``arp_dvfs_regs`` at (1, 4) and (4, 16); slang; Yosys ``read_slang -D SYNTHESIS``,
``hierarchy``, ``proc``, ``flatten``, no latch, ``check -assert`` at both sizes; Verible format
check. A designer's smoke simulation outside the repository (one domain of 4 points with the PLL
manager, a lock model, a divider-hook model that answers after 6 cycles and a regulator model
that answers after 10 cycles or never): up and down steps in voltage-frequency order, a change
between two points of the same code (done one cycle after the hook's acknowledge), relocks up
(relock, then divider) and down (divider, then relock), coalescing of three requests, a cap, a
regulator timeout to FAULT and the clear with the re-apply, and an emergency to point 0 with
``emg_done_o``; and a register-file smoke run (reset values, byte enables, set over clear, read
latency). A second designer's bench, also outside the repository, ran one domain of 16 points with
the PLL manager and the clock controller with two clock generators of the repository: every ordered
pair of ratios 1 to 16 at one voltage code and one PLL setting, at 11 phases of the 625 MHz PLL
clock against aon_clk, from the divider request's rise to the status showing the target: 11 to
16 cycles, worst 16 (ratio 16 to 8); the clock's first full period at the new ratio always ended
earlier. The same bench with random requests, caps, lock losses (with and without the PLL clock
stopping), regulator delays and missing acknowledges, fault clears and software PLL writes ran 24
seeds of 400 actions with no assertion failure, ending idle at the requested point, with a check
that no frequency point is taken above the code acknowledged at the pins. These are not tests of
the specification; the unit's tests are written separately from the specification.
