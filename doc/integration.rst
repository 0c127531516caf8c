Integration
===========

Top-level ports
---------------

``arp_pmu_top`` (and the wrappers ``arp_pmu_phone``, ``arp_pmu_bringup``). "async" marks an input
that is synchronized inside; "aon" an output driven from an aon_clk flop; reset values are those
after ``por_ni``.

=====================  ===  =======================  ============  ======  ================================
Port                   Dir  Width                    Domain        Reset   Function
=====================  ===  =======================  ============  ======  ================================
aon_clk_i              in   1                        -             -       always-on clock, 200 MHz
por_ni                 in   1                        async         -       power-on reset, active low
ref_clk_i              in   1                        -             -       reference clock source,
                                                                           12.5 to 625 MHz
pll_clk_i              in   NUM_PLL                  -             -       PLL output clocks, 12.5
                                                                           to 625 MHz or stopped
dft_test_en_i          in   1                        static        -       clock gates transparent, reset
                                                                           synchronizers bypassed
apb_clk_i              in   1                        -             -       APB clock, 400 MHz
presetn_i              in   1                        async         -       APB reset, active low;
                                                                           hold low for 3 apb_clk
                                                                           rising edges
psel_i .. pprot_i      in   APB4                     apb_clk       -       APB4 requester signals
pready_o               out  1                        apb_clk       0       APB4 ready (flop)
prdata_o               out  32                       apb_clk       0       APB4 read data (flop)
pslverr_o              out  1                        apb_clk       0       APB4 error (flop)
irq_s_o                out  1                        aon           0       secure interrupt, level
irq_ns_o               out  1                        aon           0       non-secure interrupt, level
wake_i                 in   NUM_WAKE                 async         -       wake events, level
dev_preq_o             out  NUM_PD x NUM_SLOT        aon           0       P-Channel PREQ
dev_pstate_o           out  NUM_PD x NUM_SLOT x 4    aon           OFF     P-Channel PSTATE
dev_paccept_i          in   NUM_PD x NUM_SLOT        async         -       P-Channel PACCEPT
dev_pdeny_i            in   NUM_PD x NUM_SLOT        async         -       P-Channel PDENY
dev_pactive_i          in   NUM_PD x NUM_SLOT x 4    async         -       P-Channel PACTIVE, bit per mode
dev_qreqn_o            out  NUM_PD x NUM_SLOT        aon           0       Q-Channel QREQn
dev_qacceptn_i         in   NUM_PD x NUM_SLOT        async         -       Q-Channel QACCEPTn
dev_qdeny_i            in   NUM_PD x NUM_SLOT        async         -       Q-Channel QDENY
dev_qactive_i          in   NUM_PD x NUM_SLOT        async         -       Q-Channel QACTIVE
brg_qreqn_o            out  NUM_BRIDGE               aon           0       bridge QREQn
brg_qacceptn_i         in   NUM_BRIDGE               async         -       bridge QACCEPTn
brg_qdeny_i            in   NUM_BRIDGE               async         -       bridge QDENY
brg_qactive_i          in   NUM_BRIDGE               async         -       bridge QACTIVE
lgcpwrn_o, rampwrn_o   out  NUM_PD                   aon           1       logic / RAM power, active low
lgcretn_o, ramretn_o   out  NUM_PD                   aon           1       logic / RAM retention, active low
lgc_seg_en_o           out  NUM_PD x NUM_LGC_SEG     aon           0       logic switch segment enable
lgc_seg_ack_i          in   NUM_PD x NUM_LGC_SEG     async         -       logic segment acknowledge
ram_seg_en_o           out  NUM_PD x NUM_RAM_SEG     aon           0       RAM switch segment enable
ram_seg_ack_i          in   NUM_PD x NUM_RAM_SEG     async         -       RAM segment acknowledge
iso_en_o               out  NUM_PD                   aon           1       isolation clamp enable
ret_save_o             out  NUM_PD                   aon           0       retention save strobe
ret_restore_o          out  NUM_PD                   aon           0       retention restore strobe
gclk_o                 out  NUM_CLK                  output clk    gated   gated output clocks
clk_qreqn_o            out  NUM_CLK                  aon           0       clock Q-Channel QREQn
clk_qacceptn_i         in   NUM_CLK                  async         -       clock Q-Channel QACCEPTn
clk_qdeny_i            in   NUM_CLK                  async         -       clock Q-Channel QDENY
clk_qactive_i          in   NUM_CLK                  async         -       clock Q-Channel QACTIVE
warm_rst_ni            in   1                        async         -       warm reset pin, active low
wdog_rst_ni            in   1                        async         -       watchdog reset pin, active low
rst_no                 out  NUM_RST                  target clk    0       reset domain outputs, active low
pll_en_o               out  NUM_PLL                  aon           0       PLL enable
pll_cfg_o              out  NUM_PLL x 8              aon           0       PLL setting code
pll_lock_i             in   NUM_PLL                  async         -       PLL lock
vreg_req_o             out  NUM_DVFS                 aon           0       regulator request
vreg_code_o            out  NUM_DVFS x 8             aon           0       regulator voltage code
vreg_ack_i             in   NUM_DVFS                 async         -       regulator acknowledge
ts_req_o               out  NUM_SENSOR               aon           0       sensor sample request
ts_ack_i               in   NUM_SENSOR               async         -       sensor acknowledge
ts_data_i              in   NUM_SENSOR x 10          async         -       temperature, stable with ack
thermtrip_o            out  1                        aon           0       thermal trip to the board
rosc_req_o             out  NUM_DVFS x NUM_ROSC      aon           0       ring-oscillator monitor request
rosc_ack_i             in   NUM_DVFS x NUM_ROSC      async         -       monitor acknowledge
rosc_cnt_i             in   NUM_DVFS x NUM_ROSC x    async         -       monitor count, stable while
                            16                                             the acknowledge is high
busy_i                 in   NUM_DVFS x NUM_BUSY      async         -       utilization (busy) level per
                                                                           core of a DVFS domain
droop_i                in   NUM_DVFS                 async         -       supply-droop detector of a
                                                                           DVFS domain, active high
sys_sleep_req_i        in   1                        async         -       system sleep request (release
                                                                           after the next), four-phase
sys_sleep_ack_o        out  1                        aon           0       system sleep acknowledge
dbg_pwrup_req_i        in   NUM_PD                   async         -       debug power-up request per
                                                                           domain (release after the next)
dbg_pwrup_ack_o        out  NUM_PD                   aon           0       debug power-up acknowledge
=====================  ===  =======================  ============  ======  ================================

Multi-dimensional ports are packed, outer index first (``dev_qreqn_o[d][s]``).

Trace buffer: no port of its own; its RAM is the macro ``fakeram7_128x64`` (:doc:`units_trace`).

Security split: ``pprot_i[1]`` of each transfer is the world of the access (0 secure, 1
non-secure) and must be driven by the interconnect from the requester's security state;
``pprot_i[0]`` and ``pprot_i[2]`` are not used. ``irq_s_o`` carries the secure interrupt bank and
goes to the secure world's interrupt controller input, ``irq_ns_o`` carries the non-secure bank
(:doc:`registers`, "Security split"). Both are flops. After power-on reset every resource is
secure, so until secure software writes the attribute registers a non-secure requester reads zero
from every register but ID, CONFIG0 and CONFIG1, and ``irq_ns_o`` stays low. The first release's
``irq_o`` is ``irq_s_o``: a system with no non-secure software ties ``pprot_i[1]`` low and uses
``irq_s_o`` alone.

Power switch segments
---------------------

The project's own request/acknowledge, per segment, four-phase: the switch model closes the
segment some time after ``en`` rises and then raises ``ack``; it opens the segment after ``en``
falls and then drops ``ack``. ``ack`` follows ``en``; ``en`` changes only when ``ack`` equals it.

::

   en   ____/~~~~~~~~~~~~~~~~~~~~~~~~~\__________________
   ack  __________/~~~~~~~~~~~~~~~~~~~~~~~~~~\___________
            |<-- charge -->|              |<-- discharge
                           weight released when the sequencer sees ack (next segment may start)

Segments of a chain are enabled in index order, one at a time (each under an inrush grant); a chain
is turned off by dropping every enable of the chain together.

Isolation, retention and reset
------------------------------

``iso_en_o`` clamps the domain's outputs while high. ``ret_save_o`` / ``ret_restore_o`` are level
strobes, high for the programmed SAVE / RESTORE delay (at least one aon_clk cycle), with the
domain's clocks stopped and its reset as :doc:`sequences` orders. ``rst_no[r]`` falls
asynchronously and rises synchronously to the clock ``RST_CLK[r]`` (its ungated divider output).

PLL
---

::

   pll_cfg  ==X=== setting ============================X=====
   pll_en   ____/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\__________
   pll_lock ____________/~~~~~~~~~~~~~~\____/~~~~~~~\_________
                 lock time         lock loss  relock

``pll_cfg_o`` changes only while ``pll_en_o`` is low. ``pll_lock_i`` rises after the lock time and
falls on lock loss or after ``pll_en_o`` falls. The PLL's clock may stop or be unstable while
``pll_lock_i`` is low. After power-on reset every PLL is off (``pll_en_o`` low) and every clock
whose CLK_CFG source selects a PLL runs on the reference clock until software enables that PLL
(PLL_CTRL) and it locks; the PLL manager's fallback hook holds it there (see
:doc:`units_pll_dvfs_thermal`).

Voltage regulator
-----------------

::

   vreg_code ==X=== code =====================X==========
   vreg_req  ____/~~~~~~~~~~~~~~~~~~~~~~~\_______________
   vreg_ack  ____________/~~~~~~~~~~~~~~~~~~~~~~\________
                  settle                     (four-phase)

``vreg_code_o`` is stable while ``vreg_req_o`` or ``vreg_ack_i`` is high; ``vreg_ack_i`` rises when
the rail has settled at the code. An AVS step is one more such handshake, at the point in use.

Ring-oscillator monitor
-----------------------

::

   rosc_req  ____/~~~~~~~~~~~~~~~~~~~~~~~\_______________
   rosc_ack  ____________________/~~~~~~~~~~~~~~\________
   rosc_cnt  ==================X=== count ==========X====
                |<-- window -->|  stable while ack high

``NUM_ROSC`` monitors per DVFS domain (Phone 2, Bring-up 1; parameter 1 to 4). Four-phase: the
request rises with the acknowledge low; the monitor counts its oscillator's edges over its own
window, drives the count and then raises the acknowledge, and holds the count stable while the
acknowledge is high; the request falls only after the acknowledge rose, and the acknowledge falls
after the request. A monitor that does not answer within the AVS timeout is reported (AVS_EVT);
its request stays high until it answers. After power-on reset every request is low.

Busy inputs
-----------

``busy_i[k][b]``, ``NUM_BUSY`` per DVFS domain (Phone 4, Bring-up 2; parameter 1, 2, 4 or 8): a
level per core, high while the core is busy, asynchronous to aon_clk and synchronized inside. The
governor counts each input's synchronized level once per aon_clk cycle, so a busy period shorter
than a few aon_clk cycles may be missed or counted in part; that is the measurement's resolution.
An unused input is tied low (never busy).

System sleep handshake
----------------------

``sys_sleep_req_i`` from the system control processor (or the always-on logic beside it),
asynchronous, through a two-flop synchronizer (``arp_sync2``); ``sys_sleep_ack_o`` is an aon_clk
flop. Four-phase: the request rises once the processor has stopped and stays high until the
acknowledge has risen and fallen; the acknowledge rises when the block has entered the sleep row
(or reversed the entry on a wake) and falls when the system is back at the wake row; the request
then falls, and a new request is taken only after it was seen low. A request that falls early is
served as a wake. The processor's own domain may be in the sleep row: the block alone brings it
back (:doc:`units_sys_state`). Tie the request low when the feature is not used; the acknowledge
then stays low.

The request must come from always-on logic, or through an isolation cell that clamps it to 1,
because the block takes it in every cycle of the processor's sleep: a request that falls while
the processor's own domain is off is a fall like any other, served as a wake at once (the sleep
row is left for the wake row). So a processor whose domain is in the sleep row drives the request
from an always-on register (set by the processor before it stops, cleared by the processor after
it is back), or through a clamp-to-1 isolation cell enabled by the domain's ``iso_en_o``; a
clamp to 0 would wake the system as soon as the domain's isolation turned on.

Debug power requests
--------------------

``dbg_pwrup_req_i[d]`` must come from logic that stays powered while the request means something:
the debug port's always-on request register, or through an isolation cell that clamps it to 0.
A debug domain that powers down therefore withdraws its requests (the acknowledge then falls as
for any withdrawn request; :doc:`units_dbg`); a clamp to 1 would hold the requested domains ON,
and their parents raised, for as long as the debug domain is off. The acknowledge is an aon_clk
flop; a receiver in a domain that may be off isolates it to 0.

Thermal sensor
--------------

::

   ts_req   ____/~~~~~~~~~~~~~~~~~~\____________
   ts_ack   ____________/~~~~~~~~~~~~~~~~~\_____
   ts_data  ==========X== sample ============X===
                       stable while ack high

LPI rules the block obeys
-------------------------

P-Channel (device slots): PSTATE is set before PREQ rises and held stable while PREQ is high; PREQ
falls only after PACCEPT or PDENY rises; a new PREQ is not raised until PACCEPT and PDENY are both
low. At reset PREQ is low and PSTATE is OFF; the device samples PSTATE at its reset release.

Q-Channel (device, bridge and clock slots): QREQn changes only when the previous handshake has
completed (QREQn equal to QACCEPTn and QDENY low, or after a deny QREQn raised again and QDENY
low); after QDENY the controller raises QREQn before anything else. The controller never
observes QDENY high with QACCEPTn low from a compliant device. At reset QREQn is low (every domain
resets OFF); devices reset with QACCEPTn low.

Static topology
---------------

The wrappers set the tables of :doc:`architecture`; an integrator changes them there. Each entry is
checked at elaboration, and so is the rule that no two DVFS domains share a PLL (the PLL manager
takes one relock request per PLL: PLL ``DVFS_PLL[k]`` takes DVFS domain k's, and a PLL that no
DVFS domain uses has its request low).

Units of the always-on domain
-----------------------------

``arp_pmu_top`` connects the units as the specification's interface tables give them
(:doc:`units_power`, :doc:`units_clock_reset`, :doc:`units_pll_dvfs_thermal`). Beyond the
power path, clock and reset units:

- PLL manager (``arp_pll_mgr``) and its register file (``arp_pll_regs``, range 0x2000): fallback
  hook to the clock controller (``pll_fallback_req``/``ack``), relock request and response and
  the setting in use per PLL to the DVFS domain that owns it, and the PLL pins.
- DVFS controllers (``arp_dvfs``, one per DVFS domain) and their register file
  (``arp_dvfs_regs``, range 0x2400): divider hook of domain k to the clock controller
  (``dvfs_div_req[k]``, ``dvfs_div_m1[k]``, ``dvfs_div_ack[k]``), relock request to PLL
  ``DVFS_PLL[k]``, cap k and the emergency level from the thermal manager, ``emg_done[k]`` back,
  and the regulator pins of domain k.
- AVS units (``arp_avs``, one per DVFS domain) and their register file (``arp_avs_regs``, range
  0x3000): the effective code table and the AVS request to DVFS controller k, ``settled`` and the
  status back, the hardware offset writes to the register file, and the monitor pins of domain k.
- DVFS governors (``arp_dvfs_gov``, one per DVFS domain) and their register file
  (``arp_dvfs_gov_regs``, range 0x3400): DVFS_REQ pulses of domain k in, the request path out to
  DVFS controller k, the controller's status back, and the busy inputs of domain k.
- Thermal manager (``arp_thermal``) and its register file (``arp_therm_regs``, range 0x2800):
  caps and the emergency level to the DVFS controllers, the emergency OFF request
  (``arp_emg_pd_t``) to every policy unit, ``pd_off[d]`` (domain d's status shows OFF and not
  busy) back, the trip to the reset controller's ``thermal_trip_i`` (the same flop as
  ``thermtrip_o``), and the sensor pins.
- Energy unit (``arp_energy``, ranges 0x3C00 and 0x4000): every policy unit's status and every
  DVFS controller's status in; the thermal manager's caps in and, per DVFS domain, the lower of
  the thermal cap and the throttle cap out to the DVFS controller's ``cap_i``
  (:doc:`units_energy`).
- Register block: DEVCH_TIMEOUT to every device channel's ``timeout_i``; each device channel's
  ``to_evt_o`` to the register block (PD_TO_SLOT, PD_DEVCH_TO, IRQ_DEVCH_TO).
- Unit ranges: ``arp_regs`` has one request and one response port per unit range, arrays
  ``sub_req_o`` and ``sub_rsp_i`` indexed by the range constants of :doc:`registers` ("Unit
  ranges"); the top level connects the element of each unit served and ties the response of
  every other range to zero. A response's ``evt`` bits are the range's interrupt events: for a
  range whose source has instances (PLL, DVFS and the ranges of the next release), bit i is the
  event of instance i; for the thermal range, bits 0 to 3 are its four secure-only sources.
- Security attributes: ``arp_regs`` drives ``sec_attr_o`` (``arp_sec_attr_t``: the attribute bits
  of every power domain, DVFS domain and PLL, from their flops) for a unit whose instances take
  their resource from a register (a cluster takes the attribute of its cluster domain). Such a
  unit returns the attribute of each instance on ``range_ns_i`` of its range, which the register
  block uses for the instance's registers and interrupt source; ``range_ns_i`` of every other
  range is tied to zero.
- Cluster idle units (``arp_cluster``, ``NUM_CLUSTER`` of them) and their register file
  (``arp_cluster_regs``, range 0x3800): every policy unit's ``need_on_o``, status and events and
  the dependency matrix's rows in; per cluster the hold, its idle mode and its cluster domain out,
  combined per domain into the policy unit's ``clu_hold_i`` and ``clu_mode_i`` (at most one
  cluster holds a domain: a second is a configuration error). ``NUM_CLUSTER`` and ``NUM_MEMBER``
  are parameters of ``arp_pmu_top`` and of both wrappers (Phone 4 and 8, Bring-up 1 and 2).

- Clock frequency monitors (``arp_clk_mon``, ``NUM_PLL + 1`` of them) and their register file
  (``arp_clkmon_regs``, range 0x5800): monitor p counts ``pll_clk_i[p]``, the last one
  ``ref_clk_i``, each in its own clock (a counter behind two handshake crossings and a reset
  synchronizer); PLL p's ``judged`` level from the PLL manager in and its ``mon_fault`` pulse out
  (:doc:`units_clkmon`). The monitors add no port.

Every control output pin is driven from a flop of the unit that owns it.
