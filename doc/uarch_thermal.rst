Thermal manager: microarchitecture
==================================

Behaviour at the ports, the emergency sequence and the registers: :doc:`units_pll_dvfs_thermal`;
the sensor pins: :doc:`integration`. Everything runs in aon_clk and is reset by the block's
power-on reset only, so the emergency sequence and the trip survive the system reset that the trip
itself causes.

Modules (``rtl/thermal/``):

===================  ==========================================================================
Module               Function
===================  ==========================================================================
``arp_thermal``      unit top: one sampler and one filter per sensor, caps per DVFS domain,
                     sticky record of the sensors that reached critical, emergency sequencer
``arp_ts_sampler``   one sensor's handshake, period counter, timeout and failed flag
``arp_ts_filter``    one sensor's 2^k average, warm / hot / critical flags, level and events
``arp_emg_seq``      the three-step emergency sequence, trip timeout, status and step events
``arp_therm_regs``   register file of the thermal range behind ``arp_sub_req_t`` /
                     ``arp_sub_rsp_t``
===================  ==========================================================================

Parameters: ``NUM_SENSOR`` (1 to 8; Phone 8, Bring-up 2), ``NUM_DVFS`` (1 to 4), ``NUM_PD`` (1 to
32), ``NUM_OPP`` (2 to 16), each checked at elaboration.

Sampler (``arp_ts_sampler``)
----------------------------

``ts_ack_i`` enters through ``arp_sync2``; ``ts_data_i`` has no synchronizer: it is captured only
in the cycle the synchronized acknowledge is first seen high, when the pin protocol has held it
stable for at least the synchronizer's two cycles.

=====  ==================================  ===================================================
Phase  Pins                                Leaves when
=====  ==================================  ===================================================
IDLE   request low, acknowledge seen low   enabled and the period has expired: REQ
REQ    ``ts_req_o`` high                   acknowledge seen high: sample captured, REL
REL    request low                         acknowledge seen low: IDLE, or REQ at once if a new
                                           request is due in that cycle
=====  ==================================  ===================================================

- Period: a saturating counter of the cycles since the last request start, cleared when a request
  starts. A request is due when ``period`` cycles have passed (the counter holds ``period - 1``) or
  ``period`` is 0, so request starts are ``period`` cycles apart when the handshake is shorter than
  the period, and back to back (a new request in the cycle the acknowledge is seen low) otherwise.
  While the sensor is disabled the counter is held at its maximum, so the first request after an
  enable is raised in the cycle after the enable.
- Back-to-back loop with a sensor that answers at once: request high, acknowledge at the pin one
  cycle later, seen 2 cycles after that, request low, acknowledge low, seen 2 cycles later, next
  request: 8 cycles per sample.
- Timeout: a second counter counts the cycles of the current wait (REQ with the acknowledge seen
  low, or REL with it seen high). In the ``timeout``-th cycle of a wait (``timeout`` non-zero) the
  sensor is marked failed: ``failed`` high from the next cycle, with a one-cycle ``failed`` event.
  The count starts when the request rises, so it includes the 2 to 3 cycles of the acknowledge
  synchronizer. The request is never withdrawn: the handshake goes on, and a late sample is used.
  ``failed`` stays high until the sensor is disabled (a second timeout sends no second event).
- Disabled sensor: no new request; a handshake in flight runs to its end (four-phase) and its
  sample is dropped; ``failed`` clears in the cycle after the disable.
- Latency: acknowledge at the pin in cycle a, seen in a+2 (a+3 if the first flop resolves late),
  sample registered and ``sample_vld`` high in a+3.

Filter (``arp_ts_filter``)
--------------------------

- Accumulator of ``TEMP_W + 7`` = 17 bits and a 7-bit sample count. The sample that makes the
  count reach ``2^k - 1`` completes an average: ``(sum + sample) >> k`` (a 3-level shifter, no
  divider), and the accumulator and count clear.
- The filter keeps the k of the accumulation in progress; when TH_CTRL's k differs from it (a write
  that changes k) the partial sum and count are dropped, and a sample in that same cycle is the
  first of the new accumulation. A write with the same k does not restart.
- In the cycle an average completes, each flag is computed from the new average and registered
  with the average, the level and the events, so TS_STATUS never shows an average with the level
  of the previous one: flag set when ``average >= threshold``, cleared when ``average + band <
  threshold`` (an 11-bit sum, so a band at or above the threshold never clears the flag), else
  held. Thresholds and bands are read only in that cycle. The level is the highest flag set.
- Events (one cycle, with the new average): warm enter / leave and hot enter / leave on the rising
  and falling of their flags, critical on the rising of its flag.
- Disabled sensor: accumulator, count, average, flags and valid clear in the cycle after the
  disable, with no leave event (the flags fall because software disabled the sensor, not because
  the temperature fell).
- Path in one cycle: a 17-bit add, the shifter, then three 11-bit add-and-compare in parallel,
  about 2 ns at the ASAP7 slow corner against the 5 ns aon_clk period (estimate, not timed).
- Latency: ``sample_vld`` in cycle c completing an average: TS_STATUS, the flags and the events
  from c+1; the caps from c+2; an emergency start from c+2 (step 1 and ``emerg`` in c+2).

Caps
----

Per sensor the level the caps use is its level, raised to hot when the sensor is failed (never
lowered, never raised to critical). For DVFS domain k: any enabled sensor s with TH_MAP bit
``4s+k`` at hot or above gives the hot cap, else any at warm gives the warm cap, else ``NUM_OPP -
1``; an enabled sensor with no average yet counts as normal unless it has failed. A TH_CAP field
above ``NUM_OPP - 1`` (possible when NUM_OPP is below 16) is used as ``NUM_OPP - 1`` and reads back
as written. The reduction (8 sensors x 4 domains of 2-bit levels) and the selection fit in one
cycle; ``cap_o`` is registered (reset ``NUM_OPP - 1``), so a level or register change in cycle c
gives the cap in c+1.

Emergency sequencer (``arp_emg_seq``)
-------------------------------------

Start: a critical event of any sensor (its flag rising; only enabled sensors have flags) or the
TH_TRIG command, in IDLE only; once started the sequence ignores both. TH_STATUS "started by
TH_TRIG" is set when the command started the sequence (also when a critical event came in the same
cycle).

===========  =================================  ====================================================
Step         Outputs                            Next
===========  =================================  ====================================================
IDLE         none                               start: DVFS, event ``started``
DVFS         ``emerg_o`` high                   timeout: TRIPPED (by timeout); else every
                                                ``emg_done_i`` high: PD_OFF, event ``dvfs_low``,
                                                TH_EMG_MASK loaded into the OFF requests
PD_OFF       ``emerg_o``, ``off`` = loaded      every masked domain's ``pd_off_i`` high (from the
             mask                               step's first cycle): TRIPPED, events ``pd_off`` and
                                                ``trip``; else timeout: TRIPPED (by timeout)
TRIPPED      ``emerg_o``, ``off`` (if PD_OFF    none until power-on reset
             was entered), ``trip_o`` and
             ``thermtrip_o`` high
===========  =================================  ====================================================

- Each output is a flop: ``emerg_o``, the OFF requests (loaded once, at PD_OFF's start) and the
  trip flop that drives both ``trip_o`` and ``thermtrip_o``. None falls before power-on reset.
- ``retry_ival`` of ``arp_emg_pd_t`` is TH_EMG_TIMING's field, live.
- No guard in PD_OFF: ``pd_off_i[d]`` (made in the top level from the policy unit's status) is
  high only when the status shows mode OFF, not busy, not in FAULT and effective target OFF. The
  effective target is combinational from the OFF request in the policy unit, so it shows OFF from
  the first cycle the request is high, and from that cycle the unit starts no transition; a
  transition it started in an earlier cycle shows busy from the cycle after its start, which is
  at the latest that first cycle. So every ``pd_off_i`` seen in PD_OFF describes a domain that is
  OFF and stays OFF, and PD_OFF ends in the first cycle in which all masked domains show it (its
  first cycle for a mask of zero). An assertion checks that PD_OFF ends normally only with every
  masked domain settled OFF. (It replaces a guard that trusted ``pd_off_i`` only from the step's
  4th cycle, an assumption about how soon a policy unit shows busy.)
- Trip timeout: a 20-bit saturating count of the cycles since the start (0 in the first cycle of
  DVFS), compared with ``16 x timeout - 1`` from TH_EMG_TIMING (read live, 0 none). With the
  sequence started in cycle s the trip by timeout is in cycle s + 16 x timeout. In DVFS the
  timeout goes straight to TRIPPED and no OFF request is ever raised (an OFF request only follows
  a completed step 1); a normal end of PD_OFF in the timeout's cycle counts as normal.
- Status: TH_STATUS step is the step register; "tripped by timeout" and "started by TH_TRIG" are
  flops reset by power-on only. Step events are one-cycle pulses in the first cycle of the new step.

Register file (``arp_therm_regs``)
----------------------------------

- Every RW register is kept as its fields; the write value is the current read image merged with
  ``wdata`` under the byte enables, so unimplemented bits read zero and byte writes work on every
  register. Implemented bits: TH_CTRL enable ``NUM_SENSOR`` bits and k; TH_EMG_MASK ``NUM_PD``
  bits; TH_MAP bits ``4s+k`` for s below ``NUM_SENSOR`` and k below ``NUM_DVFS``; TH_CAP bytes k
  below ``NUM_DVFS``; TH_PERIOD and TH_EMG_TIMING all 32 bits.
- TH_EVT0 / TH_EVT1: next = (current AND NOT (wdata AND byte enables)) OR hardware set, so a
  hardware set in the cycle of a software clear stays set.
- TH_TRIG: the register port refuses any value but the key in apb_clk; the file checks the key
  again, so no other value starts the sequence, and drives a one-cycle ``emg_trig`` in the next
  cycle. It reads zero.
- TH_STATUS: [7:0] failed flags, [11:8] ``arp_emg_sts_t``, [23:16] the sticky record of sensors
  whose critical flag rose (set by the critical event, reset by power-on only). TS_STATUS is
  ``arp_ts_sts_t`` of the sensor.
- Read data: one case over the offset (about 40 words at Phone) into a register loaded on ``rd``,
  valid in the cycle after it and held until the next read.
- ``evt``: registered, one cycle after the hardware sets: [0] any warm enter or leave, [1] any hot
  enter or leave, [2] any critical or emergency step event, [3] any failed event.
- Configuration changes take effect at the end of the write cycle.

Ports between the register file and the unit (``<name>_o`` on the driver, ``<name>_i`` on the
receiver):

==========  ==================================  ============================================
Name        Type                                Meaning
==========  ==================================  ============================================
ts_en       ``[NUM_SENSOR-1:0]``                TH_CTRL sensor enables
avg_k       ``[AVG_K_W-1:0]``                   TH_CTRL averaging k
ts_timing   ``arp_ts_timing_t``                 TH_PERIOD (period, sample timeout)
ts_thr      ``arp_ts_thr_t [NUM_SENSOR-1:0]``   TS_THR, TS_CRIT, TS_HYST
cap_map     ``[NUM_SENSOR-1:0][NUM_DVFS-1:0]``  TH_MAP
cap_cfg     ``arp_th_cap_t [NUM_DVFS-1:0]``     TH_CAP
emg_mask    ``[NUM_PD-1:0]``                    TH_EMG_MASK
emg_timing  ``arp_emg_timing_t``                TH_EMG_TIMING (trip timeout, retry interval)
emg_trig    1                                   TH_TRIG with the key (one cycle)
ts_sts      ``arp_ts_sts_t [NUM_SENSOR-1:0]``   unit to file: TS_STATUS
ts_evt      ``arp_ts_evt_t [NUM_SENSOR-1:0]``   unit to file: sensor events (one cycle)
crit_seen   ``[NUM_SENSOR-1:0]``                unit to file: sensors that reached critical
emg_sts     ``arp_emg_sts_t``                   unit to file: emergency status
emg_evt     ``arp_emg_evt_t``                   unit to file: step events (one cycle)
==========  ==================================  ============================================

Assertions
----------

Sampler: the request is held until the acknowledge is seen high and falls once it is; no request
rises while the acknowledge is still seen high; failed only while enabled. Filter: the sample
count stays within the average; a disabled sensor shows level normal and no valid; a critical event
comes with its flag. Unit: caps never above ``NUM_OPP - 1`` (where the field can exceed it);
critical flags only on enabled sensors; ``thermtrip_o`` once high stays high; ``trip_o`` equals
``thermtrip_o``. Sequencer: the step never goes back; the trip, ``emerg_o`` and every OFF request
stay high once raised; the trip flop matches step TRIPPED and ``emerg_o`` every step after IDLE;
an OFF request rises only in the cycle after step 1 completed, and exists only in PD_OFF or
TRIPPED. Register file: no write and read in one cycle; writes only to RW, W1C and CMD offsets of
the configuration; reads only of mapped offsets; a TH_TRIG write carries the key.

Readings of the specification
-----------------------------

Where the behaviour specification leaves a choice, this unit does the following:

- The sample timeout also covers the release phase: an acknowledge that stays high ``timeout``
  cycles after the request fell marks the sensor failed, so a sensor stuck with its acknowledge
  high (which would freeze its average) counts as hot for the caps.
- Disabling a sensor sends no leave event.
- A trip by timeout from step 1 raises no OFF request; ``emerg_o`` and the OFF requests stay high
  in TRIPPED.
- Step 2 waits at least 4 cycles (the guard above) even with every masked domain already OFF.
- TH_STATUS [23:16] is sticky until power-on reset.

What was run
------------

Verilator ``--lint-only -Wall`` and slang on ``arp_thermal`` and ``arp_therm_regs`` alone at the
Phone sizes (8 sensors, 4 DVFS domains, 24 power domains, 16 points), the Bring-up sizes and the
smallest sizes; Yosys (``read_slang``, ``proc``, latch and ``check -assert``) on each alone at the
Phone and Bring-up sizes: clean. The unit's tests are those of the verification plan. The timing
estimates above are not from a synthesis run.
