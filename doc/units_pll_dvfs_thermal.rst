PLL manager, DVFS controller and thermal manager
================================================

This section specifies the behaviour, the interfaces between units, the registers and the
measurement of the units of the always-on domain that manage frequency, voltage and temperature:
the PLL manager, the DVFS controllers with, per DVFS domain, adaptive voltage scaling and the
hardware DVFS governor, and the thermal manager. Types are in ``arp_pkg``; register addresses and reset values in ``arp_reg_pkg``. Each
unit's microarchitecture section gives its state machines and cycle counts. Every unit runs on
aon_clk and is reset by the block's power-on reset only. The pin protocols (PLL, regulator, sensor)
are in :doc:`integration`.

Interfaces between units
------------------------

All are aon_clk, four-phase level request/acknowledge (the acknowledge follows the request's level;
a request and the data it carries are held until the acknowledge follows) unless stated.

=====================  ===================  ======================================================
From -> to             Signal               Meaning
=====================  ===================  ======================================================
PLL mgr -> clk ctrl    pll_fallback_req[p]  high: every clock whose source register selects PLL p
                                            runs on the reference clock (existing hook); ack high
                                            once all are there, low once all are back on PLL p
DVFS[k] -> PLL mgr     arp_pll_cfg_req_t    relock PLL ``DVFS_PLL[k]`` at ``cfg``; rsp.ok with ack:
                                            locked at the setting (or stored, PLL off); ok low: the
                                            PLL ended in ERROR
PLL mgr -> DVFS[k]     pll_cfg_cur          setting in use of PLL ``DVFS_PLL[k]`` (level)
DVFS[k] -> clk ctrl    dvfs_div_req/m1/ack  ratio of every clock of DVFS domain k (existing hook);
                                            ack once every such clock has the ratio in use
thermal -> DVFS[k]     cap[k] (OPP_W)       highest OPP index allowed (level), through the energy
                                            unit, which passes the lower of it and its throttle
                                            cap (:doc:`units_energy`)
AVS[k] -> DVFS[k]      vcode_eff[i]         effective voltage code of point i (level, flops);
                                            the controller's table code
AVS[k] -> DVFS[k]      avs_req / avs_ack    AVS step: re-apply the effective code of the point
                                            in use (four-phase, one in flight)
DVFS[k] -> AVS/GOV[k]  settled              IDLE at ``(T, T)``, no emergency (level)
DVFS[k] -> AVS/GOV[k]  arp_dvfs_sts_t       the controller's status (points, requested index,
                                            FAULT)
AVS[k] -> AVS regs     ofs_wr               learned offset of point i: one-cycle write pulse
                                            with the index and the value (AVS_OFS_i)
GOV[k] -> DVFS[k]      req_valid, req_opp   the request path: DVFS_REQ pulses, or the
                                            governor's while GOV_CTRL select is high
thermal -> DVFS[k]     emerg (1 bit)        emergency: effective target is point 0 (level)
DVFS[k] -> thermal     emg_done[k]          high while emerg is high and the domain is idle at
                                            point 0 (voltage and frequency), or in FAULT
thermal -> policy[d]   arp_emg_pd_t         off[d]: emergency OFF request; retry_ival; frozen:
                                            the trip, no transition starts (level)
top -> thermal         pd_off[d]            domain d settled OFF: status mode OFF, not busy, not
                                            in FAULT, and effective target (``tgt_mode``) OFF
thermal -> rst ctrl    thermal_trip         level, equal to ``thermtrip_o``
=====================  ===================  ======================================================

No two DVFS domains share a PLL (elaboration check in the top level). A PLL that no DVFS domain uses
has its relock request tied low.

Register files. Each unit has a register file module (``arp_pll_regs``, ``arp_dvfs_regs``,
``arp_therm_regs``, ``arp_avs_regs``, ``arp_dvfs_gov_regs``) behind one ``arp_sub_req_t`` /
``arp_sub_rsp_t`` port of the register block: a
write strobe for RW, W1C and CMD registers and a read strobe, both one cycle, with the offset inside
the 1 KiB range; read data is registered and valid in the cycle after the read strobe; ``evt`` bits
are one-cycle pulses that set IRQ_RAW bits (PLL: bit 0 sets IRQ_PLL; DVFS: bit 0 sets IRQ_DVFS;
thermal: bits 0 to 3 set IRQ_THERM_WARN, IRQ_THERM_HOT, IRQ_THERM_CRIT and IRQ_SENSOR_FAIL; AVS:
bit k is DVFS domain k's instance of IRQ_AVS; governor: bit k is DVFS domain k's instance of
IRQ_GOV). The access class of
every address is decided in apb_clk (``arp_pll_class``, ``arp_dvfs_class``, ``arp_therm_class``,
``arp_avs_class``, ``arp_gov_class``), so a register file never sees a write to a read-only or
unmapped address. A
W1C bit set by hardware in the same cycle as a software clear stays set.

PLL manager (``arp_pll_mgr``)
-----------------------------

One state machine per PLL (``arp_pll_st_e``). ``pll_lock_i`` enters through ``arp_sync2``. After
reset every PLL is OFF: ``pll_en_o`` low, ``pll_cfg_o`` zero, fallback requested, so every clock
whose source register selects the PLL runs on the reference clock.

States and transitions:

- OFF: enable low, fallback requested. A software enable (PLL_CTRL written with enable 1) drives the
  setting of that write on ``pll_cfg_o`` and goes to OFF_WAIT.
- OFF_WAIT: enable low with the new setting driven for ``min_off`` cycles (at least one), then enable
  high and LOCKWAIT. ``pll_cfg_o`` changes only while enable is low (the pin protocol). Enable
  rises only once the synchronized lock of the previous enable has fallen; if ``lock_timeout``
  (non-zero) cycles pass from the start of the off time with the lock still high (a PLL that
  breaks the pin protocol), the attempt has failed as in LOCKWAIT: a retry (the off time again)
  or ERROR.
- LOCKWAIT: waits for the synchronized lock. Lock seen: FB_EXIT. If ``lock_timeout`` (non-zero)
  cycles pass first: if fewer than ``retries`` retries were made in this attempt, enable low and
  OFF_WAIT again (a retry); otherwise ERROR (event ``lock_err``, status error). With
  ``lock_timeout`` 0 the lock wait has no bound (software's choice).
- FB_EXIT: fallback request low; once the clock controller's acknowledge is low (every clock back on
  the PLL), LOCKED with event ``locked``.
- LOCKED: monitored. Lock low for ``loss_filter`` consecutive cycles (0 counts as 1) is a lock loss:
  event ``loss``, the saturating loss count is incremented, fallback requested, FB_ENTER. A shorter
  low pulse is no loss. A pending request (below) is taken here: FB_ENTER.
- The lock is monitored from FB_EXIT on (the cycle after LOCKWAIT takes the lock): a run of
  ``loss_filter`` lock-low cycles in FB_EXIT (a lock loss while the clocks move back onto the PLL)
  is a lock loss even if the lock is high again before LOCKED. Since the fallback request cannot
  rise again before the acknowledge has fallen, it is taken at the first LOCKED cycle: event
  ``locked`` (a relock being served for DVFS is answered), then at the next edge the lock loss as
  above.
- FB_ENTER: fallback request high; once the acknowledge is high (every clock on the reference clock,
  using the clock controller's forced release if the PLL has stopped), enable low and OFF_WAIT with the
  setting of the request being served (a relock after loss keeps the setting), or OFF for a software
  disable. FB_ENTER and FB_EXIT have no bound of their own: the clock controller bounds the switch
  of each clock (its forced release after ACK_TIMEOUT cycles); ACK_TIMEOUT 0 removes that bound,
  and a PLL whose clock stops then holds the state, with any request waiting for it.
- ERROR: enable low, fallback requested. Left only by a software write of PLL_CTRL: enable 1 starts
  a new attempt (OFF_WAIT with that write's setting, retries counted afresh); enable 0 goes to OFF.

The PLL output is never removed under a clock that uses it: every path that lowers enable from
LOCKED passes FB_ENTER first. Requests: a software write of PLL_CTRL and a DVFS relock request are
each held pending (one of each; a second software write replaces the first) until the state machine
takes them in OFF, LOCKED or ERROR; the DVFS request is taken first when both wait. A request is
served in full before the next is taken; no request is lost. Software disable (enable 0): LOCKED goes
through FB_ENTER to OFF; OFF_WAIT or LOCKWAIT go to OFF at once (the clocks are already on the
reference clock). A software write with enable 1 and the setting in use while LOCKED needs no
relock and is completed at once. A DVFS request while the PLL is OFF or ERROR stores the setting for
the next enable and is acknowledged with ok high (OFF) or low (ERROR); while LOCKED with a different
setting it relocks (FB_ENTER, OFF_WAIT, LOCKWAIT, FB_EXIT) and is acknowledged when LOCKED (ok high)
or ERROR (ok low); with the same setting it is acknowledged at once. Software's PLL_CTRL reads back
as written; PLL_STATUS shows the setting in use.

DVFS controller (``arp_dvfs``, one per DVFS domain)
---------------------------------------------------

State: the requested index (last request, reset 0), the point whose voltage code was last
acknowledged (``volt_opp``, reset 0) and the point whose PLL setting and ratio are in use
(``freq_opp``, reset 0). After reset the domain's clocks use their CLK_CFG ratios and the rail is at
the board's default; the first transition sets both. The effective target is
``emerg ? 0 : min(requested, cap)``, where ``cap`` is the controller's cap input (the lower of the
thermal cap and the energy throttle cap, see the interface table).

Requests come on one request path, a one-cycle pulse with an index: DVFS_REQ writes, or, while the
domain's governor selects governor requests (GOV_CTRL select), the governor's requests, with
DVFS_REQ writes then ignored (see the DVFS governor). The selection adds no cycle to the path.

Voltage codes. The code the controller uses for point i, written ``vcode[i]`` below, is the
point's effective code ``vcode_eff[i]`` from the domain's AVS unit: the OPP_i code plus the learned
offset, clamped to the point's vmin and vmax (see Adaptive voltage scaling). Every rule below
therefore compares effective codes: voltage before frequency, the unchanged-code rule, the code
at the pins, the re-apply after a fault clear. The effective codes are a register of the AVS unit,
loaded in the cycle after a write of OPP_i, AVS_VLIM_i or AVS_OFS_i reaches its register file, so
such a write reaches the controller one cycle later than an OPP_i write did in release 1.0. No
command sequence can tell: a DVFS_REQ written after a table write is executed at least one cycle
after it and reaches the requested index one cycle later still, when the new code is already in
use. With the AVS registers at their reset values (offsets 0, vmin 0, vmax 0xFF) every effective
code is the OPP_i code, and with AVS and the governor disabled (their reset state) the controller
behaves as in release 1.0.

Operating points: software programs the table so that a higher index never has a lower voltage code
and every point's frequency is allowed at its own voltage and at any higher voltage. Table writes are
never refused: each step reads the entry of its target point when the step starts, so a write to the
point in use takes effect at the next step that targets it. Step 1 compares with the code at the
pins, so a rewritten code of the voltage point never lets a frequency step start above the voltage
the rail carries.

Steps. Whenever no step is in progress and ``(volt_opp, freq_opp)`` differs from
``(T, T)`` for the effective target T, the controller starts one step, chosen in this order:

1. voltage up: if ``vcode[T]`` is above the code at the pins (the code last acknowledged; while
   none is, after reset or a regulator timeout, ``vcode[volt_opp]``), regulator handshake to
   ``vcode[T]``, then ``volt_opp = T``;
2. frequency: else if ``freq_opp != T``: frequency step to T, then ``freq_opp = T``;
3. voltage down: else (``volt_opp != T``): regulator handshake to ``vcode[T]``, then
   ``volt_opp = T``.

A voltage step whose target code equals the code last acknowledged at the pins is taken at once,
without a regulator handshake (the rail is already there). So voltage rises before frequency and
frequency falls before voltage, and at every instant the
frequency in use is allowed by the voltage at the pins. The effective target is evaluated again after
every step, so a request arriving during a transition replaces the pending target (coalescing: one
step in flight, the latest target pending, nothing reordered), a cap takes effect at the next step,
and in an emergency a voltage raise in flight completes its handshake and then the domain goes down,
frequency first. When ``(volt_opp, freq_opp)`` reaches ``(T, T)`` after at least one step the event
``done`` fires. DVFS_STATUS shows the end of a step (its points and busy) from the cycle in which
the acknowledge that completes it is seen (for a frequency step, the clock controller's divider
acknowledge; for a voltage step, the last settle cycle); the step field and the ``done`` event
follow one cycle later.

Regulator handshake: ``vreg_code_o`` set, then ``vreg_req_o`` high; the synchronized ``vreg_ack_i``
high; ``vreg_req_o`` low; acknowledge low; then ``settle`` cycles. If a phase waits ``timeout``
(non-zero) cycles: FAULT (event ``fault``): ``vreg_req_o`` and the code hold (a four-phase request is
not withdrawn), the frequency in use stays, no step starts. DVFS_CMD bit 0 (fault clear) then
releases the request (``vreg_req_o`` low, wait for the acknowledge low, with the same timeout) and
re-applies the current frequency point in full, voltage first: a regulator handshake to
``vcode[freq_opp]`` (then ``volt_opp = freq_opp``), then a frequency step to ``freq_opp``. This
is safe from either side: after a failed raise the frequency is the current point's, after a failed
lowering the frequency is already the lower point's and the rail is at or above it. A relock ending in
ERROR (rsp.ok low) also enters FAULT (the clocks stay on the reference clock until the PLL recovers).

Frequency step to T (with ``cur = freq_opp``): if ``pll_cfg[T]`` equals the setting in use of the
domain's PLL (``pll_cfg_cur``), a divider step only: the clock controller's hook with ``div_m1[T]``.
Otherwise: if ``div_m1[T] > div_m1[cur]`` the divider step first; then the relock request to the PLL
manager (the domain's clocks run on the reference clock meanwhile); then the divider step if it was not
done first. So no frequency above the higher of the old and new points' frequencies appears,
provided the reference clock is below both. The divider command is sent in every frequency step
(it also takes ownership of the ratio of the domain's clocks from CLK_CFG at the first step).

Emergency done: ``emg_done`` is high while ``emerg`` is high and either the controller is idle with
``volt_opp = freq_opp = 0`` or it is in FAULT.

AVS step. The AVS unit asks for the effective code of the point in use with the four-phase
``avs_req`` / ``avs_ack`` (one request in flight; it raises the request only once the new code is
in the table register). The controller serves it in IDLE and only when no step is due (the points
equal ``(T, T)``; a due step goes first and the request waits, so the step applies the effective
codes itself):

- if the emergency is high, or a code has been acknowledged at the pins and it equals
  ``vcode[T]``, it acknowledges with no step (the rail already carries the code, or the emergency
  suspends AVS);
- otherwise it makes the AVS step: a regulator handshake to ``vcode[T]`` with the settle cycles,
  exactly as a voltage step (same timeout, FAULT and event), with ``volt_opp = T`` unchanged, and
  acknowledges at the edge it returns to IDLE;
- in FAULT a pending request is acknowledged with no step.

The acknowledge stays high until the request falls. An AVS step is a voltage step at a fixed
frequency point, up or down: the point's frequency is allowed at every code from its vmin (the
software's programming, as for the OPP_i code). It is not a transition: it fires no ``done``
event; DVFS_STATUS shows busy, the step field (VREG, SETTLE) and bit [23] (AVS step) while it runs.
A request that arrives during it waits, as during any step, and the next step then compares the
target's effective code with the code the AVS step left at the pins.

``settled`` (to the AVS unit and the governor): the controller is in IDLE with ``(volt_opp,
freq_opp) = (T, T)`` and the emergency low. DVFS steps, the AVS step, FAULT and RECOVER are not
settled.

Adaptive voltage scaling (``arp_avs``, one per DVFS domain)
-----------------------------------------------------------

The unit lowers or raises the voltage code of the operating point in use until the slowest
ring-oscillator monitor of the domain counts inside a band above the point's target, so the rail
carries the least voltage at which the silicon still runs the point's frequency. Its registers are
in the AVS range (0x3000, below); each belongs to the security attribute of its DVFS domain.

Effective codes. Each operating point i of domain k has, besides OPP_i, a target count, a band,
a minimum code ``vmin_i``, a maximum code ``vmax_i`` (AVS_TGT_i, AVS_VLIM_i) and a learned signed
offset ``offset_i`` (AVS_OFS_i, 9 bits two's complement, -256 to 255). Its effective code is

  ``vcode_eff[i] = max(vmin_i, min(vmax_i, vcode_i + offset_i))``

in signed arithmetic wide enough not to wrap (so a sum below 0 gives ``vmin_i``, one above 255
gives ``vmax_i``; an entry with ``vmin_i`` above ``vmax_i`` gives ``vmin_i``, the higher). The
effective code applies whether the loop is enabled or not. The unit holds the effective codes of
its domain in a register table, loaded in the cycle after a write of OPP_i, AVS_VLIM_i or AVS_OFS_i
of the domain (by software or by the loop) reaches its register file, and the DVFS controller uses
them in place of the OPP_i codes (see the DVFS controller above). The reset values (offset 0, vmin
0, vmax 0xFF) make every effective code the OPP_i code.

Monitors. ``NUM_ROSC`` ring-oscillator monitors per DVFS domain (Phone 2, Bring-up 1), each behind
``rosc_req_o[k][m]``, ``rosc_ack_i[k][m]`` and ``rosc_cnt_i[k][m]`` (``ROSC_CNT_W`` = 16 bits):
the request starts a measurement; the monitor counts its oscillator's edges over its own window
and raises the acknowledge with the count, holding the count stable while the acknowledge is
high; the request falls; the acknowledge falls (four-phase). The acknowledge enters through
``arp_sync2``; the count is taken from the pins in a cycle in which the synchronized acknowledge is
high (it has then been stable at the pins for at least two cycles), so it needs no synchronizer.
The pin protocol is in :doc:`integration`.

Settled. The DVFS controller reports ``settled`` when it is in IDLE with ``(volt_opp, freq_opp)``
equal to ``(T, T)`` for its effective target T and no emergency. A DVFS step in flight (a new
request, a cap, a relock after lock loss, the AVS step itself), FAULT, RECOVER and the emergency
are not settled.

Loop states (``arp_avs_st_e``, AVS_STATUS[2:0]):

- OFF (0): AVS_CTRL enable low. No round starts; the period count is zero.
- STOPPED (6): enabled, and no monitor takes part (below: every monitor disabled or failed). No
  round starts; the period count is zero. Entering STOPPED pulses event ``none``; the loop leaves
  it (to SUSPENDED or WAIT, the period counted from zero) at the edge after the first cycle in
  which a monitor takes part again (as it enters it at the edge after the cycle in which none
  does).
  STOPPED comes before SUSPENDED: an enabled loop with no monitor taking part shows STOPPED
  whether the domain is settled or not.
- SUSPENDED (1): enabled, the domain not settled. The period count is zero.
- WAIT (2): enabled and settled: the period count advances by one each cycle. When it has counted
  ``16 x max(period, 1)`` cycles (AVS_TIMING period) and at least one monitor is ready, a round
  starts at the next edge: the request of every ready monitor rises together and the round's
  entry is T. While the period has been counted and no monitor taking part is ready (each has a
  pending handshake), the loop stays in WAIT with the count held and starts the round at the edge
  after the first cycle in which one is ready. The monitors of a round are those ready at its
  start; a change of the monitor enables during a round applies from the next round.
- MEASURE (3): the round's handshakes. Monitor m is captured in the first cycle in which its
  request and its synchronized acknowledge are high: AVS_CNT_m takes the count at the pins (valid
  set, timed out clear) and the request falls at that edge. If AVS_TIMING's timeout is non-zero and
  m has not been captured in the round's first ``timeout`` cycles (the first is the cycle in which
  the requests are high at the pins), m has timed out at the end of that cycle: event ``timeout``,
  AVS_CNT_m timed out set and valid clear, its count unchanged. A four-phase request is never
  withdrawn: the request of a timed-out monitor stays high until its late acknowledge, whose count
  is discarded (AVS_CNT_m unchanged), and then falls; the handshake ends when that acknowledge
  falls. A monitor that times out is *failed* from the end of that cycle (AVS_CNT_m failed set,
  with the ``timeout`` event). The round ends when every monitor of the round is captured or has
  timed out.

  Monitor m *takes part* in the loop when AVS_CTRL monitor enable m is 1 and m is not failed; it
  is *ready* when it takes part and its handshake has ended (request and synchronized acknowledge
  low). A software write of AVS_CTRL with monitor enable m written 1 clears m's failed bit (a
  write of the bit as 0 leaves failed set and disables m); m then joins the first round that
  starts once it is ready. A monitor whose handshake is still pending (a late acknowledge of a
  monitor enabled again, or a handshake left by an abandoned round) never holds a round: the
  round starts with the ready monitors and leaves it out. The clear
  needs the byte lane of bits [15:8] written; a timeout of m in the cycle the write's clear
  reaches the loop leaves m failed. At the end of a round in which a monitor failed, and whenever
  no monitor takes part while the loop is enabled, the loop enters STOPPED if no monitor is left:
  from OFF, SUSPENDED or WAIT at the edge after the cycle in which no monitor takes part, and
  otherwise at the end of the round (captured, timed out or abandoned), the decision or the
  adjustment in progress, where it would have gone to WAIT or SUSPENDED. The last monitor of a
  round failing takes the loop from MEASURE to STOPPED at the edge that ends its timeout cycle,
  with events ``timeout`` and ``none`` in the same cycle.
- DECIDE (4): the decision (two cycles) of a round that ended with every monitor captured in
  time. A round with a timed-out monitor makes no decision and returns to WAIT (period count from
  zero). If the domain stops being settled, or AVS is disabled, in any cycle from the round's
  start to its last capture, the round is abandoned at once: SUSPENDED (or OFF), no decision; the
  monitors' handshakes complete on their own and each count captured is still recorded in
  AVS_CNT_m. A monitor's timeout runs from its round's start whether or not the round is
  abandoned: a monitor of an abandoned round not captured within the round's first ``timeout``
  cycles fails at the end of that cycle (event ``timeout``, AVS_CNT_m timed out and failed set,
  valid clear) exactly as in MEASURE, and its late count is discarded. So a monitor that stops
  answering is always failed, and the others never wait for it.
- ADJUST (5): the code change through the DVFS controller (below).

Decision, on the round's entry i = T, with ``c`` the lowest count of the round's monitors
(AVS_STATUS[31:16]; a monitor outside the round, disabled or failed, is not counted) and
``e = vcode_eff[i]``, the entry's fields and the up step read in the decision's first cycle:

- ``c < target_i``: if ``e < vmax_i``, step up: the effective code becomes
  ``e' = min(vmax_i, e + s)`` with the up step ``s`` of AVS_CTRL (1, 2 or 4 codes); if ``e'``
  equals ``vmax_i``, event ``bound``. Else (``e`` at or above ``vmax_i``: the silicon cannot reach
  the point at the highest code allowed) event ``limit``, no change; it fires in every such round.
- else ``c > target_i + band_i`` (17-bit sum): if ``e > vmin_i``, step down: the effective code
  becomes ``e - 1``; if ``e - 1`` equals ``vmin_i``, event ``bound``. Else no change and no event
  (the point runs at its lowest code allowed).
- else (inside the band): no change.

A step writes ``offset_i = e' - vcode_i`` for the new effective code ``e'`` (it always fits the
9-bit field), so the effective code moves by exactly ``e' - e`` codes: at most the up step going
up, exactly one code going down. A software write of AVS_OFS_i in
the same cycle as the loop's write wins. With no change the loop returns to WAIT; the period is
counted again from zero (the period is the time between rounds, from a round's end or from the
domain settling to the next round's start).

ADJUST: after the offset write, once the table register holds the new effective code, the unit
raises ``avs_req`` to the DVFS controller, keeps it high until ``avs_ack`` rises, drops it, and
waits for ``avs_ack`` to fall; then WAIT with the period count at zero (or SUSPENDED, STOPPED or
OFF). One
request is in flight at a time. The controller serves it by the rules of its section: a DVFS step
that is due goes first; at the target, the AVS step (a regulator handshake to the new effective
code) unless the rail already carries that code or the emergency is high; in FAULT it acknowledges
with no step. In every case the new effective code stands in the table and applies at the point's
next voltage step. A regulator timeout in an AVS step is the controller's FAULT: the loop is
suspended, and the clear's re-apply uses the effective code, offset included.

Suspension. A DVFS step in flight, FAULT and the emergency suspend the loop (SUSPENDED): no round
starts; a round in flight completes its handshakes and makes no decision; an AVS request in flight
completes its handshake. Leaving SUSPENDED the period is counted from zero, so the first round
after a DVFS step starts one full period after the domain settles at the new point, with that
point's effective code already on the rail (the step applied it, voltage before frequency on
effective codes).

Events (one-cycle pulses into AVS_EVT, each domain's bits set IRQ_AVS): ``limit`` (bit 0), a
round below target at ``vmax_i``; ``timeout`` (bit 1), a monitor timed out; ``bound`` (bit 2), a
step brought the effective code onto ``vmin_i`` or ``vmax_i``; ``none`` (bit 3), the loop entered
STOPPED. Status: AVS_STATUS (loop state;
the entry, the effective code after it and the lowest count of the last decision), AVS_CNT_m (last
count, valid, timed out, failed), AVS_OFS_i (the learned offsets). Each event is the cycle after
its cause: ``timeout`` in the cycle after the timeout cycle (with AVS_CNT_m showing timed out and
failed), ``none`` in the first STOPPED cycle.

Timing (aon_clk cycles). The requests rise at the edge after the period's last WAIT cycle. The
acknowledge takes 2 to 3 cycles of synchronizer after the pin. Counting from the edge at which
the last count is captured (edge 0): edge 1 loads the lowest count and the entry's fields; edge 2
makes the decision (the events pulse and AVS_STATUS shows it from this edge) and issues the
offset write; AVS_OFS_i holds the new value from edge 3; the table register holds the new
effective code from edge 4, and ``avs_req`` rises at edge 4. A decision with no change returns to
WAIT at edge 2. The controller's AVS step then takes the regulator's time, the synchronizers and
the settle cycles (DVFS_TIMING), and a round with a step lasts the measurement plus that step.

Errors: a monitor timeout (event, status, the monitor failed, no decision in that round; with no
monitor left, STOPPED and event ``none``); a regulator timeout in an AVS
step (the DVFS controller's FAULT and event). A below-target measurement at ``vmax_i`` is reported
(``limit``), not an error state: the loop keeps running.

DVFS governor (``arp_dvfs_gov``, one per DVFS domain)
-----------------------------------------------------

The unit measures the utilization of the domain's cores and requests operating points of its DVFS
controller. Its registers are in the governor range (0x3400, below); each belongs to the security
attribute of its DVFS domain.

Busy inputs. ``NUM_BUSY`` per DVFS domain (Phone 4, Bring-up 2; 1, 2, 4 or 8), ``busy_i[k][b]``,
asynchronous levels (a core is busy while high), each through ``arp_sync2``.

Windows. While GOV_CTRL enable is high, cycles are counted in windows of ``2^w`` cycles with
``w = 8 + GOV_CTRL[7:4]`` (256 to 2^23 cycles). In each cycle of a window the busy count adds the
number of synchronized busy inputs high in that cycle. Utilization of a window:
``U = count >> (w - 8 + log2(NUM_BUSY))``, 0 to 256 (256: every input busy in every cycle), a
shift, no divide. A write of GOV_CTRL (any byte) and enable low restart the windowing: the first
window starts in the cycle after the write takes effect (two cycles after the write's execute
cycle), with the busy count, both run counts and the valid flag cleared; a read behind the write
executes after that (:doc:`registers`, "Access classes") and sees them cleared. GOV_BUSY reads
the busy count of the window in progress; GOV_STATUS the utilization of the last window and a
valid flag (a window has ended since the restart).

Decisions. At each window's end, while GOV_CTRL select is high (the governor drives the domain's
requests) and the DVFS controller is not in FAULT:

- ``U > up_thr`` (GOV_THR): the up run count increments and the down run count clears; when the
  up run reaches ``max(up_n, 1)`` windows (GOV_HYST), an up decision, and the up run clears.
- else ``U < down_thr``: the down run increments and the up run clears; when it reaches
  ``max(down_n, 1)`` windows, a down decision, and the down run clears.
- else both run counts clear.

With R the controller's requested index (DVFS_STATUS requested) in the decision cycle, an up
decision's point is ``R + 1`` in step mode (GOV_CTRL jump 0); in jump mode it is the up point
(GOV_PTS) if that is above R, else ``R + 1``. A down decision's point is ``R - 1`` (0 stays 0).
The point is then bounded: ``P = min(max(point, min_pt), max_pt)`` with GOV_PTS's minimum and
maximum points, each field at or above NUM_OPP counting as ``NUM_OPP - 1`` (so with the minimum
above the maximum, P is the maximum). If P differs from R the governor makes a request of P
(event ``request``, GOV_STATUS last point); else no request. Each decision counts in GOV_DECS (up,
down; saturating at 0xFFFF; cleared by GOV_CMD), whether it makes a request or not.

Hold. At a window's end with the controller in FAULT no decision is made and both run counts
clear (GOV_STATUS hold shows it); windows and utilization go on. With select low no decision is
made and the run counts stay zero.

Request path. The governor's request enters the DVFS controller on the software request path: a
one-cycle request pulse with its index, coalesced like a DVFS_REQ write (the latest replaces a
pending target). While select is high, DVFS_REQ writes of the domain are accepted on APB and
ignored; while it is low the governor makes no request and DVFS_REQ drives the requested index as
in release 1.0 (the selection is a mux on the path, with no added cycle). Changing select leaves
the requested index as it is. The thermal cap, the energy throttle cap and the emergency apply to
the governor's requests as to software's.

Timing (aon_clk cycles). A window ends at the edge after its last cycle, which loads the window's
count (that cycle's busy inputs included); the next edge loads the utilization and the decision
and raises the request pulse; the controller's requested index takes P at the edge after that. So
the request reaches the controller's request input in the second cycle after the window's last
cycle, and DVFS_STATUS requested shows P from the third. The busy inputs take 2 to 3 cycles of
synchronizer, so a busy level at the pins counts from 2 to 3 cycles later.

Events (one-cycle pulses into GOV_EVT, setting IRQ_GOV): ``request`` (bit 0). The governor has no
error of its own: a misprogrammed bound is applied as stated, and the controller's FAULT holds it.

Thermal manager (``arp_thermal``)
---------------------------------

Sampling, per enabled sensor (TH_CTRL enable bit): a request starts when the period counter expires
(``period`` cycles from the previous request's start; period 0: back to back); ``ts_req_o`` high, the
synchronized ``ts_ack_i`` high, ``ts_data_i`` captured in that cycle (stable while the acknowledge is
high, by the pin protocol), ``ts_req_o`` low, acknowledge low. If the acknowledge does not rise
within ``timeout`` (non-zero) cycles of the request, the sensor is marked failed (event ``failed``,
status); the request is held (never withdrawn) and a late sample is used, but the failed flag stays
until software disables the sensor. A disabled sensor has no request outstanding once its current
handshake ends, and its level, average and valid flag clear.

Averaging: ``2^k`` samples (TH_CTRL k, 0 to 7) are accumulated and the sum shifted right by k; a
write that changes k restarts the accumulation. Each new average is compared with the thresholds.

Levels, per sensor and per level L in warm, hot, critical: the level flag sets when the average is at
or above L's threshold and clears when ``average + band < threshold`` (the average is below the
threshold minus L's band; a band at or above the threshold keeps the flag set). The sensor's level is the highest flag set. Events: warm enter and leave, hot enter and leave (flag
rising and falling), critical (flag rising). For caps a failed sensor counts as hot (never as
cooler); it never counts as critical.

Caps: for DVFS domain k, the worst level over the enabled sensors s with TH_MAP bit ``4s+k``: hot or
above gives the hot cap of k, warm the warm cap, normal ``NUM_OPP - 1`` (no cap).

Emergency sequence, started by the critical flag of any enabled sensor rising or by a TH_TRIG write
of the key; it cannot be cancelled and runs once until power-on reset:

1. ``emerg`` high to every DVFS controller (event: started). When every ``emg_done`` is high: step 2
   (event).
2. ``off`` of ``arp_emg_pd_t`` = TH_EMG_MASK (sampled at this step's start) to the policy units: each
   masked domain is requested OFF above its queue, dynamic mode and any raise; its queue is emptied and
   requests written meanwhile are dropped; a denied attempt is reported as usual (status DENIED, the
   deny event) and retried ``retry_ival`` cycles later: the OFF target is never dropped. A parent leaves ON only after its children (the dependency rule
   holds), so the mask must contain every descendant of a masked domain; a masked domain whose child
   stays ON waits for the timeout. When every masked domain is settled OFF: step 3 (event).
   Settled OFF is exact and needs no waiting time: the domain's status shows mode OFF, no
   transition in progress, no FAULT, and the effective target OFF. The last term is the policy
   unit's acknowledgement that it has the OFF request: from the cycle its target shows OFF it
   starts no transition (the emergency OFF is above every other target), so a status taken then
   cannot be one from before a start the request did not prevent. Step 2 may therefore end in its
   first cycle (a mask of zero ends it there). A domain in FAULT is not settled OFF (its switches
   may be on) until a software fault clear has taken it to OFF; until then step 2 waits, or the
   trip timeout ends it.
3. ``thermtrip_o`` high (event); it stays high until power-on reset. The reset controller takes it as
   the thermal cause: a system reset of every reset domain while it is high, and the reset reason
   records thermal (reset only by power-on).

After the trip the block waits for the board to remove power: ``frozen`` of ``arp_emg_pd_t`` (the
trip flop) goes to every policy unit, and from the cycle it is high no policy unit starts a
transition, for any target (software, dynamic mode, raise or the emergency OFF, so no denied
domain is retried) until power-on reset. A transition in progress at the trip runs to its end,
its rollback included, with its own timeouts; its device handshakes then take place while every
reset domain is held by the thermal cause, the one case in which a device exit may come with its
domain's reset asserted. Queue writes while frozen are accepted and dropped; status and events
report as usual; a software fault clear still takes its domain to OFF. A masked domain
that was still ON at a trip by timeout stays ON. At the pins: no
switch, isolation, retention, clock channel or device channel request of a new transition begins
later than the cycle after ``thermtrip_o`` rises.

Timeout: if TH_EMG_TIMING's trip timeout is non-zero and ``16 x timeout`` cycles pass from the
sequence's start before step 3, step 3 is entered at once and TH_STATUS records that the trip came by
timeout.

Registers
---------

PLL range (0x2000)
~~~~~~~~~~~~~~~~~~

============  ===========  =====  ==========  ======================================================
Offset        Name         Class  Reset       Fields
============  ===========  =====  ==========  ======================================================
0x000         PLL_TIMING   RW     0x42100400  [15:0] lock timeout (cycles per attempt, 0 none),
                                              [23:16] minimum off time, [27:24] retries, [31:28]
                                              lock-loss filter (consecutive cycles, 0 as 1)
0x004         PLL_EVT      W1C    0           [p] locked, [8+p] lock loss, [16+p] lock error
0x080+ 0x10p  PLL_CTRL     RW     0           PLL p at 0x080 + 0x10 p: [0] enable, [15:8] setting.
                                              Each write is a software request
0x084+ 0x10p  PLL_STATUS   RO     0x10        [2:0] state, [3] locked, [4] clocks on the reference
                                              clock (1 from reset: the fallback is held), [5] error,
                                              [6] request pending, [14:7] setting in use, [22:15]
                                              lock-loss count (``arp_pll_sts_t``)
0x088+ 0x10p  PLL_CMD      CMD    -           [0] 1: clear the lock-loss count
============  ===========  =====  ==========  ======================================================

DVFS range (0x2400): domain k at 0x2400 + 0x100 k
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ==============  =====  ==========  ========================================================
Offset   Name            Class  Reset       Fields
=======  ==============  =====  ==========  ========================================================
0x00     DVFS_REQ        CMD    -           [3:0] requested OPP index; NUM_OPP or above: PSLVERR;
                                            ignored while GOV_CTRL select is high
0x04     DVFS_TIMING     RW     0x01000010  [15:0] settle cycles, [31:16] regulator timeout (0 none)
0x08     DVFS_STATUS     RO     0           ``arp_dvfs_sts_t``: [3:0] frequency point, [7:4] voltage
                                            point, [11:8] effective target, [15:12] requested, [16]
                                            busy, [17] fault, [18] capped, [19] emergency, [22:20]
                                            step (``arp_dvfs_st_e``), [23] AVS step, [24] droop
                                            throttle held (:doc:`units_droop`)
0x0C     DVFS_EVT        W1C    0           [0] done, [1] fault, [2] droop throttle started
0x10     DVFS_CMD        CMD    -           [0] 1: clear FAULT
0x14     DVFS_DROOP      RW     0x00400000  [0] droop throttle enable, [31:16] hold cycles
0x18     DVFS_DROOP_CNT  RO     0           throttles started, saturating
0x40+4i  OPP_i           RW     see text    point i < NUM_OPP: [7:0] voltage code, [15:8] PLL
                                            setting, [19:16] ratio minus one
=======  ==============  =====  ==========  ========================================================

OPP_i reset: voltage code ``0x40 + 8 i``, PLL setting 0, ratio minus one ``NUM_OPP - 1 - i`` (a
higher index is faster).

Thermal range (0x2800)
~~~~~~~~~~~~~~~~~~~~~~

============  =============  =====  ==========  ====================================================
Offset        Name           Class  Reset       Fields
============  =============  =====  ==========  ====================================================
0x000         TH_CTRL        RW     0x200       [7:0] sensor enable, [10:8] averaging k (2^k
                                                samples)
0x004         TH_PERIOD      RW     0x01000040  [15:0] sample period, [31:16] sample timeout (0
                                                none)
0x008         TH_EMG_MASK    RW     all         bit d: domain d is turned OFF in an emergency
0x00C         TH_EMG_TIMING  RW     0x00400400  [15:0] trip timeout in units of 16 cycles (0 none),
                                                [31:16] deny retry interval (cycles)
0x010         TH_TRIG        CMD    -           key 0x5AFE0002 starts the emergency; other: PSLVERR
0x014         TH_STATUS      RO     0           [7:0] failed sensors, [9:8] emergency step
                                                (``arp_emg_step_e``), [10] tripped by timeout, [11]
                                                started by TH_TRIG, [23:16] sensors that reached
                                                critical
0x018         TH_EVT0        W1C    0           [s] warm enter, [8+s] warm leave, [16+s] hot enter,
                                                [24+s] hot leave
0x01C         TH_EVT1        W1C    0           [s] critical, [8+s] failed, [16] emergency started,
                                                [17] DVFS at lowest, [18] masked domains OFF, [19]
                                                trip
0x020         TH_MAP         RW     all         [4s+k] sensor s caps DVFS domain k
0x024         TH_CAP         RW     see text    [8k+3:8k] warm cap, [8k+7:8k+4] hot cap of DVFS
                                                domain k
0x080+ 0x10s  TS_THR         RW     0x032002BC  sensor s at 0x080 + 0x10 s: [9:0] warm, [25:16] hot
0x084+ 0x10s  TS_CRIT        RW     0x384       [9:0] critical threshold
0x088+ 0x10s  TS_HYST        RW     0x101010    [7:0] warm band, [15:8] hot band, [23:16] critical
                                                band
0x08C+ 0x10s  TS_STATUS      RO     0           [9:0] last average, [11:10] level, [12] failed,
                                                [13] valid (``arp_ts_sts_t``)
============  =============  =====  ==========  ====================================================

"all": every implemented bit set. TH_CAP reset per DVFS domain: warm cap ``NUM_OPP / 2``, hot cap
``NUM_OPP / 4``. Interrupts: IRQ_PLL when any PLL_EVT bit is set by hardware, IRQ_DVFS for DVFS_EVT,
IRQ_THERM_WARN for warm events, IRQ_THERM_HOT for hot events, IRQ_THERM_CRIT for critical and the
emergency events, IRQ_SENSOR_FAIL for failed events.

AVS range (0x3000): domain k at 0x3000 + 0x100 k
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every register of domain k's block belongs to the security attribute of DVFS domain k. A domain k
at or above NUM_DVFS, a monitor m at or above NUM_ROSC and a point i at or above NUM_OPP are
unmapped.

=======  ===========  =====  ==========  =============================================================
Offset   Name         Class  Reset       Fields
=======  ===========  =====  ==========  =============================================================
0x00     AVS_CTRL     RW     see text    [0] enable, [5:4] up step (0: 1 code, 1: 2 codes, 2 and
                                         3: 4 codes), [15:8] monitor enable, bit 8 + m for monitor
                                         m < NUM_ROSC (reset 1; bits past NUM_ROSC read 0).
                                         Reset: Phone 0x00000300, Bring-up 0x00000100
0x04     AVS_TIMING   RW     0x01000040  [15:0] period between rounds, units of 16 cycles (0 as 1),
                                         [31:16] monitor timeout, cycles (0 none)
0x08     AVS_STATUS   RO     0           [2:0] loop state (``arp_avs_st_e``: 0 OFF, 1 SUSPENDED,
                                         2 WAIT, 3 MEASURE, 4 DECIDE, 5 ADJUST, 6 STOPPED), [7:4]
                                         entry of the
                                         last decision, [15:8] its effective code after the
                                         decision, [31:16] lowest count of the last complete round
0x0C     AVS_EVT      W1C    0           [0] limit (below target at vmax), [1] monitor timeout,
                                         [2] bound (a step reached vmin or vmax), [3] none (the
                                         loop entered STOPPED: no monitor takes part)
0x10+4m  AVS_CNT_m    RO     0           monitor m < NUM_ROSC: [15:0] last count, [16] valid (the
                                         last measurement of m was captured), [17] timed out,
                                         [18] failed (left out of rounds until re-enabled)
0x40+4i  AVS_TGT_i    RW     0xFFFF0000  point i < NUM_OPP: [15:0] target count, [31:16] band
0x80+4i  AVS_VLIM_i   RW     0x0000FF00  [7:0] vmin code, [15:8] vmax code
0xC0+4i  AVS_OFS_i    RW     0           [8:0] learned offset, two's complement (-256 to 255),
                                         written by the loop; a software write seeds it (and wins
                                         over the loop's write in the same cycle)
=======  ===========  =====  ==========  =============================================================

The reset values keep AVS inert: the loop is off, every effective code is the OPP_i code, and
AVS_TGT_i's reset (target 0, band 0xFFFF) never asks for a step even when the loop is enabled.
Reads of AVS_OFS_i return [8:0] with bits [31:9] zero.

Governor range (0x3400): domain k at 0x3400 + 0x100 k
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every register of domain k's block belongs to the security attribute of DVFS domain k; a domain at
or above NUM_DVFS is unmapped.

=======  ===========  =====  ==========  =============================================================
Offset   Name         Class  Reset       Fields
=======  ===========  =====  ==========  =============================================================
0x00     GOV_CTRL     RW     0           [0] enable (windows and utilization), [1] select (1: the
                                         governor drives the requested index and DVFS_REQ writes
                                         are ignored), [2] jump (up decisions go to the up point),
                                         [7:4] window exponent: ``w = 8 + value``. Any write
                                         restarts the windowing
0x04     GOV_THR      RW     0x004000C0  [8:0] up threshold, [24:16] down threshold (utilization,
                                         256 = every input busy)
0x08     GOV_HYST     RW     0x00000401  [7:0] up windows, [15:8] down windows (0 as 1)
0x0C     GOV_PTS      RW     see text    [3:0] minimum point, [11:8] maximum point, [19:16] up
                                         point (jump mode); NUM_OPP or above counts as NUM_OPP - 1
0x10     GOV_STATUS   RO     0           [8:0] utilization of the last window, [9] valid, [10]
                                         hold (FAULT at the last window's end), [15:12] point of
                                         the last request, [23:16] up run, [31:24] down run
0x14     GOV_BUSY     RO     0           [26:0] busy count of the window in progress
0x18     GOV_DECS     RO     0           [15:0] up decisions, [31:16] down decisions (saturating)
0x1C     GOV_EVT      W1C    0           [0] request (the governor made a request)
0x20     GOV_CMD      CMD    -           [0] 1: clear GOV_DECS
=======  ===========  =====  ==========  =============================================================

GOV_PTS reset: minimum 0, maximum ``NUM_OPP - 1``, up point ``NUM_OPP - 1`` (Phone 0x000F0F00,
Bring-up 0x00030300). Interrupts: IRQ_AVS when an AVS_EVT bit is set by hardware, IRQ_GOV for
GOV_EVT.

DVFS frequency-change measurement
---------------------------------

The requirements' target: a frequency change at fixed voltage completes within 16 aon_clk cycles
after the divider switch, with no runt pulse. Measured on Phone between two points with the same
voltage code and the same PLL setting, the domain's clocks running (not gated) on the domain's PLL at
625 MHz (the specified output clock frequency), from the start event, the aon_clk edge at which the
DVFS controller raises its divider command to the clock controller, to the end event, the later of
(a) the first aon_clk edge at which the DVFS status shows frequency and voltage point equal to the
target with busy low (the status of the controller's status port, which shows a step's end in the
cycle its completing acknowledge is seen), and (b) for every clock of the domain, the end of its first full output period
at the new ratio, seen by the clock monitor. At most 16 cycles over every ordered ratio pair of a
16-point table (ratios 1 to 16); the clock monitor on every ``gclk_o`` finds no pulse shorter than its
configuration allows in any test. The figure holds with AVS and the governor enabled: an AVS
step is never in flight during a frequency step (the controller takes AVS requests only at its
target), and a governor request takes the same path as DVFS_REQ.

Ports
-----

The unit-to-unit ports are those of the interface table above, with the pins of :doc:`integration`:
``arp_pll_mgr`` (``NUM_PLL`` state machines) has per PLL the fallback hook, the relock request and
response, the setting in use, and ``pll_en_o``, ``pll_cfg_o``, ``pll_lock_i``; ``arp_dvfs`` (one per
DVFS domain) has the relock request, the setting in use of its PLL, the divider hook, the caps,
``emerg``, ``emg_done``, the AVS request, ``settled`` and ``vreg_req_o``, ``vreg_code_o``,
``vreg_ack_i``; ``arp_avs`` (one per DVFS domain) has the effective code table, the AVS request,
``settled``, the controller's status and ``rosc_req_o``, ``rosc_ack_i``, ``rosc_cnt_i`` of its
domain; ``arp_dvfs_gov`` (one per DVFS domain) has the request path in (DVFS_REQ) and out (to the
controller), the controller's status and ``busy_i`` of its domain; ``arp_thermal`` has the
caps, ``emerg``, every ``emg_done``, ``arp_emg_pd_t``, every ``pd_off``, the trip to the reset
controller and ``ts_req_o``, ``ts_ack_i``, ``ts_data_i``, ``thermtrip_o``. The ports between a unit
and its register file (configuration, requests, status and event structs) are listed in the unit's
microarchitecture section.
