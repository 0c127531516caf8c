Transition trace buffer (arp_trace)
===================================

This section specifies the transition trace buffer of the features after release 2.0: a ring of
64-bit records in a RAM, written by hardware as the units of the block end their transitions and
change their states, read by secure software through a read pointer and two data registers. It
gives the interface, the record format with every type's payload, the capture, pending flag,
arbiter, FIFO and lost-count rules, the write pointer with its wrap, stop and trigger, the clear
walk, the software read, the registers, the interrupt and the cycle timing, then the
microarchitecture. There is one instance, in ``arp_pmu_top``; it runs on aon_clk and is reset by
the block's power-on reset only. The trace is disabled at reset (TR_CTRL [0] = 0): until
software enables it no record is captured, nothing is counted and nothing leaves the unit but
its register reads.

Parameters: ``TRACE_DEPTH`` records, a power of two from 128 to 1,024 (Phone 1,024, Bring-up
128, set in each wrapper); ``NUM_PD``, ``NUM_DVFS``, ``NUM_PLL``, ``NUM_SENSOR`` as at the top
level. ``TRACE_DEPTH`` is checked at elaboration. ``AW`` below is log2(``TRACE_DEPTH``) (7 or 10).

Interface
---------

==================  ===  ================================  =========================================
Port                Dir  Type                              Meaning
==================  ===  ================================  =========================================
``sub_req_i``       in   ``arp_sub_req_t``                 range 13 access (``RANGE_TRACE``)
``sub_rsp_o``       out  ``arp_sub_rsp_t``                 read data; ``evt[0]``: the trace stopped
``ts_lo_i``         in   32                                wake-up timer timestamp bits 31:0
``pd_sts_i``        in   ``arp_pd_sts_t [NUM_PD]``         policy unit status
``pd_evt_i``        in   ``arp_pd_evt_t [NUM_PD]``         policy unit event pulses
``dvfs_sts_i``      in   ``arp_dvfs_sts_t [NUM_DVFS]``     DVFS controller status
``dvfs_evt_i``      in   ``arp_dvfs_evt_t [NUM_DVFS]``     DVFS controller event pulses
``pll_sts_i``       in   ``arp_pll_sts_t [NUM_PLL]``       PLL manager status per PLL
``pll_evt_i``       in   ``arp_pll_evt_t [NUM_PLL]``       PLL manager event pulses per PLL
``ts_sts_i``        in   ``arp_ts_sts_t [NUM_SENSOR]``     thermal sensor status
``ts_evt_i``        in   ``arp_ts_evt_t [NUM_SENSOR]``     thermal sensor event pulses
``emg_sts_i``       in   ``arp_emg_sts_t``                 emergency sequence status
``emg_evt_i``       in   ``arp_emg_evt_t``                 emergency sequence event pulses
``sys_sts_i``       in   ``arp_sys_sts_t``                 system power-state controller status
``sys_evt_i``       in   ``arp_sys_evt_t``                 system power-state controller events
``viol_i``          in   1                                 a security violation executes (pulse)
``viol_addr_i``     in   16                                with ``viol_i``: the access's address
``viol_write_i``    in   1                                 with ``viol_i``: the access is a write
``clkmon_evt_i``    in   ``[NUM_PLL+1]``                   clock monitor fault pulse, monitor m
``clkmon_info_i``   in   ``[NUM_PLL+1][22]``               with the pulse: type 11's payload
``droop_evt_i``     in   ``[NUM_DVFS]``                    droop throttle pulse, DVFS domain k
``droop_info_i``    in   ``[NUM_DVFS][22]``                with the pulse: type 12's payload
==================  ===  ================================  =========================================

Every input is an aon_clk signal of the block; none is synchronized here and none is ever held
up: the trace has no output to any unit but its range's read data and event. ``viol_i``,
``viol_addr_i`` and ``viol_write_i`` come from the register block (its execute stage: the cycle
in which a command that is a violation of the security split executes, the cycle in which
SEC_VIOL_COUNT counts it). Monitor m of ``clkmon_*`` is PLL m's monitor for m < NUM_PLL and the
reference clock's monitor for m = NUM_PLL. At the top level ``clkmon_evt_i[m]`` is the OR of
monitor m's two fault pulses (``cm_evt[m]``: RANGE and NO_EDGE, the pulses that set CM_EVT) and
``clkmon_info_i[m]`` carries them with the CM_STATUS count of that cycle (the faulting window's);
``droop_evt_i[k]`` is DVFS domain k's throttle start pulse (the pulse that sets the THROTTLE
event) and ``droop_info_i[k]`` the domain's throttle count (``DVFS_DROOP_CNT``) in that cycle,
which already includes that start. Types 11 and 12 below give the payloads.

Record format
-------------

=========  ==========  ==================================================================
Bits       Field       Meaning
=========  ==========  ==================================================================
[63:32]    TS          ``ts_lo_i`` in the source's event cycle t (below)
[31:28]    TYPE        record type (table below)
[27:22]    INST        source instance: the power domain, DVFS domain, PLL, sensor or
                       monitor index; 0 for a source with one instance
[21:0]     PAYLOAD     by type (below); every bit not listed is 0
=========  ==========  ==================================================================

A word of the RAM that no record has been written to since reset reads as 0 (the clear walk).

Types, sources and payloads
---------------------------

Each *source* produces the records of one type (the PLL sources: of types 2, 3 and 4) for one
instance. Source indices, which are also the arbiter's order:

=========================================  ==============  =======  ==============
Source index                               Source          Types    INST
=========================================  ==============  =======  ==============
d, 0 <= d < NUM_PD                         power domain d  0        d
NUM_PD + k, k < NUM_DVFS                   DVFS domain k   1        k
B_PLL + p, p < NUM_PLL                     PLL p           2, 3, 4  p
B_TS + s, s < NUM_SENSOR                   sensor s        5        s
B_X                                        emergency       6        0
B_X + 1                                    system move     7        0
B_X + 2                                    sleep entry     8        0
B_X + 3                                    wake            9        0
B_X + 4                                    security        10       0
B_X + 5 + m, m <= NUM_PLL                  clock monitor   11       m
B_X + 6 + NUM_PLL + k, k < NUM_DVFS        droop, DVFS k   12       k
=========================================  ==============  =======  ==============

with ``B_PLL = NUM_PD + NUM_DVFS``, ``B_TS = B_PLL + NUM_PLL``, ``B_X = B_TS + NUM_SENSOR``. The
number of sources is ``N_SRC = NUM_PD + 2 NUM_DVFS + 2 NUM_PLL + NUM_SENSOR + 6``: 62 at Phone
(24 domains, 4 DVFS domains, 8 PLLs, 8 sensors), 17 at Bring-up (3, 1, 2, 2).

Below, "in cycle t" means the value at the trace's input in the cycle of the event; a status
field named by its register (PD_STATUS, DVFS_STATUS, ...) is the unit's status input of that
cycle, which is what the register shows.

Type 0, power domain transition end (source d). The trace follows each domain with its own
flops, from reset and whatever its enables:

- A *start* of domain d is a cycle u with PD_STATUS busy = 1 and fault = 0 in u and busy = 0 in
  u - 1 (the policy unit's first cycle of a transition; the fault clear's device entry, which is
  busy with fault = 1, is not a start). At a start the domain's transition is *open*, with its
  target ``TO`` = PD_STATUS effective target (tgt_mode) in cycle u - 1 (the target the policy
  unit took when it started).
- An *end* is a cycle t with an open transition and a ``done``, ``denied``, ``fault`` or
  ``aborted`` pulse of ``pd_evt_i[d]``: the record's result is DONE, DENIED, FAULT or ABORTED,
  and the transition is no longer open from t + 1.
- A *clear end* is a cycle t with no open transition and a ``fclr_done`` pulse (result DONE),
  an ``fclr_fail`` pulse (result FAULT) or a ``denied`` pulse (result DENIED: the fault clear's
  device entry was denied).
- A ``done`` pulse with no open transition (a request equal to the settled mode) and a ``fault``
  pulse with no open transition give no record.

==========  ===========================================================================
Bits        Field
==========  ===========================================================================
[1:0]       FROM: PD_STATUS settled mode (cur_mode) in cycle t - 1 (``arp_mode_e``)
[3:2]       TO: the open transition's target; OFF for a clear end
[6:4]       RESULT (``arp_result_e``): 1 DONE, 2 DENIED, 3 FAULT, 4 ABORTED
[9:7]       CAUSE (``arp_pd_cause_e``): the policy unit's status ``cause`` in cycle t
            (below; not a PD_STATUS field); 0 (software) for a clear end
[10]        CLEAR: a clear end
[13:11]     ABORT_STAGE: PD_STATUS abort stage in cycle t when RESULT is ABORTED, else 0
[16:14]     FAULT_CODE: PD_STATUS fault code in cycle t when RESULT is FAULT, else 0
==========  ===========================================================================

The policy unit's ``cause`` (``arp_pd_sts_t.cause``): in the cycle a transition starts (its
state machine leaves IDLE towards the effective target), the source of the effective target in
that cycle, by the effective target's precedence: 6 EMERG (emergency OFF), else 5 DBG (debug
hold), else 2 DEP (raise by the dependency matrix), else 3 SYS (the system target is in use),
else 4 CLUSTER (the cluster hold as applied, with the cluster's idle mode below the own target),
else 1 DYN (dynamic mode), else 0 SW (the request queue). It shows from the cycle after the start
(the start's u above) and is held until the next start; reset 0.

Type 1, DVFS point reached (source NUM_PD + k): a ``done`` or ``fault`` pulse of
``dvfs_evt_i[k]`` in cycle t.

==========  ===========================================================================
[3:0]       DVFS_STATUS freq_opp in cycle t (the point whose setting and ratio are in use)
[7:4]       DVFS_STATUS volt_opp in cycle t
[11:8]      DVFS_STATUS tgt_opp in cycle t
[12]        FAULT: the pulse was ``fault`` (a regulator timeout)
[13]        DVFS_STATUS emergency in cycle t
[14]        DVFS_STATUS capped in cycle t
==========  ===========================================================================

Types 2, 3 and 4, PLL lock, loss and relock (source B_PLL + p): a ``locked``, ``loss`` or
``lock_err`` pulse of ``pll_evt_i[p]`` in cycle t. The trace keeps a *relock* flag per PLL from
reset, whatever its enables: set at the end of a cycle with a ``loss`` pulse, cleared at the end
of a cycle with a ``locked`` or ``lock_err`` pulse and no ``loss`` pulse. TYPE is 3 (loss) when
the cycle has a ``loss`` pulse, else 4 (relock) when the relock flag is set in cycle t, else 2
(lock).

==========  ===========================================================================
[7:0]       PLL_STATUS setting code (cfg) in cycle t
[8]         LOCKED: the ``locked`` pulse (the PLL reached LOCKED)
[9]         ERROR: the ``lock_err`` pulse (the PLL entered ERROR)
[10]        LOSS: the ``loss`` pulse
[18:11]     PLL_STATUS loss count in cycle t
[21:19]     PLL_STATUS state in cycle t (``arp_pll_st_e``)
==========  ===========================================================================

Type 5, thermal level change (source B_TS + s): any bit of ``ts_evt_i[s]`` in cycle t.

==========  ===========================================================================
[5:0]       the six pulses of cycle t: [0] warm enter, [1] warm leave, [2] hot enter, [3] hot
            leave, [4] critical, [5] failed (``arp_ts_evt_t``, low bit first)
[7:6]       TS_STATUS level in cycle t (``arp_tlevel_e``)
[17:8]      TS_STATUS average in cycle t
[18]        TS_STATUS failed in cycle t
==========  ===========================================================================

Type 6, thermal emergency (source B_X): any bit of ``emg_evt_i`` in cycle t.

==========  ===========================================================================
[3:0]       the pulses of cycle t: [0] started, [1] DVFS low, [2] domains off, [3] trip
            (``arp_emg_evt_t``, low bit first)
[5:4]       TH_STATUS emergency step in cycle t (``arp_emg_step_e``)
[6]         by timeout (TH_STATUS) in cycle t
[7]         by trigger (TH_STATUS) in cycle t
==========  ===========================================================================

Type 7, system state move (source B_X + 1): a ``move_done``, ``partial`` or ``cmd_err`` pulse
of ``sys_evt_i`` in cycle t.

==========  ===========================================================================
[2:0]       SYS_STATUS current row in cycle t
[5:3]       SYS_STATUS target row in cycle t
[6]         MOVE_DONE pulse
[7]         PARTIAL pulse
[8]         CMD_ERR pulse
==========  ===========================================================================

Type 8, sleep entry (source B_X + 2): a cycle t in which SYS_STATUS sleep (the sleep
acknowledge) is 1 and was 0 in cycle t - 1 (the trace keeps the previous value from reset).

==========  ===========================================================================
[2:0]       SYS_STATUS current row in cycle t
[5:3]       SYS_STATUS target row in cycle t
==========  ===========================================================================

Type 9, wake (source B_X + 3): a ``wake_done`` pulse of ``sys_evt_i`` in cycle t (a sleep exit
completed).

==========  ===========================================================================
[4:0]       SYS_STATUS wake cause in cycle t (one bit each, SYS_STATUS [20:16])
[7:5]       SYS_STATUS current row in cycle t
[8]         PARTIAL pulse of cycle t
==========  ===========================================================================

Type 10, security violation (source B_X + 4): ``viol_i`` in cycle t.

==========  ===========================================================================
[13:0]      ``viol_addr_i`` [15:2]
[14]        ``viol_write_i``
==========  ===========================================================================

Type 11, clock monitor fault (source B_X + 5 + m, INST m): a cycle t with either fault pulse of
monitor m (a range fault, a no-edge fault or both in one cycle: one record); payload
``clkmon_info_i[m]`` in cycle t.

==========  ===========================================================================
[19:0]      CM_STATUS COUNT of monitor m in cycle t: the count of the window whose decision
            made the fault (0 for a window with no answer)
[20]        RANGE: the pulse of cycle t is a range fault
[21]        NO_EDGE: the pulse of cycle t is a no-edge fault
==========  ===========================================================================

Type 12, droop throttle (source B_X + 6 + NUM_PLL + k, INST k): a cycle t with DVFS domain k's
throttle start (the cycle in which DVFS_STATUS THROTTLE first shows 1; the pulse that sets
DVFS_EVT THROTTLE); payload ``droop_info_i[k]`` in cycle t.

==========  ===========================================================================
[15:0]      ``DVFS_DROOP_CNT`` [15:0] of domain k in cycle t, this start counted
[21:16]     0
==========  ===========================================================================

Types 13 to 15 are never written.

Capture, pending flags and the lost count
-----------------------------------------

A source *produces* a record in cycle t when its event (above) is in cycle t. The record is
*captured* when, in cycle t, all of these hold: TR_CTRL EN = 1; INIT_DONE = 1 (the clear walk is
over); the trace is not stopped (neither STOP_FULL nor STOP_TRIG in TR_STATUS); TR_TYPE_EN bit
TYPE = 1; and, for type 0, TR_PD_MASK bit d = 1. A record that is produced but not captured is
dropped and counted nowhere. (The register values are those in effect in cycle t: a register
written in cycle w is in effect from w + 1.)

Each source s has a pending flag ``P[s]`` and a record register. In cycle t, with ``G[s]`` the
arbiter's grant of source s in cycle t:

1. A captured record with ``P[s]`` = 0, or with ``P[s]`` = 1 and ``G[s]`` = 1, is loaded into
   the record register; ``P[s]`` = 1 in t + 1.
2. A captured record with ``P[s]`` = 1 and ``G[s]`` = 0 is *lost*: it is dropped, the record
   register and ``P[s]`` keep the pending record, and the lost count counts it.
3. Otherwise ``P[s]`` is 0 in t + 1 when ``G[s]`` = 1, and unchanged when not.

The lost count TR_LOST (16 bits) at the end of cycle t is ``min(0xFFFF, L + n)``, with n the
number of records lost in cycle t (any number of sources may lose in one cycle) and L the count
in t, or 0 when a restart or a lost-count clear (TR_CMD) executes in cycle t. It shows in
TR_LOST from t + 1.

Arbiter and FIFO
----------------

The arbiter is a round robin over the N_SRC pending flags in source index order, with a pointer
``R`` (the last source granted; reset and restart: N_SRC - 1). In cycle t it grants when at least
one ``P[s]`` = 1 and the FIFO holds fewer than 4 records at the start of cycle t; the grant goes
to the first source s with ``P[s]`` = 1 in the order R + 1, R + 2, ..., N_SRC - 1, 0, 1, ..., R,
and ``R`` becomes s. The granted source's record register is pushed into the FIFO at the end of
t. At most one grant a cycle; a grant only for a pending source.

The FIFO holds 4 records, oldest first. Its oldest record is written into the RAM in a cycle in
which the RAM port is free (below), and leaves the FIFO at the end of that cycle. So a record
produced in cycle t and granted at once is pushed at the end of t + 1 and written in t + 2 at
the earliest.

RAM port, write pointer, wrap and stop
--------------------------------------

One RAM access a cycle, in this priority: (1) the clear walk while INIT_DONE = 0; (2) a fetch
of the software read (below); (3) the FIFO's oldest record, when the FIFO is not empty and the
trace is not stopped. A record write in cycle x writes word WPTR (TR_STATUS [31:16]); then, at
the end of x:

- WPTR becomes WPTR + 1 modulo TRACE_DEPTH.
- When the word written was TRACE_DEPTH - 1 and TR_CTRL STOP = 0 (wrap), TR_STATUS WRAP becomes 1
  (the ring has wrapped since the restart: the next writes overwrite the oldest records).
- When the word written was TRACE_DEPTH - 1 and TR_CTRL STOP = 1, STOP_FULL becomes 1: the trace
  stops when full (TRACE_DEPTH records since the restart, the last in word TRACE_DEPTH - 1).
- The trigger is evaluated on the same write (next subsection).

While the trace is stopped (STOP_FULL or STOP_TRIG set): no record is captured, nothing is
counted lost, nothing is written, WPTR does not move. At the end of the cycle of the write that
stops it, every pending flag is cleared and the FIFO is emptied (those records, and any captured
in that cycle, are discarded and not counted lost). The stop lasts until a restart. Clearing
TR_CTRL EN does not stop the trace: it ends the capture, and the records already pending or in
the FIFO are still written.

Trigger
-------

TR_CTRL TRIG_EN arms the trigger; TR_TRIG_TYPES is the set of trigger types (bit per type);
TR_TRIG_POST = n is the number of further records after the trigger record. The trigger state
(TR_STATUS [6:5]): 0 OFF, 1 ARMED, 2 TRIGGERED, 3 DONE. The state register holds IDLE,
TRIGGERED or DONE; TR_STATUS shows ARMED for IDLE with TRIG_EN = 1 and OFF for IDLE with
TRIG_EN = 0. For a record write in cycle x:

- State IDLE, TRIG_EN = 1 and the record's TYPE bit set in TR_TRIG_TYPES (values in effect in
  x): the record is the *trigger record*. TR_TRIG_POS becomes {valid = 1, WPTR of the write}.
  With n = 0 the trace stops: state DONE and STOP_TRIG = 1 at the end of x. With n > 0: state
  TRIGGERED with a remaining count of n.
- State TRIGGERED: the remaining count falls by one; when it reaches 0 with this write, state
  DONE and STOP_TRIG = 1 at the end of x.

So exactly n records are written after the trigger record, and the trace stops with the last of
them; in wrap mode the ring then holds the TRACE_DEPTH - 1 - n records before the trigger
record (once it has wrapped), the trigger record, and the n after it. TR_TRIG_POST is sampled at
the trigger; TRIG_EN and TR_TRIG_TYPES have no effect once TRIGGERED or DONE. A write that both
fills the buffer in stop mode and ends the trigger's count sets both STOP_FULL and STOP_TRIG. A
trace stopped full while TRIGGERED stays TRIGGERED. DONE, and TRIGGERED, last until a restart.

Restart
-------

A write of TR_CMD with bit 0 set executing in cycle c (a *restart*): at the end of c, WPTR = 0,
WRAP = 0, STOP_FULL = 0, STOP_TRIG = 0, trigger state IDLE, TR_TRIG_POS = 0, TR_LOST as given
above, every pending flag cleared, the FIFO emptied (its records and any captured in c are
discarded, not counted), and the arbiter's pointer N_SRC - 1. A RAM write of cycle c is still
made (to the old WPTR's word); its pointer, wrap, stop and trigger effects are replaced by the
restart's. The RAM contents are kept (not walked again). Bit 1 set (with bit 0 clear) clears the
lost count only. TR_CTRL is not changed by a restart: a trace enabled before it records from
c + 1.

Clear walk
----------

The RAM's contents after reset are unknown. In the TRACE_DEPTH cycles after reset (cycle 0 the
first cycle with the reset released), the trace writes 0 into word i in cycle i. INIT_DONE
(TR_STATUS [0]) is 1 from cycle TRACE_DEPTH on, and the RAM is read only after it: no capture
(so no write of a record) and no fetch happens before it. At Phone's depth the walk takes 1,024
aon_clk cycles (5.1 us at 200 MHz), at Bring-up's 128.

Software read
-------------

The read pointer RPTR (TR_RPTR [AW-1:0]) and a data word DATA (the RAM's read data) with its
valid flag DATA_VALID (TR_STATUS [7], reset 0):

- A write of TR_RPTR executing in cycle w loads RPTR with the written value (byte enables
  honoured; bits above AW ignored) from w + 1 and, when INIT_DONE = 1 in w, reads word RPTR (the
  new value) of the RAM in cycle w (a *fetch*), so DATA is that word from w + 1 and DATA_VALID is
  1 from w + 1.
- A read of TR_DATA_LO returns DATA [31:0] (0 while DATA_VALID = 0); no side effect.
- A read of TR_DATA_HI executing in cycle h returns DATA [63:32] of cycle h (0 while DATA_VALID =
  0) and advances the pointer: RPTR + 1 modulo TRACE_DEPTH from h + 1, with a fetch of that word
  in cycle h when INIT_DONE = 1 (DATA is the next word from h + 1).

So software reads the record at RPTR as TR_DATA_LO then TR_DATA_HI, and the next record in the
same way; a read that follows its fetch's command by one cycle already sees the fetched word.
DATA is the word as it was at the fetch: a record written to that word afterwards is seen only
after another fetch. The oldest record is at WPTR once WRAP is set, else at 0; the newest at
WPTR - 1. A fetch takes the RAM port in its cycle, so a record write waits one cycle in the
FIFO; no record is lost by it (the FIFO and the pending flags hold the records).

Registers
---------

Range 13 (``RANGE_TRACE``), base 0x5400, 1 KiB; class function ``arp_trace_class``. Offsets not
listed are UNMAPPED. Every register is secure only (the security split's resource of the whole
range): a non-secure access is a violation and never reaches the unit (a non-secure read of
TR_DATA_HI does not advance the pointer).

=======  =============  =====  ===========  ======================================================
Offset   Name           Class  Reset        Fields
=======  =============  =====  ===========  ======================================================
0x000    TR_CTRL        RW     0            [0] EN: capture; [1] STOP: 1 stop when full, 0 wrap;
                                            [2] TRIG_EN: the trigger armed
0x004    TR_TYPE_EN     RW     0x0000_1FFF  bit t: records of type t (0 to 12) captured
0x008    TR_PD_MASK     RW     all ones     bit d: type 0 records of power domain d captured
                               below
                               NUM_PD
0x00C    TR_TRIG_TYPES  RW     0            bit t: type t is a trigger type (0 to 12)
0x010    TR_TRIG_POST   RW     0            [15:0] records written after the trigger record
0x014    TR_STATUS      RO     0            [0] INIT_DONE, [1] ACTIVE (EN = 1, INIT_DONE = 1 and
                                            not stopped), [2] WRAP, [3] STOP_FULL, [4]
                                            STOP_TRIG, [6:5] trigger state, [7] DATA_VALID,
                                            [31:16] WPTR (next word written)
0x018    TR_TRIG_POS    RO     0            [15:0] word of the trigger record, [31] valid
0x01C    TR_LOST        RO     0            [15:0] records lost, saturating at 0xFFFF
0x020    TR_RPTR        RW     0            [AW-1:0] read pointer; a write fetches that word
0x024    TR_DATA_LO     RO     0            DATA [31:0]
0x028    TR_DATA_HI     RO     0            DATA [63:32]; the read advances RPTR and fetches
0x02C    TR_CMD         CMD    -            [0] restart, [1] clear TR_LOST (reads 0)
0x030    TR_INFO        RO     (config)     [15:0] TRACE_DEPTH, [23:16] N_SRC
=======  =============  =====  ===========  ======================================================

Bits not listed read 0, and bits at or above NUM_PD of TR_PD_MASK, above 12 of TR_TYPE_EN and
TR_TRIG_TYPES, and at or above AW of TR_RPTR are not stored. Byte enables are honoured on the
RW registers. TR_INFO is 0x0011_0080 at Bring-up (128, 17 sources) and 0x003E_0400 at Phone
(1,024, 62 sources).

Interrupt: source 25 (TRACE), secure only, one instance: ``sub_rsp_o.evt[0]`` pulses in the
cycle after the write that stops the trace (the cycle STOP_FULL or STOP_TRIG first reads 1), and
the register block sets the TRACE pending bit from it as for every range event. A restart does
not clear the pending bit (IRQ_RAW is cleared by software).

Timing
------

In aon_clk cycles, for a record produced in cycle t whose source is granted at once, with no
fetch in its write cycle:

====================================  ======  ==============================================
Step                                  Cycle   Seen
====================================  ======  ==============================================
event at the trace's input            t       capture, the lost count's add
pending flag set                      t + 1   arbiter grant, FIFO push at the end of t + 1
RAM write                             t + 2   TR_STATUS WPTR, WRAP, stop, trigger: t + 3
stop event (when this write stops)    t + 3   IRQ_RAW bit 25: per the register block
====================================  ======  ==============================================

Throughput: the arbiter grants one record a cycle and the RAM writes one a cycle, so records
produced together are written on consecutive cycles, in the arbiter's order, each at most
N_SRC + 2 cycles after its event (plus one cycle per fetch that falls in between). The Phone
target: with all 24 power domains ending a transition in the same cycle t and the trace enabled
for them (EN, type 0 and their TR_PD_MASK bits set, the trace not stopped), all 24 records are
kept, none lost, and written in cycles t + 2 to t + 25 (plus the fetches between) in the
arbiter's order from R + 1, each with timestamp ``ts_lo_i`` of cycle t. The condition is that
no domain produces a second record before its first is granted (the last grant is in cycle
t + 24): a domain's next end needs a new start and a whole transition of its policy unit after
the end. A source that produced a second record before its first was granted would lose it
(rule 2).

Microarchitecture
-----------------

Modules (``rtl/trace/``), types in ``arp_trace_pkg``:

=====================  ===========================================================================
Module                 Function
=====================  ===========================================================================
``arp_trace``          the unit: connects the modules below
``arp_trace_src``      record formation per source from the unit signals, with the flops that
                       follow the units (per domain: busy, settled mode and target of the previous
                       cycle, the open flag and the open transition's target; per PLL: the
                       relock flag; the previous sleep acknowledge)
``arp_trace_arb``      capture gating, pending flags and record registers, the round-robin
                       arbiter, the lost count
``arp_trace_buf``      the FIFO, the RAM (``arp_ram_sp``, TRACE_DEPTH x 64), the clear walk, the
                       port priority, the write pointer, wrap, stop and trigger, the fetch
``arp_trace_regs``     the register file of range 13
=====================  ===========================================================================

RAM: ``arp_ram_sp`` with DEPTH = TRACE_DEPTH and WIDTH = 64; 8,192 bits at Bring-up and 65,536
at Phone, so both are tiles of the one-port macro ``fakeram7_128x64`` (one tile at Bring-up, a
column of eight at Phone). The port's request, write enable, address and data are a three-way
mux (walk, fetch, FIFO) of flops and of the register block's execute-stage strobe and data (the
fetch's address is the written pointer or RPTR + 1); the read data goes from the macro's output
to the range's read-data register through the half select. The project's simulation model of
the macro is ``dv/models/fakeram7_128x64.sv`` (read data in the cycle after a read, held between
reads; a write leaves the read data unchanged; no X from the model itself: a word never written
reads as the model's fill value, which the clear walk makes irrelevant).

Flops, about: Phone 62 record registers of 64 bits (bits that are constant per source, such as
TYPE and INST, reduce in synthesis: some 56 bits each, about 3,500), the FIFO 4 x 64, per-domain
tracking 24 x 8, registers and pointers about 150: some 4,100 flops and the 64 Kib RAM.
Bring-up: 17 x 56 + 256 + 24 + 150, about 1,400. Not yet measured by synthesis.

Timing paths (aon_clk, 5 ns): the round-robin arbiter over 62 requests (a masked and an unmasked
priority encoder) and the AND-OR mux of 62 records into the FIFO's input, about 1.5 ns; the
capture gating, the loss vector, its population count (62 bits) and the 16-bit saturating add of
the lost count, about 2.5 ns; the RAM port mux and the macro's setup. Not yet measured by
synthesis.

Assertions (in the modules, simulation; the expression forms also formal): the grant is one-hot
or zero, only for a pending source and only with room in the FIFO, and a pending source is
granted whenever there is room; the FIFO count stays within its depth; a fetch and any RAM read
only after INIT_DONE; no record write while stopped; WPTR moves by one per record write (or to 0
at a restart); the trigger's stop comes after exactly TR_TRIG_POST records after the trigger
record; the lost count does not fall between clears; a power domain's start and end never fall in
one cycle, and a start only with no open transition; the register file sees no read and write in
one cycle, writes only of RW and CMD registers and reads only of mapped ones; known outputs. The
policy unit: the cause is taken in a start's cycle and held until the next start, a start only
from IDLE, and the cause names a source whose target is the effective target (EMERG with OFF, DBG
and DEP with ON, SYS with the system target, CLUSTER with the cluster's idle mode, DYN and SW with
the own target). Cover points: an end and a clear end of a domain, a PLL relock, a loss, a
capture in the cycle of its source's grant, a stop by the trigger and when full, a wrap, and a
fetch that holds a record write back.

Verification
------------

The unit's reference model and tests are written from this section by its verification, not by
its designer; none is in the repository yet, so nothing of the unit's function above is verified
by a committed test. The trace is disabled at reset and the existing top-level tests run with it
idle (:doc:`testplan` lists them).
