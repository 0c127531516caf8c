AVS unit and DVFS governor: microarchitecture
=============================================

Behaviour at the ports, the registers and the timing: :doc:`units_pll_dvfs_thermal` ("Adaptive
voltage scaling", "DVFS governor"); the monitor and busy pins: :doc:`integration`. Everything runs
in aon_clk and is reset by the block's power-on reset only.

Modules (``rtl/dvfs/``):

=======================  ======================================================================
Module                   Function
=======================  ======================================================================
``arp_avs``              one DVFS domain's AVS: effective code table, monitor handshakes
                         (``arp_sync2`` on the acknowledges), loop state machine, decision,
                         offset write, AVS step request, status and events
``arp_avs_regs``         register file of the AVS range (every domain) behind
                         ``arp_sub_req_t`` / ``arp_sub_rsp_t``; holds AVS_TGT_i, AVS_VLIM_i and
                         the offsets AVS_OFS_i with the loop's write port
``arp_dvfs_gov``         one DVFS domain's governor: ``arp_sync2`` on the busy inputs, window
                         and busy counters, utilization shift, run counts, decision, bounded
                         point, request mux on the controller's request path, decision counts
``arp_dvfs_gov_regs``    register file of the governor range (every domain)
=======================  ======================================================================

Parameters: ``arp_avs`` ``NUM_OPP`` (2 to 16) and ``NUM_ROSC`` (1 to 4; Phone 2, Bring-up 1);
``arp_avs_regs`` ``NUM_DVFS``, ``NUM_OPP``, ``NUM_ROSC``; ``arp_dvfs_gov`` ``NUM_OPP`` and
``NUM_BUSY`` (1, 2, 4 or 8; Phone 4, Bring-up 2); ``arp_dvfs_gov_regs`` ``NUM_DVFS``,
``NUM_OPP``; each checked at elaboration. The top level (``arp_pmu_top``) has ``NUM_ROSC`` and
``NUM_BUSY`` with the same checks.

Ports
-----

``arp_avs`` (one per DVFS domain k):

=================  ===  ==============================  =======================================
Port               Dir  Type                            Connection
=================  ===  ==============================  =======================================
``en_i``           in   1                               ``arp_avs_regs.en_o[k]`` (AVS_CTRL)
``up_step_i``      in   ``AVS_STEP_W``                  AVS_CTRL [5:4]
``mon_en_i``       in   ``NUM_ROSC``                    AVS_CTRL [15:8], monitor enables
``fail_clr_i``     in   ``NUM_ROSC`` (pulse)            monitor enable m written 1: clears m's
                                                        failed flag (``fail_clr_o[k]``)
``timing_i``       in   ``arp_avs_timing_t``            AVS_TIMING
``ent_i``          in   ``arp_avs_ent_t [NUM_OPP]``     AVS_TGT_i and AVS_VLIM_i
``ofs_i``          in   ``[NUM_OPP][AVS_OFS_W]``        AVS_OFS_i
``tab_wr_i``       in   1                               an AVS_VLIM_i or AVS_OFS_i changed at
                                                        the last edge
``ofs_wr_o``       out  ``arp_avs_ofs_wr_t`` (flop)     the loop's offset write, one cycle
``sts_o``          out  ``arp_avs_sts_t``               AVS_STATUS
``cnt_o``          out  ``arp_avs_cnt_t [NUM_ROSC]``    AVS_CNT_m
``evt_o``          out  ``arp_avs_evt_t`` (flop)        AVS_EVT set pulses
``base_i``         in   ``[NUM_OPP][VCODE_W]``          OPP_i voltage codes (``arp_dvfs_regs``)
``base_wr_i``      in   1                               ``arp_dvfs_regs.opp_wr_o[k]``
``vcode_eff_o``    out  ``[NUM_OPP][VCODE_W]`` (flops)  the controller's table codes
``avs_req_o``      out  1 (flop)                        ``arp_dvfs.avs_req_i``
``avs_ack_i``      in   1                               ``arp_dvfs.avs_ack_o``
``settled_i``      in   1                               ``arp_dvfs.settled_o``
``tgt_i``          in   ``OPP_W``                       ``arp_dvfs.sts_o.tgt_opp``
``rosc_req_o``     out  ``NUM_ROSC`` (flops)            pins ``rosc_req_o[k]``
``rosc_ack_i``     in   ``NUM_ROSC``                    pins, asynchronous
``rosc_cnt_i``     in   ``[NUM_ROSC][ROSC_CNT_W]``      pins, stable while the acknowledge is
                                                        high
=================  ===  ==============================  =======================================

``arp_dvfs_gov`` (one per DVFS domain k):

==================  ===  ======================  ============================================
Port                Dir  Type                    Connection
==================  ===  ======================  ============================================
``cfg_i``           in   ``arp_gov_cfg_t``       GOV_CTRL, GOV_THR, GOV_HYST, GOV_PTS
``restart_i``       in   1                       a GOV_CTRL write (one cycle)
``dec_clr_i``       in   1                       GOV_CMD bit 0 (one cycle)
``sts_o``           out  ``arp_gov_sts_t``       GOV_STATUS
``busy_cnt_o``      out  ``GOV_BUSY_W``          GOV_BUSY
``up_decs_o``       out  ``GOV_DEC_W``           GOV_DECS [15:0]
``down_decs_o``     out  ``GOV_DEC_W``           GOV_DECS [31:16]
``evt_req_o``       out  1 (flop)                GOV_EVT set pulse
``sw_req_valid_i``  in   1                       ``arp_dvfs_regs.req_valid_o[k]`` (DVFS_REQ)
``sw_req_opp_i``    in   ``OPP_W``               ``arp_dvfs_regs.req_opp_o[k]``
``req_valid_o``     out  1                       ``arp_dvfs.req_valid_i``
``req_opp_o``       out  ``OPP_W``               ``arp_dvfs.req_opp_i``
``cur_opp_i``       in   ``OPP_W``               ``arp_dvfs.sts_o.req_opp``
``fault_i``         in   1                       ``arp_dvfs.sts_o.fault``
``busy_i``          in   ``NUM_BUSY``            pins ``busy_i[k]``, asynchronous
==================  ===  ======================  ============================================

Effective code table (``arp_avs``)
----------------------------------

One register of ``VCODE_W`` bits per operating point, reset to the OPP_i reset code
(``0x40 + 8 i``, the effective code of the reset values). Every entry loads
``max(vmin, min(vmax, base + offset))`` (10-bit signed sum and compares) in the cycle in which
``base_wr_i`` or ``tab_wr_i`` is high, that is one cycle after any of the entry's inputs changed.
The arithmetic of all entries is evaluated in parallel; the path is an 8-bit plus 9-bit add, two
10-bit compares and two muxes, into the table. The controller's path is unchanged: its 16-entry
mux reads these flops as it read the OPP_i flops.

Monitor handshakes (``arp_avs``)
--------------------------------

Per monitor m: the request flop, ``pend`` (in a round, current or abandoned, neither captured
nor timed out), ``late`` (timed out: the count of this handshake is dropped), ``failed``
(AVS_CNT_m [18]), ``rnd`` (in the current round) and a round cycle counter ``tcnt``
(``TIMEOUT_W`` bits). ``part = mon_en_i & ~failed`` are the monitors taking part and
``ready = part & ~req & ~ack_s`` those of them whose handshake has ended. A round's start raises
the request of every monitor in ``ready``, loads ``rnd`` and sets ``pend`` with ``ready`` and
loads ``tcnt`` of those monitors with 1; it is allowed with ``ready`` not empty. A monitor taking
part whose handshake is still pending (a late acknowledge of a monitor enabled again, or a
handshake left by an abandoned round) is not in ``ready``: it is left out of the round and never
holds its start; its request, still high, is left alone. Capture: request and synchronized
acknowledge high; the count register loads ``rosc_cnt_i[m]`` (unless ``late``), the request
falls and ``pend`` clears at the same edge. ``tcnt`` counts the cycles of the monitor's round
while ``pend`` is set (1 in the round's first cycle, saturating), whatever the loop state: with a
non-zero timeout, in the cycle ``tcnt`` reaches the timeout a pending monitor not captured in
that cycle times out (``tmo``): ``pend`` clears, ``late`` and ``failed`` set, AVS_CNT_m timed
out. So a monitor of an abandoned round times out exactly as in MEASURE, also in the cycle the
round is abandoned and during later rounds it is not part of; one counter per monitor is needed
because a later round may start before an abandoned round's timeout has run out.
``failed_d = tmo | (failed & ~fail_clr_i)`` (the timeout wins over a clear in the same cycle),
and at the end of a round, a decision or an adjustment the loop's next state is taken from
``part_d = mon_en_i & ~failed_d``, so a timeout that leaves no monitor taking part goes to
STOPPED at the edge that ends the timeout cycle (from MEASURE at the end of the round, from
DECIDE and ADJUST at their end). From OFF, SUSP, STOP and WAIT the next state is taken from
``part = mon_en_i & ~failed`` (``rest_idle``), this cycle's taking part, as the specification
gives: STOPPED is entered at the edge after the cycle in which no monitor takes part (a timeout
of an abandoned round's monitor fails it from the end of its cycle, so the loop is in STOPPED
one cycle later) and left at the edge after the first cycle in which a monitor takes part again
(a failed clear that reaches the unit in cycle c clears ``failed`` from c + 1, and the loop is
in WAIT from c + 2). The round ends when no monitor of ``rnd`` is pending; a timeout of a monitor outside
``rnd`` (an abandoned round's) does not make the current round a timed-out one. The handshakes do
not depend on the loop state, so an abandoned round's handshakes complete and their counts are
recorded; a failed monitor's late handshake completes during later rounds (its count dropped).

Loop state machine (``arp_avs``)
--------------------------------

=================  =========================================  ======================================
State              Does                                       Leaves when (next edge)
=================  =========================================  ======================================
OFF / SUSP / STOP  nothing                                    the rest state ``rest_idle``: enable
                                                              low: OFF; else no monitor in ``part``:
                                                              STOP; else not settled: SUSP; else
                                                              WAIT
WAIT               period count (1 in the first cycle;        count at ``16 x max(period, 1)``,
                   held once it reaches the period while      enabled, settled and ``ready`` not
                   no monitor is ready)                       empty: MEASURE (start: requests of
                                                              ``ready`` rise, entry = ``tgt_i``);
                                                              else ``rest`` (WAIT while a monitor
                                                              takes part but none is ready)
MEASURE            handshakes, timeouts                       not enabled or not settled: ``rest``
                                                              (abandoned; timeouts run on); no
                                                              monitor of ``rnd`` pending: ``rest``
                                                              if one timed out (WAIT, or STOP with
                                                              none left), else DEC_LD
DEC_LD             lowest count of the ``rnd`` monitors (a    DEC_CMP
                   compare tree) and the entry's fields,
                   effective and OPP_i codes and the up
                   step (1, 2 or 4) into registers
DEC_CMP            below / above, room up / down, the new     a step: ADJ_TAB; else ``rest``
                   effective code (up: ``min(vmax, e + s)``,
                   a 9-bit sum and compare; down:
                   ``e - 1``) and the offset
                   ``e' - base`` (9-bit difference); the
                   offset write, events and the status
                   fields are loaded
ADJ_TAB            two cycles: the register file takes the    the second cycle (``tab_wr_i`` high,
                   offset, then reports the table write       the table loads): ADJ_REQ with
                                                              ``avs_req_o`` rising
ADJ_REQ            ``avs_req_o`` high                         ``avs_ack_i``: request low, ADJ_REL
ADJ_REL            request low                                ``avs_ack_i`` low: ``rest``
=================  =========================================  ======================================

AVS_STATUS shows DEC_LD and DEC_CMP as DECIDE, the three ADJ states as ADJUST and STOP as
STOPPED. Event ``none`` is a flop loaded with "the next state is STOP and this one is not", so it
pulses in the first STOPPED cycle.

DVFS controller side
--------------------

``arp_dvfs`` takes the request in IDLE at its target (see :doc:`uarch_dvfs`): ``avs_pend`` is
the request high with the acknowledge flop low. Acknowledged at once (no step): emergency, or the
code at the pins equal to the target's effective code; in FAULT. Otherwise ``go_volt`` with the
AVS flag set: the regulator handshake and settle as a voltage step, ``volt_opp`` unchanged, no
``step_start`` (so no ``done`` event), and the acknowledge flop rises at the edge that ends the
settle time. The acknowledge flop stays high until the request falls. ``settled_o`` is
``IDLE && volt_opp == T && freq_opp == T && !emerg``, combinational from flops.

Governor datapath (``arp_dvfs_gov``)
------------------------------------

- Busy count: a population count of the synchronized inputs (up to 8) added each cycle into a
  27-bit accumulator (``GOV_BUSY_W``: 8 inputs times 2^23 cycles); the window counter is 23 bits
  and the window's last cycle is ``wcnt == 2^w - 1`` (mask from the exponent, a thermometer
  decode). At the last cycle the accumulator plus this cycle's count loads the last-window
  register and the accumulator and window counter restart from zero. A restart (GOV_CTRL write)
  or enable low clears both and the decision pipeline.
- Decision cycle (the cycle after the window's last): utilization
  ``last >> (wexp + log2 NUM_BUSY)`` (a barrel shift of 27 bits by 0 to 18), two 9-bit compares,
  the run counts (8 bits; a run ends before it passes 255, the largest programmable length),
  the up point (jump or ``R + 1``, 5 bits), the down point, the bounds (each field limited to
  ``NUM_OPP - 1``) and the compare with R. The request pulse, its point, GOV_STATUS and the
  decision counts are registered at the end of this cycle.
- Request mux: ``req_valid_o = sel ? request flop : sw_req_valid_i`` (and the index alike), a
  2-to-1 mux on the software path from the register file's flops into the controller.

Register files
--------------

``arp_avs_regs``: per domain AVS_CTRL ([0] enable and [5:4] up step under byte lane 0, the
``NUM_ROSC`` monitor enables from bit 8 under byte lane 1, reset 1; ``fail_clr_o[k]`` is a flop
loaded with the written enables on a write of byte lane 1, zero otherwise, so the loop sees the
new enables and the clear in the same cycle), AVS_TIMING (32 bits, byte enables),
AVS_EVT (4 bits, W1C per byte lane, set over clear), and per point AVS_TGT_i (32 bits), AVS_VLIM_i
(16 bits) and AVS_OFS_i (9 bits; software's write, under byte enables, wins over the loop's write
in the same cycle). ``tab_wr_o[k]`` is a flop: a software write of AVS_VLIM_i or AVS_OFS_i, or a
loop write, of domain k in the cycle before. Reads: per domain a select by offset group (globals
and counts, AVS_TGT, AVS_VLIM, AVS_OFS) and index, then the domain, into one register loaded on
``rd``. ``sub_rsp_o.evt[k]`` is a flop: any event of domain k's loop in the cycle before (the
register block's interrupt source AVS, instance k). Storage at Phone: 4 x 16 x (32 + 16 + 9) = 3648 flops, below the RAM wrapper's threshold;
the effective code tables are 4 x 16 x 8 = 512 flops in the AVS units.

``arp_dvfs_gov_regs``: per domain GOV_CTRL (implemented bits 0xF7), GOV_THR (0x01FF01FF),
GOV_HYST (0xFFFF), GOV_PTS (0x000F0F0F, reset from NUM_OPP), GOV_EVT ([0], W1C, set over clear);
``restart_o`` (any GOV_CTRL write) and ``dec_clr_o`` (GOV_CMD bit 0) are registered one-cycle
pulses; ``sub_rsp_o.evt[k]`` is a flop, a request of domain k's governor in the cycle before
(source GOV, instance k). A decision in the cycle of a count clear is not counted (the clear
wins).

Assertions and cover points
---------------------------

``arp_avs``: each monitor request rises only at a round's start for a ready monitor, with its
synchronized acknowledge low, and falls only after its acknowledge; a monitor with a pending
handshake is in no round that starts; a pending monitor's request is high and only a pending
monitor times out; a timed-out handshake keeps its request; a timeout makes the monitor failed
and a failed monitor is in no round; with the period counted, a monitor taking part and none
ready, the loop stays in WAIT with the count held; STOPPED only while enabled with no monitor taking part; a step up
moves the code by 1 to the up step, a step down by exactly one;
``avs_req_o`` rises with ``avs_ack_i`` low in the cycle the table reloads, falls only after the
acknowledge, and is high only in ADJ_REQ; a step's new code is inside vmin..vmax; the offset
write is one cycle; a round starts only enabled, settled and with a monitor ready; state
encoding valid; known outputs. Cover points: step up, step down, inside the band, at vmin, limit,
bound up, bound down, timeout, late acknowledge, abandoned round, AVS step done, step up by 2 and
by 4, a step up clamped at vmax, STOPPED entered, a failed flag cleared, a failed monitor's late
acknowledge during a later round, a round started without a failed monitor, a round started
without a monitor whose handshake is pending, the loop held in WAIT with no monitor ready, a
timeout outside MEASURE (after its round was abandoned) and a timeout during a later round the
monitor is not part of.

``arp_dvfs`` (added): the AVS acknowledge rises only with the request high and falls only after
the request fell; the request is held until acknowledged; the AVS step flag only in VREG or
SETTLE, with the step's point equal to both points. Cover points: AVS step, acknowledge with the
code already at the pins, in an emergency, in FAULT, a request waiting behind a DVFS step.

``arp_dvfs_gov``: the utilization is at most 256; the request is a one-cycle pulse following a
decision, inside the table and the bounds; no up and down decision together; no decision in
FAULT or deselected; with the governor deselected the request path equals DVFS_REQ; the index
on the path is inside the table; known outputs. Cover points: up by step, up by jump, down, a
decision at the maximum and at the minimum (no request), an up and a down run growing, a window
end in FAULT, a DVFS_REQ dropped while the governor is selected.

The register files: no read and write in one cycle, writes only to writable registers, reads
only of mapped registers, the loop's offset index inside the table, known outputs.

Timing
------

The longest new paths: the governor's decision cycle (27-bit barrel shift, 9-bit compare, the
point arithmetic and bounds, about 30 gate levels) and the AVS decision (a 17-bit add and
compares, a 9-bit add of the up step with its compare against vmax and the clamp mux, or an
8-bit decrement, then a 9-bit difference), and per monitor the round cycle counter (a 16-bit
increment and a 16-bit compare with the timeout). Each ends in registers;
neither feeds the DVFS controller's decision path except through flops. Not yet measured by
synthesis.

What was run
------------

Verilator ``--lint-only -Wall`` (with ``lint/verilator.vlt``) of ``arp_avs`` at (NUM_OPP,
NUM_ROSC) (16, 2), (4, 1), (16, 4), ``arp_avs_regs`` at (4, 16, 2) and (1, 4, 1),
``arp_dvfs_gov`` at (16, 4), (4, 2), (4, 1), (16, 8), ``arp_dvfs_gov_regs`` at (4, 16) and
(1, 4); ``make lint`` and ``make elab`` of both configurations; the existing PLL, DVFS and thermal
top-level tests (``dv/tests/pdt/tests.txt``) and the reset, APB, wake and deny tests on both
configurations, with AVS and the governor disabled (their reset state) and the monitor and busy
pins tied off in the test bench. The DVFS frequency-change figure, measured by
``pdt_dvfs_meas_phone`` under ``make test`` with the units in place (AVS and the governor at
reset): worst 14.72 aon_clk cycles (ratio 16 to 15) over the 240 ordered pairs, limit 16, the
same as before them. With AVS and the governor enabled it has not been measured: that test is
the verification's.

A designer's smoke simulation outside the repository (Bring-up sizes: one DVFS domain of four
points with ``arp_dvfs``, its register file, an AVS unit with one monitor, a governor with two busy
inputs and their register files, a divider model answering in 3 cycles, a regulator model in 10,
and a monitor model whose count grows with the code at the regulator pins): the loop stepped the
code down from 0x58 to the band (offset -7, no ``done`` event from the AVS steps), then up to
vmax with the ``bound`` event once and ``limit`` in every round after; a point change applied the
other point's code and the way back the learned code; a monitor that stops answering gave the
timeout event and flag; the governor stepped up one point per full-busy window to the maximum
(five decisions, three requests), held at 50 % between the thresholds, went down one point after
four idle windows, and jumped to the up point; DVFS_REQ writes were ignored while it was
selected; no assertion failed. These are not tests of the specification; the units' tests are
written separately from it.

Failed monitors and the up step: ``make lint`` of both configurations, and a smoke simulation of
``arp_avs`` alone outside the repository (4 points, 2 monitors, timeout 30 cycles, period 16
cycles, monitor models answering in about 8 cycles with a count that grows with the code, a
register-file and controller stand-in): a monitor that never answered timed out in the first
round and was failed, and the later rounds ran with the other monitor alone, stepping up 2 codes
a round; the second monitor's timeout gave ``timeout`` and ``none`` in the same cycle and
STOPPED; enabling it again (its late acknowledge dropped) resumed the loop in WAIT, which stepped
down one code a round; with an up step of 4 the step was clamped at vmax with ``bound``, then
``limit`` in every round. No assertion failed. This is not a test of the specification.

Ready monitors and the timeout after an abandoned round: the round starts with the ready
monitors only (a pending handshake never holds it; with the period counted and none ready the
loop waits in WAIT with the count held), and each monitor's timeout runs from its round's start
whether or not the round is abandoned, so a monitor that stops answering is always failed.
Run for this change: ``make lint`` and ``make elab`` (both configurations); Verilator
``--lint-only -Wall`` of ``arp_avs`` at (NUM_OPP, NUM_ROSC) (16, 2), (4, 1) and (16, 4); the AVS
and governor top-level tests (``dv/tests/avs/tests.txt``) of both configurations: every test
passed but ``avs_fail_bringup`` and ``avs_fail_phone`` (listed known failures) and
``pdt_dvfs_meas_avs_gov_phone`` (stopped by the run script's 900 s wall-clock limit with the
machine loaded, a listed known failure; run again directly, outside the run script, it passed:
worst 14.40 aon_clk cycles, ratio 16 to 15, limit 16, over the 240 ordered pairs, with 1438 AVS
rounds and 479 governor requests); a designer's smoke simulation of
``arp_avs`` alone outside the repository (4 points, 2 monitors, timeout 40 cycles, period 16
cycles): a round abandoned with a slow monitor pending was followed by a round of the other
monitor alone (its request left high, the round not held); a monitor that stopped answering in
an abandoned round timed out in SUSPENDED (event, timed out and failed) while the other went
on; with timeout 0 and the only monitor pending the loop stayed in
WAIT past the period and started at the edge after its handshake ended; the last monitor timing
out after an abandon gave STOPPED with ``none``; no assertion failed. The smoke simulation is not
a test of the specification, and the existing tests were not written for the new cases: they are
the verification's.
