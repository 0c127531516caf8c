Architecture
============

Arroyo-PMU is the power, clock and reset management subsystem of a phone application processor. It
sits in the always-on domain under a system control processor that programs it through APB4. Its
outputs are the digital controls of the chip's power switches, isolation cells, retention, clock
gates, dividers, PLLs and resets. Switches, PLLs, the voltage regulator and thermal sensors are
reached through request/acknowledge interfaces that this specification defines (see
:doc:`integration`).

The reference for the power control state machine, the distributor, the combiner and the clock
controller is the paper "Low Power Design Using Arm Low Power IP Components", Section 6.2 (Power
Control State Machine, Tables 1 to 3) and Sections 6.3 to 6.5.

Block diagram
-------------

::

                      apb_clk                         aon_clk
   APB4 ---> arp_apb_if ==cmd FIFO==> arp_regs (+arp_irq) ------------------> irq_s_o, irq_ns_o
               ^  decode   <==rsp FIFO==  |  config, status, events, wake routing  <--- wake_i
               |                          v
               |           +-------- arp_pd_policy[d] <---> arp_dep_matrix
               |           |             |        |   raise / parents-ready / children-clear
               |           |             v        v
               |           |      arp_devch[d]   arp_pd_seq[d] <---> arp_inrush_arb (shared)
   devices <---+-- P/Q slots ------+      |        |  |  |
   bridges <--- arp_qch_combiner[b] <-----+        |  |  +--> lgc/ram segments, iso, save/restore
                                                   |  +-----> arp_rst_ctrl ----------> rst_no
                                                   +--------> arp_clk_ctrl <--> clock Q-Channels
                                                                  |
                                     output clock domains         v
                           ref_clk, pll_clk ---> arp_clk_gen[c]: mux, divider, gate ---> gclk_o

Units
-----

=============================  =================  ==================================================
Unit                           Clock              Function
=============================  =================  ==================================================
arp_apb_if                     apb_clk / aon_clk  APB4 slave, address-class decode, command and
                                                  response FIFOs (asynchronous, Gray-coded pointers)
arp_regs, arp_irq              aon_clk            dispatcher, registers, pipelined read mux,
                                                  interrupts, wake synchronizers and per-domain wake
                                                  masks
arp_pd_policy                  aon_clk            per domain: request queue, software and dynamic
                                                  mode, transition orchestration, rollback on deny
arp_devch                      aon_clk            per domain: device slots (P-Channel, Q-Channel,
                                                  absent) and bridge slots; expander and sequencer
                                                  modes
arp_qch_combiner               aon_clk            per bridge: N-to-1 Q-Channel fan-in
arp_dep_matrix                 aon_clk            parent/child table, raise, parents-ready,
                                                  children-clear, cycle check, closure
arp_pd_seq                     aon_clk            per domain: switch sequencer (PCSM), segments,
                                                  delays, isolation, retention, reset and clock
                                                  ordering, FAULT
arp_inrush_arb                 aon_clk            shared: weight-against-budget segment grants,
                                                  several per cycle (one per domain)
arp_clk_ctrl                   aon_clk            per clock: Q-Channel handshake, idle auto-gating,
                                                  source and divider control, domain clock requests
arp_clk_gen                    each output clock  per clock: glitch-free source mux, integer
                                                  divider, clock gate; crossings from and to aon_clk
arp_rst_ctrl                   aon_clk / targets  reset sources, staged release, release
                                                  synchronizers in each target clock, reset reason
arp_pll_mgr, arp_pll_regs      aon_clk            per PLL: enable, lock wait with retries, lock-loss
                                                  fallback and relock; PLL register range
arp_dvfs, arp_dvfs_regs        aon_clk            per DVFS domain: operating points,
                                                  voltage/frequency ordering, regulator handshake;
                                                  DVFS register range
arp_thermal, arp_therm_regs    aon_clk            sensors, averaging, thresholds, caps, emergency
                                                  sequence; thermal register range
arp_cluster, arp_cluster_regs  aon_clk            per cluster: last-man-down idle of a cluster
                                                  domain under its member domains; cluster register
                                                  range
=============================  =================  ==================================================

Configurations
--------------

One parameterized top, ``arp_pmu_top``; two parameter-only wrappers are the lint, synthesis and
layout tops.

=====================================================  ============  ============
Parameter                                              Phone         Bring-up
=====================================================  ============  ============
power domains ``NUM_PD``                               24            3
device slots per domain ``NUM_SLOT``                   4             2
gated output clocks ``NUM_CLK``                        64            8
PLLs ``NUM_PLL``                                       8             2
DVFS domains ``NUM_DVFS`` / points ``NUM_OPP``         4 / 16        1 / 4
thermal sensors ``NUM_SENSOR``                         8             2
reset domains ``NUM_RST``                              32            4
logic / RAM switch segments per domain                 4 / 2         2 / 1
policy request queue depth ``QDEPTH``                  4             2
bridges ``NUM_BRIDGE``, fan-in up to                   8, 4          2, 2
wake inputs ``NUM_WAKE``                               32            4
ring-oscillator monitors per DVFS domain ``NUM_ROSC``  2             1
busy inputs per DVFS domain ``NUM_BUSY``               4             2
clusters ``NUM_CLUSTER``, members ``NUM_MEMBER``       4 / 8         1 / 2
divider ratio                                          1 to 16       1 to 16
=====================================================  ============  ============

Static topology parameters (tables in the wrapper, each checked at elaboration):

- ``CLK_PD[c]``: power domain of gated clock c.
- ``CLK_DVFS[c]``: DVFS domain of clock c, or ``DVFS_NONE``.
- ``DVFS_PLL[k]``: the PLL of DVFS domain k.
- ``RST_PD[r]``, ``RST_CLK[r]``: power domain and target clock of reset domain r.
- ``BRIDGE_PD[b]``: bit mask of the domains joined by bridge b (2 to 4 domains).
- ``SLOT_TYPE_RST[d][s]``: reset value of the slot type register.

Phone: clock c belongs to domain c mod 24; clocks of domains 2k and 2k+1 (k < 4) form DVFS domain
k on PLL k; reset domain r belongs to domain r mod 24 and runs on clock r mod 24 (the first clock of
that domain); bridge b joins domains b and b+8, and for b < 4 also b+16; even slots reset to
Q-Channel and odd slots to P-Channel. Bring-up: clock c in domain c mod 3; DVFS domain 0 is domains
0 and 1 on PLL 0; reset domain r in domain r mod 3 on clock r mod 3; bridge b joins b and b+1; slot
0 Q-Channel, slot 1 P-Channel.

Everything a programmer may want to change at run time is a register (see :doc:`registers`).

Clock and reset domains
-----------------------

=========================  ============  ==================================================
Domain                     Frequency     Contents
=========================  ============  ==================================================
apb_clk, presetn_i         400 MHz       APB4 slave, write end of the command FIFO, read
                                         end of the response FIFO
aon_clk, por_ni            200 MHz       every other unit
each output clock          up to 625     source mux output, divider, gate, the reset
                           MHz           release synchronizers of the reset domains on it
ref_clk, each PLL output   12.5 to 625   the clock generators' mux enable chains and
                           MHz, or       source activity echo synchronizers
                           stopped
=========================  ============  ==================================================

``por_ni`` resets the whole block through ``arp_rst_sync`` (asynchronous assertion, release
synchronized to aon_clk) and, through a second ``arp_rst_sync``, the APB side in apb_clk.
``presetn_i`` resets only the APB side: it is synchronized into apb_clk and flushes the APB
slave's transfer state (a response owed to an abandoned transfer is dropped by its epoch); it is
the reset of no flop, and it does not touch the register FIFOs or any aon register (see
:doc:`uarch_regs`, "Resets"). Every control output is driven
from a flop; no input pin reaches an output pin through logic alone.

Crossings
---------

Every crossing goes through a cell of ``rtl/common`` (see :doc:`common`).

+--------------------------------------+--------------------+--------------------------------------+
| Signal                               | From -> to         | Cell                                 |
+======================================+====================+======================================+
| APB commands                         | apb -> aon         | arp_async_fifo                       |
+--------------------------------------+--------------------+--------------------------------------+
| register responses                   | aon -> apb         | arp_async_fifo                       |
+--------------------------------------+--------------------+--------------------------------------+
| por_ni                               | pin -> aon, apb    | arp_rst_sync                         |
+--------------------------------------+--------------------+--------------------------------------+
| presetn_i                            | pin -> apb         | arp_sync2 (in arp_apb_if)            |
+--------------------------------------+--------------------+--------------------------------------+
| wake_i                               | pin -> aon         | arp_sync2                            |
+--------------------------------------+--------------------+--------------------------------------+
| device PACCEPT, PDENY, PACTIVE,      | pin -> aon         | arp_sync2 (in arp_devch)             |
| QACCEPTn, QDENY, QACTIVE             |                    |                                      |
+--------------------------------------+--------------------+--------------------------------------+
| bridge QACCEPTn, QDENY, QACTIVE      | pin -> aon         | arp_sync2 (in arp_qch_combiner)      |
+--------------------------------------+--------------------+--------------------------------------+
| switch segment acknowledges          | pin -> aon         | arp_sync2 (in arp_pd_seq)            |
+--------------------------------------+--------------------+--------------------------------------+
| clock QACCEPTn, QDENY, QACTIVE       | pin -> aon         | arp_sync2 (in arp_clk_ctrl)          |
+--------------------------------------+--------------------+--------------------------------------+
| clock QACCEPTn                       | pin -> output clk  | arp_sync2 (in arp_clk_gen)           |
+--------------------------------------+--------------------+--------------------------------------+
| gate arm                             | aon -> output clk  | arp_sync2 (in arp_clk_gen)           |
+--------------------------------------+--------------------+--------------------------------------+
| mux source select                    | aon -> each source | arp_clk_mux enable chains (the       |
|                                      |                    | select is an aon register held       |
|                                      |                    | stable until the switch completes)   |
+--------------------------------------+--------------------+--------------------------------------+
| divider ratio                        | aon -> output clk  | arp_hs_cdc (in arp_clk_gen)          |
+--------------------------------------+--------------------+--------------------------------------+
| ratio-applied toggle, mux enables,   | output clk -> aon  | arp_sync2 (in arp_clk_gen)           |
| gate state                           |                    |                                      |
+--------------------------------------+--------------------+--------------------------------------+
| mux source enables                   | source i -> j      | arp_clk_mux internal arp_sync2       |
+--------------------------------------+--------------------+--------------------------------------+
| source activity ping and echo        | aon -> source ->   | arp_sync2, one each way per source   |
|                                      | aon                | (in arp_clk_gen)                     |
+--------------------------------------+--------------------+--------------------------------------+
| reset domain release                 | aon -> target clk  | arp_rst_sync (in arp_rst_ctrl)       |
+--------------------------------------+--------------------+--------------------------------------+
| reset release acknowledge            | target clk -> aon  | arp_rst_sync acknowledge output      |
+--------------------------------------+--------------------+--------------------------------------+
| warm_rst_ni, wdog_rst_ni             | pin -> aon         | arp_sync2 (in arp_rst_ctrl)          |
+--------------------------------------+--------------------+--------------------------------------+
| PLL lock, regulator and sensor ack   | pin -> aon         | arp_sync2 (in arp_pll_mgr, arp_dvfs, |
|                                      |                    | arp_thermal's sampler)               |
+--------------------------------------+--------------------+--------------------------------------+
| ring-oscillator monitor acknowledge  | pin -> aon         | arp_sync2 (in arp_avs)               |
+--------------------------------------+--------------------+--------------------------------------+
| busy inputs                          | pin -> aon         | arp_sync2 (in arp_dvfs_gov)          |
+--------------------------------------+--------------------+--------------------------------------+
| droop inputs                         | pin -> aon         | arp_sync2 (in arp_droop)             |
+--------------------------------------+--------------------+--------------------------------------+
| droop input, throttle enable and     | pin, aon -> mux    | arp_sync2 (in arp_clk_gen, one flop  |
| hold                                 | output clk         | pair per level)                      |
+--------------------------------------+--------------------+--------------------------------------+

Multi-bit values cross only under a handshake that holds them stable (``arp_hs_cdc`` and the
FIFOs). Sensor data and ring-oscillator counts are sampled only while their synchronized
acknowledge is high, when the sensor or monitor holds them stable.

Interfaces between units
------------------------

All inside aon_clk. Queues and command paths are valid/ready; unit-to-unit control is a four-phase
level request/acknowledge (the acknowledge follows the request's level; a request is not withdrawn
before it is acknowledged; result fields are valid while the acknowledge is high); events into the
interrupt block are single-cycle pulses. The structs are in ``arp_pkg``.

====================================  ==============================================================
Interface                             Content
====================================  ==============================================================
regs -> policy: ``arp_pol_push_t``    valid/ready push of a mode into the domain's queue
regs -> policy etc: ``arp_pd_cfg_t``  dynamic enable, floor, idle hysteresis, distributor mode,
                                      latency-critical bit, abort enable, weights, step delays
policy -> regs: ``arp_pd_sts_t``      settled mode, effective target, busy, fault, last result,
                                      queue level, clock-idle, fault step and code, raise,
                                      parents-ready, abort stage
policy -> regs: ``arp_pd_evt_t``      pulses: done, denied, fault, wake, aborted
cluster <-> policy                    ``need_on``, status and events of every domain in; hold and
                                      idle mode to the cluster domain (``clu_hold_i``,
                                      ``clu_mode_i``), level
policy <-> devch                      ``arp_devch_req_t`` {req, mode} / ``arp_devch_rsp_t`` {ack,
                                      denied}
policy <-> seq                        ``arp_seq_req_t`` {req, mode, cancel} / ``arp_seq_rsp_t``
                                      {ack, result, mode, fault, fault step, fault code, clear
                                      failed, abort stage}
policy <-> dep                        need_on, is_on -> raise, parents_ready, children_clear
seq <-> inrush arbiter                ``arp_arb_req_t`` {req, ram} / gnt, four-phase per domain
seq <-> clock controller              ``arp_clk_dom_req_t`` {state} / ``arp_clk_dom_rsp_t`` {state,
                                      denied, idle}; state match
seq <-> reset controller              rst_req / rst_ack per power domain, four-phase
clk_ctrl <-> clk_gen                  ``arp_clkgen_ctl_t`` / ``arp_clkgen_sts_t`` (aon side)
regs -> dep                           ``arp_dep_wr_t`` (valid/ready) / ``arp_dep_rsp_t`` (pulse)
regs <-> unit register files          ``arp_sub_req_t`` (wr, rd strobes) / ``arp_sub_rsp_t``
                                      (registered rdata, event pulses), one per unit range
regs -> devch, devch -> regs          DEVCH_TIMEOUT (level) / ``to_evt_o`` timeout pulses per slot
thermal -> policy                     ``arp_emg_pd_t`` {off per domain, retry interval}, level
PLL mgr, DVFS, thermal                the interface table of :doc:`units_pll_dvfs_thermal`
====================================  ==============================================================

The port list of every unit is the one connected in ``arp_pmu_top``; each unit's section gives the
behaviour behind it.

Ordering rules
--------------

- Quiescence comes first: no domain loses its clock or power while a device still has work. A
  domain leaving ON first quiesces every device and bridge slot (device channel controller), then
  its clocks are stopped through each clock's Q-Channel, then isolation, retention save, reset and
  the switch steps follow (:doc:`sequences`).
- Dependency rule: a domain is ON, or in a transition to or from ON, only while all its parents are
  ON (:doc:`units_power`).
- A policy request completes only after every step and delay is done; the acknowledge of each
  handshake is the completion.
