PLL manager, DVFS controller and thermal manager
================================================

This section specifies the behaviour, the interfaces between units, the registers and the
measurement of the three units of the always-on domain that manage frequency, voltage and
temperature. Types are in ``arp_pkg``; register addresses and reset values in ``arp_reg_pkg``. Each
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
``arp_therm_regs``) behind one ``arp_sub_req_t`` / ``arp_sub_rsp_t`` port of the register block: a
write strobe for RW, W1C and CMD registers and a read strobe, both one cycle, with the offset inside
the 1 KiB range; read data is registered and valid in the cycle after the read strobe; ``evt`` bits
are one-cycle pulses that set IRQ_RAW bits (PLL: bit 0 sets IRQ_PLL; DVFS: bit 0 sets IRQ_DVFS;
thermal: bits 0 to 3 set IRQ_THERM_WARN, IRQ_THERM_HOT, IRQ_THERM_CRIT and IRQ_SENSOR_FAIL). The
access class of every address is decided in apb_clk (``arp_pll_class``, ``arp_dvfs_class``,
``arp_therm_class``), so a register file never sees a write to a read-only or unmapped address. A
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

State: the requested index (last DVFS_REQ write, reset 0), the point whose voltage code was last
acknowledged (``volt_opp``, reset 0) and the point whose PLL setting and ratio are in use
(``freq_opp``, reset 0). After reset the domain's clocks use their CLK_CFG ratios and the rail is at
the board's default; the first transition sets both. The effective target is
``emerg ? 0 : min(requested, cap)``.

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
   trip timeout ends it. (Before this rule the status was trusted only from step 2's fourth cycle,
   on the assumption that a policy unit shows busy within four cycles of the OFF request, and a
   domain in FAULT whose status read OFF counted as settled.)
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

=======  ===========  =====  ===========  ============================================================
Offset   Name         Class  Reset        Fields
=======  ===========  =====  ===========  ============================================================
0x000    PLL_TIMING   RW     0x42100400   [15:0] lock timeout (cycles per attempt, 0 none),
                                          [23:16] minimum off time, [27:24] retries, [31:28]
                                          lock-loss filter (consecutive cycles, 0 as 1)
0x004    PLL_EVT      W1C    0            [p] locked, [8+p] lock loss, [16+p] lock error
0x080+   PLL_CTRL     RW     0            PLL p at 0x080 + 0x10 p: [0] enable, [15:8] setting.
0x10p                                     Each write is a software request
0x084+   PLL_STATUS   RO     0            [2:0] state, [3] locked, [4] clocks on the reference
0x10p                                     clock, [5] error, [6] request pending, [14:7] setting in
                                          use, [22:15] lock-loss count (``arp_pll_sts_t``)
0x088+   PLL_CMD      CMD    -            [0] 1: clear the lock-loss count
0x10p
=======  ===========  =====  ===========  ============================================================

DVFS range (0x2400): domain k at 0x2400 + 0x100 k
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ===========  =====  ===========  ============================================================
Offset   Name         Class  Reset        Fields
=======  ===========  =====  ===========  ============================================================
0x00     DVFS_REQ     CMD    -            [3:0] requested OPP index; NUM_OPP or above: PSLVERR
0x04     DVFS_TIMING  RW     0x01000010   [15:0] settle cycles, [31:16] regulator timeout (0 none)
0x08     DVFS_STATUS  RO     0            ``arp_dvfs_sts_t``: [3:0] frequency point, [7:4] voltage
                                          point, [11:8] effective target, [15:12] requested, [16]
                                          busy, [17] fault, [18] capped, [19] emergency, [22:20]
                                          step (``arp_dvfs_st_e``)
0x0C     DVFS_EVT     W1C    0            [0] done, [1] fault
0x10     DVFS_CMD     CMD    -            [0] 1: clear FAULT
0x40+4i  OPP_i        RW     see text     point i < NUM_OPP: [7:0] voltage code, [15:8] PLL
                                          setting, [19:16] ratio minus one
=======  ===========  =====  ===========  ============================================================

OPP_i reset: voltage code ``0x40 + 8 i``, PLL setting 0, ratio minus one ``NUM_OPP - 1 - i`` (a
higher index is faster).

Thermal range (0x2800)
~~~~~~~~~~~~~~~~~~~~~~

=======  =============  =====  ==========  ===========================================================
Offset   Name           Class  Reset       Fields
=======  =============  =====  ==========  ===========================================================
0x000    TH_CTRL        RW     0x200       [7:0] sensor enable, [10:8] averaging k (2^k samples)
0x004    TH_PERIOD      RW     0x01000040  [15:0] sample period, [31:16] sample timeout (0 none)
0x008    TH_EMG_MASK    RW     all         bit d: domain d is turned OFF in an emergency
0x00C    TH_EMG_TIMING  RW     0x00400400  [15:0] trip timeout in units of 16 cycles (0 none),
                                           [31:16] deny retry interval (cycles)
0x010    TH_TRIG        CMD    -           key 0x5AFE0002 starts the emergency; other: PSLVERR
0x014    TH_STATUS      RO     0           [7:0] failed sensors, [9:8] emergency step
                                           (``arp_emg_step_e``), [10] tripped by timeout, [11]
                                           started by TH_TRIG, [23:16] sensors that reached critical
0x018    TH_EVT0        W1C    0           [s] warm enter, [8+s] warm leave, [16+s] hot enter,
                                           [24+s] hot leave
0x01C    TH_EVT1        W1C    0           [s] critical, [8+s] failed, [16] emergency started,
                                           [17] DVFS at lowest, [18] masked domains OFF, [19] trip
0x020    TH_MAP         RW     all         [4s+k] sensor s caps DVFS domain k
0x024    TH_CAP         RW     see text    [8k+3:8k] warm cap, [8k+7:8k+4] hot cap of DVFS domain k
0x080+   TS_THR         RW     0x032002BC  sensor s at 0x080 + 0x10 s: [9:0] warm, [25:16] hot
0x10s
0x084+   TS_CRIT        RW     0x384       [9:0] critical threshold
0x10s
0x088+   TS_HYST        RW     0x101010    [7:0] warm band, [15:8] hot band, [23:16] critical band
0x10s
0x08C+   TS_STATUS      RO     0           [9:0] last average, [11:10] level, [12] failed,
0x10s                                      [13] valid (``arp_ts_sts_t``)
=======  =============  =====  ==========  ===========================================================

"all": every implemented bit set. TH_CAP reset per DVFS domain: warm cap ``NUM_OPP / 2``, hot cap
``NUM_OPP / 4``. Interrupts: IRQ_PLL when any PLL_EVT bit is set by hardware, IRQ_DVFS for DVFS_EVT,
IRQ_THERM_WARN for warm events, IRQ_THERM_HOT for hot events, IRQ_THERM_CRIT for critical and the
emergency events, IRQ_SENSOR_FAIL for failed events.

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
configuration allows in any test.

Ports
-----

The unit-to-unit ports are those of the interface table above, with the pins of :doc:`integration`:
``arp_pll_mgr`` (``NUM_PLL`` state machines) has per PLL the fallback hook, the relock request and
response, the setting in use, and ``pll_en_o``, ``pll_cfg_o``, ``pll_lock_i``; ``arp_dvfs`` (one per
DVFS domain) has the relock request, the setting in use of its PLL, the divider hook, ``cap``,
``emerg``, ``emg_done`` and ``vreg_req_o``, ``vreg_code_o``, ``vreg_ack_i``; ``arp_thermal`` has the
caps, ``emerg``, every ``emg_done``, ``arp_emg_pd_t``, every ``pd_off``, the trip to the reset
controller and ``ts_req_o``, ``ts_ack_i``, ``ts_data_i``, ``thermtrip_o``. The ports between a unit
and its register file (configuration, requests, status and event structs) are listed in the unit's
microarchitecture section.
