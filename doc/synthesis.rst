Synthesis and timing constraints
================================

``make synth`` (Phone, ``arp_pmu_phone``) and ``make synth CONFIG=bringup`` (``arp_pmu_bringup``)
run the stock OpenROAD flow for ASAP7 and then time the netlist. They are not part of the
per-change checks (``make lint test elab``). Each run needs the flow in ``$FLOW_HOME``; a missing
flow, a failed step, a missing report or a report line the summary cannot read fails the target.

Flow
----

- Settings: ``syn/config_phone.mk`` and ``syn/config_bringup.mk`` (design, file list,
  ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``, corners WC and BC, the slow corner WC
  for timing). The flow flattens the design and maps it with its own technology mapping step.
- Build folder: ``build/synth_<config>/`` (``synth.log``, ``sta.log``, and the flow's ``logs``,
  ``reports``, ``results``); ``SYN_CORES`` (default 2) sets the flow's thread count.
- Timing before placement: ``syn/sta_synth.tcl`` runs in the flow's own environment (its
  libraries and layer RC), at the slow corner, setup only, on data pins only: recovery and removal
  checks of the asynchronous resets are off, as the reset nets are not buffered before placement.
  It writes per capture clock the worst slack, the sum of negative slacks and the failing
  endpoint count, and the timer's constraint checks (unconstrained endpoints, clock pins with no
  clock or several clocks, inputs with no delay, combinational loops, generated clocks).
- Summary and check: ``syn/flow_report.py synth`` prints cell count, area, worst setup slack
  (WNS) and total negative slack (TNS) per clock group, the clock crossings (below) and the
  unconstrained endpoints. It fails on negative slack, on a clock crossing not bounded by a
  maximum delay, on an exception other than a false path on hold, on an unconstrained endpoint
  that the constraints do not name with a reason, on any other constraint-check finding
  (several clocks are accepted only on the flops of a clock generator and of the reset release
  synchronizers, whose per-source clocks are physically exclusive), on a missing report and on a
  line it cannot parse.

Constraints (``syn/constraints.sdc``)
-------------------------------------

Clocks (periods in ps): ``aon_clk`` 5000, ``apb_clk`` 2500, ``ref_clk`` and ``pll_clk_<p>`` 1600
(the output clocks' 625 MHz).

Output clock domains. For each clock generator ``g_clk[c]`` the constraints find two clock roots
in the flattened netlist: the cell driving the clock input of the divider's bypass gate (the source
mux output) and the cell driving the clock input of the output gate (the divider output), each
traced back through buffers and inverters; and the output port ``gclk_o[c]``, checked to be
driven by the generator's output gate. No clock is defined on them: every source clock
(``ref_clk``, ``pll_clk_<p>``) reaches the mux root by propagation through the mux, and the
divider root through the divider's bypass gate, that is at the divider's fastest ratio (ratio 1).
So every flop of the domain (divider, ratio crossing destination, gate enable logic and its
synchronizers, the reset release synchronizers of the reset domains on that clock) is timed in
every source clock at 625 MHz, the same paths that one divide-by-1 generated clock per source on
each root would time. Such generated clocks are not used because the layout flow's clock tree
synthesis takes the root net of every clock and refuses two clocks on one net ("Clock ...
overlaps a previous clock"); a layout run with them stopped there. The mux enable chains are on
the sources themselves.

Clock crossings. The clock families are asynchronous to each other: ``aon_clk``, ``apb_clk``, and
each source clock with the output clock domains it reaches through the generators. Every crossing
between them goes through a common synchronizer cell (two-flop synchronizer, reset synchronizer,
pulse synchronizer, handshake crossing, asynchronous FIFO, the mux enable chains), and each of
those cells needs a bounded delay on its crossing path: a synchronizer's latency, the handshake
crossing's held data (taken two destination edges after its request: the clock generators' ratio
into the 625 MHz mux clocks, the clock monitors' requests and counts) and the FIFO's entries (read
only after their pointer has passed the synchronizer) assume that the path into the destination
flops takes less than about one destination period. The exceptions, each with its reason in the
file:

- For every ordered pair of clocks of two families, ``set_max_delay -ignore_clock_latency -from
  [get_clocks A] -to [get_clocks B]`` of one period of B, the capturing clock: a datapath-only
  bound (launch and capture clock latencies left out, the capture flop's setup or recovery time
  counted; a falling-edge launch counts from its own edge). No clock groups and no false path on
  setup are set: the flow's timer, like the SDC standard, lets a false path (and clock groups,
  which it holds as false paths) win over any maximum delay whatever its scope, so either would
  cut the bound again.
- ``set_false_path -hold`` between the same pairs: hold is not a requirement of a synchronizer,
  whose first flop may go metastable by design and whose second flop resolves it.
- The Gray pointers of the APB slave's command and response FIFOs (the first flops of their
  pointer synchronizers, between ``apb_clk`` and ``aon_clk``): a maximum delay of one period of
  the faster of the two clocks, 2500 ps, from either clock (more specific than the pair's, so it
  takes precedence), so that the bits of one pointer are sampled within less than one period of
  either clock and the reading side sees the old or the new pointer, never a mix of two
  increments. The timer has no bus skew or ``set_max_skew`` check; a maximum delay bounds the
  skew between the bits, every minimum delay being above zero.
- Paths between two sources through one generator (a flop behind the mux timed in one source,
  captured by a flop behind the mux timed in another) do not exist in operation (the mux passes
  one source at a time). They fall under the same bound, which the same path meets in one
  source (every source has one period and one phase).

Ports. Maximum delays of 20 % of the period against the clock that launches or captures them:
APB inputs and outputs in ``apb_clk``; the reset domain outputs ``rst_no[r]`` in every source
clock (each reaches the divider output that clocks the reset domain's release synchronizer,
checked from that synchronizer's clock root); every other input and output in ``aon_clk``; the
clock inputs carry the clocks. Minimum delays, for hold at both corners:

- the APB bus (``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``, ``pstrb_i``,
  ``pprot_i``), synchronous to ``apb_clk``: 0, the bus taken to change at the clock edge at the
  pin (no hold budget of the SoC assumed);
- every other input is asynchronous (synchronized inside: the resets, wake, device, bridge, clock
  Q-Channel, PLL lock, regulator, sensor, monitor, busy, droop, sleep and debug inputs) or static
  (``dft_test_en_i``, set before the clocks run in test): ``set_false_path -hold`` from these
  inputs, for the synchronizers' reason above. Their maximum delay: to a first flop in
  ``aon_clk`` the port's ``aon_clk`` input delay and the clock period; to a first flop in another
  clock (``droop_i`` and ``clk_qacceptn_i`` in the source and output clocks, ``presetn_i`` in
  ``apb_clk``, the resets into the release synchronizers of the output clocks) the input has no
  clock relation to ``aon_clk``, so its path from the pin is bounded by one period of the
  capturing clock: a datapath-only maximum delay from the inputs to that clock that adds back the
  1000 ps input delay, which the timer counts in the path;
- every output: 0, a receiver with no hold budget of its own (every output leaves a flop).

Every data input is driven by ``BUFx2_ASAP7_75t_R`` (a moderate SoC driver) and every output drives
10 fF (about 50 um of signal wire at the platform's 0.17 fF per um and a few cell inputs at the
receiver). The clock inputs are the roots of the block's clock trees and get neither.
``gclk_o`` carries the gated output clocks themselves (the source clocks reach it through the
generator) and has no data delay: it is the one endpoint pattern the constraints name as
unconstrained, with that reason.

How the bounds were checked. The timing scripts write every crossing of the timed design
(``syn/sta_crossings.tcl``, ``sta_crossings.txt`` before placement and ``pnr_crossings.txt`` after
layout): for each ordered pair of clocks of two families, corner and check, every endpoint's worst
path launched by the first clock and captured by the second, its count, the worst slack and how
many of them are not bounded by a path delay exception; and the exceptions that can cut a path as
the timer holds them (written back by ``write_sdc``: ``sta_exceptions.txt``,
``pnr_exceptions.txt``). ``syn/flow_report.py`` fails on a crossing setup path without a maximum
delay, on any crossing hold path, on negative crossing slack, on a missing pair line, on any
false path, clock group or multicycle path other than a false path on hold, and, for the whole
block, if the APB crossings (``apb_clk`` to ``aon_clk`` and back) have no path. The report was
checked to fail on the constraints before this change (the clock groups: no crossing path, and the
``set_clock_groups`` exception reported). By hand, ``report_checks`` on the Bring-up netlist of the
flow's synthesis (slow corner, ideal clocks) showed each kind of crossing with its bound as
``max_delay`` in the path's required time: the command FIFO's write Gray pointer into
``u_wgray_sync`` (2500 ps), the command FIFO's entries into ``aon_clk`` flops (5000 ps), a clock
generator's enable chain from one source's falling-edge enable flop into another source's
synchronizer (1600 ps, from time 0 of the falling edge), its ratio crossing into the mux clock
(1600 ps), a clock monitor's count into ``aon_clk`` (5000 ps), ``droop_i`` and
``clk_qacceptn_i`` into the first flops in the source clocks (2600 ps: 1600 ps from the pin), and
that a hold path between two families is no longer found.

The constraints use only commands and collections of the flow's timer; they depend on the
instance names of the clock generator (``u_clk_gen``, ``u_div.u_byp_gate.u_icg``,
``u_gate.u_icg``) and of the reset controller's release synchronizers
(``u_rst_ctrl.g_rst[r].u_rst_sync.stage_q``), and stop with an error when one is not found.

Results
-------

Source: ``make synth`` (Phone) and ``make synth CONFIG=bringup`` (summary of ``syn/flow_report.py
synth``), slow corner, before placement, each run end to end (flow synthesis, timing, summary),
with the crossing bounds and port constraints above. Each summary passed: no negative setup slack,
every crossing endpoint path under its maximum delay, only false paths on hold among the
exceptions, only the named ``gclk_o`` endpoints unconstrained. WNS per clock group in ps (TNS 0 in
every group); a source clock's group also holds the output clock logic it reaches through the
generators.

=====================  ==================  ==================
Figure                 Phone               Bring-up
=====================  ==================  ==================
commit                 e179ba2             e179ba2
cells                  483,890             85,995
area (um^2)            73,186.5            12,658.8
aon_clk WNS            +1538.2             +2335.4
apb_clk WNS            +943.6              +921.3
PLL source WNS         +622.7              +614.8
``ref_clk`` WNS        +622.7              +614.8
crossing paths         204,369 (92 pairs)  2,835 (14 pairs)
unconstrained          64 ``gclk_o``       8 ``gclk_o``
run time               63 min              4 min
=====================  ==================  ==================

Phone, commit e179ba2: the RTL of the latest layout run and of the test command's run below, with
every feature after release 2.0 (statistics unit, trace buffer and its RAM macros, clock monitors,
droop throttle, stall bound), the inrush arbiter's several grants per cycle, the fault clear's
status and abandon and the cluster unit's judging after a rise of the enable; ``SYN_CORES=2``,
with the cluster unit's layout and the test command's run beside it for part of the time. The
flow's synthesis step took 51 minutes; a crossing path from one PLL source to another through a
clock generator is the worst of the source groups.

Bring-up, commit e179ba2: the RTL of the latest layout run and of the test command's run below
(``SYN_CORES=2``, beside ``make synth`` on Phone). Its worst aon_clk path is a crossing from
``apb_clk`` (78 such endpoint paths) under its maximum delay; the worst source-clock
path is a crossing from one PLL source to another through a clock generator under its 1600 ps
bound. The flattened timing of this run is the only timing of the paths between units and of
the top-level glue (the layout below times each unit alone). The Bring-up cell count decides how
the layout is run (whole block below 40,000 cells).

What was not run: hold timing and the fast corner before placement (the layout's timing covers
both on Bring-up, below), timing with propagated clocks of the Phone netlist.

Earlier ``make synth`` runs on Phone, each passed with TNS 0 in every group and only the 64 named
``gclk_o`` endpoints unconstrained (cells, area in um^2, WNS in ps):

=======  =======================================  =======  ========  =======  =======  =======
Commit   Main line                                Cells    um^2      aon_clk  apb_clk  sources
=======  =======================================  =======  ========  =======  =======  =======
98c459e  fault clear's status and abandon         484,325  73,106.0  +1577.5  +885.1   +622.2
7c54a72  inrush grants per cycle, later features  483,095  73,104.1  +1577.7  +1007.3  +599.4
7bea822  release 2.0's RTL, no later features     361,111  50,006.8  +2771.3  +871.3   +637.1
b2e42d1  policy unit split, DVFS request merge    360,289  49,927.6  +2621.5  +965.8   +637.2
d12e0c4  register block rework, ranges 9 to 11    361,703  50,060.0  +2733.8  +1038.6  +640.3
8febde2  next release's units, ranges 9-11 off    348,968  48,416.3  +2725.0  +1113.5  +640.3
f7e3b77  security split, AVS, governor, cluster   344,263  47,768.0  +2765.1  +1191.4  +637.2
=======  =======================================  =======  ========  =======  =======  =======

"sources" is the worst of ``ref_clk`` and the PLL sources. The runs took 20 to 85 minutes on this
machine, depending on its load, and 2 hours 18 minutes on 98c459e; on 8febde2 the units of ranges
9 to 11 saw no register write (their ranges not served), so the flow removed most of their logic.
Release 1.0's figures (225,972 cells on Phone, 34,247 on Bring-up) are superseded.

Cells per unit
--------------

``make synth-units CONFIG=bringup`` runs the flow's synthesis step of Bring-up with its
hierarchy kept (``SYNTH_HIERARCHICAL=1``, ``SYNTH_MINIMUM_KEEP_SIZE=0``: every module instance
kept, each reported with its own cells) into ``build/units_bringup/``, and ``syn/flow_report.py
units`` adds up each instance's cells and area by the ``rtl/`` folder of its module (a unit); an
instance of a common cell (``rtl/common``: synchronizers, the asynchronous FIFOs, clock gates and
muxes) counts in the unit that instantiates it. The reader checks that the instances add up to
the design's total. Nothing is optimized across a module boundary in this run (a constant or an
unused output of a unit stays), so the total is larger than that of the flattened synthesis of
``make synth`` and ``make pnr``: the table gives each unit's share, not the layout's cells.

Result of ``make synth-units CONFIG=bringup`` on commit 85e8896 of the main line (the cluster
idle units wired in), 309 module instances:

==========  =======  =========  =====
Unit        Cells    um^2       Share
==========  =======  =========  =====
regs        20,654   2,458.4    42.4%
clk         7,208    1,037.0    14.8%
thermal     4,702    610.8      9.6%
seq         4,448    530.9      9.1%
devch       2,693    366.1      5.5%
dvfs        2,029    263.6      4.2%
policy      1,994    264.9      4.1%
pll         1,945    268.8      4.0%
cluster     1,191    167.2      2.4%
inrush      1,190    156.3      2.4%
rst         275      36.5       0.6%
dep         235      31.6       0.5%
qch         157      22.9       0.3%
top         42       5.9        0.1%
total       48,763   6,220.8
==========  =======  =========  =====

regs is the APB slave with its command and response FIFOs, the interrupt controller, the
global, per-domain, clock and reset registers and the read mux; the register blocks of the PLL,
DVFS, thermal and cluster ranges count in their units. clk is the clock controller and the eight
clock generators; top is the wrapper and the top-level glue. The same table for Phone is
below, before and after the register block's rework (each run about 50 minutes here).

Result of ``make synth-units CONFIG=bringup`` on commit 0c3c413 (the main line with every unit of
the next release, before the security split's decided fixes, the sequencer's cancel and the
units of the release after the next), 322 module instances:

==========  =======  =========  =====
Unit        Cells    um^2       Share
==========  =======  =========  =====
regs        22,085   2,644.7    32.8%
energy      10,682   1,335.8    15.9%
dvfs        8,276    1,073.2    12.3%
clk         7,090    1,020.3    10.5%
thermal     4,730    613.6      7.0%
seq         4,455    535.3      6.6%
devch       2,812    379.8      4.2%
policy      2,029    267.0      3.0%
pll         2,008    276.1      3.0%
cluster     1,215    164.1      1.8%
inrush      1,175    155.2      1.7%
rst         272      36.7       0.4%
dep         230      31.0       0.3%
qch         156      22.8       0.2%
top         42       5.9        0.1%
total       67,257   8,561.4
==========  =======  =========  =====

The register block is the largest unit. It has since been reworked for area with no change of
function (the register microarchitecture's "Area" section: each register file selects its own
read word so the read mux has one stage-1 register fed by single words, the attribute check
decodes from address bit fields among the configured instances, storage only for what carries
information); the unit ranges' register files share the common ``arp_sub_rsp``, which counts in
each unit (so the unit ranges' owners, energy, thermal, dvfs and wkup among them, gain a few
cells each). A quick Yosys run of the block's two top modules while reworking it (the
microarchitecture gives the method) counted 15,438 cells before and 11,090 after on Bring-up.

``make synth-units`` before and after the rework, both configurations (before: commit 2433c0f,
the main line with the units of the release after the next wired in; after: commit b9953a7, that
line with the register block's rework and nothing else in RTL):

=========  ===============  ===============  ===============  ===============
Unit       Bring-up before  Bring-up after   Phone before     Phone after
=========  ===============  ===============  ===============  ===============
regs       22,486 (30.3%)   14,167 (21.4%)   94,640 (19.8%)   54,343 (12.4%)
total      74,286           66,257           477,428          438,659
=========  ===============  ===============  ===============  ===============

On Bring-up the register block lost 8,319 cells (37.0 %), the design 8,029 (10.8 %), area
2,670.5 to 1,907.9 um^2 for the block. On Phone it lost 40,297 cells (42.6 %), the design 38,769
(8.1 %), area 10,432.8 to 7,166.3 um^2 for the block; the register block went from the largest
unit of Phone to the fourth, after dvfs, energy and clk. The rest of the reworked block is mostly
storage of specified, read-back fields and the command FIFO (16 entries, specified), which the
rework left as it was.

Bring-up after the rework, per unit (``make synth-units CONFIG=bringup`` on b9953a7, 348 module
instances):

==========  =======  =========  =====
Unit        Cells    um^2       Share
==========  =======  =========  =====
regs        14,167   1,907.9    21.4%
energy      11,228   1,383.0    16.9%
dvfs        8,252    1,061.1    12.5%
clk         7,293    1,044.8    11.0%
thermal     4,963    633.7      7.5%
seq         4,859    580.7      7.3%
wkup        3,346    446.3      5.1%
devch       2,679    364.4      4.0%
policy      2,150    280.0      3.2%
pll         1,928    258.6      2.9%
sys         1,858    215.4      2.8%
cluster     1,388    175.9      2.1%
inrush      1,275    166.7      1.9%
rst         265      36.6       0.4%
dep         233      31.0       0.4%
dbg         159      19.6       0.2%
qch         159      23.0       0.2%
top         55       7.0        0.1%
total       66,257   8,635.7
==========  =======  =========  =====

Phone after the rework, per unit (``make synth-units CONFIG=phone`` on b9953a7, 2,718 module
instances):

==========  =======  =========  =====
Unit        Cells    um^2       Share
==========  =======  =========  =====
dvfs        75,123   9,385.8    17.1%
energy      73,520   9,188.3    16.8%
clk         72,907   10,260.1   16.6%
regs        54,343   7,166.3    12.4%
seq         40,179   4,782.4    9.2%
devch       32,032   4,514.8    7.3%
policy      18,158   2,377.6    4.1%
thermal     17,250   2,141.5    3.9%
inrush      11,897   1,557.4    2.7%
dep         10,123   1,316.2    2.3%
cluster     8,943    1,187.8    2.0%
sys         7,563    964.9      1.7%
pll         6,550    868.4      1.5%
wkup        6,078    804.2      1.4%
rst         1,753    219.2      0.4%
qch         1,152    134.4      0.3%
dbg         765      119.9      0.2%
top         323      40.8       0.1%
total       438,659  57,029.8
==========  =======  =========  =====

Layout and gate-level check
---------------------------

``make pnr`` lays out the smallest shipped configuration, Bring-up (``arp_pmu_bringup``), and then
runs ``make gate``; it fails if either fails. It is not part of the per-change checks and needs
the flow in ``$FLOW_HOME`` and slang. The flow's synthesis of the whole Bring-up block gave
85,995 cells (12,658.8 um^2) on commit e179ba2 (``make gate``, below), above the 40,000 cells up
to which the block is laid out whole, so ``make pnr`` lays it out unit by unit (``make
pnr-units``), every unit from one settings file and one constraints file, a repeated unit once.
``make pnr-flow`` lays out the whole block as before (its last result, release 1.0, at the end of
this section).

Units
~~~~~

``syn/pnr_units.py list`` elaborates ``arp_pmu_bringup`` with slang (its ``--ast-json`` dump) and
takes every module instance of ``arp_pmu_top``, inside its generate blocks too (the instances
below them are part of their unit), with the value of each of its parameters as the elaboration
gave it. Instances of one module with the same values are one elaboration (slang builds one body
for them) and one unit, laid out once: the three policy units, the three switch sequencers, the
eight clock generators, and the two reset synchronizers of the block's own resets. A module whose
instances get different values is one unit per set of values: the device channel controllers
(``BRG_MASK``, the bridges that touch the domain: ``2'b01``, ``2'b11``, ``2'b10``, units
``devch_0`` to ``devch_2`` after their domain) and the Q-Channel combiners (``PORT_MASK``:
``3'b011``, ``3'b110``, units ``qch_combiner_0`` and ``_1`` after their bridge) and the clock
frequency monitors (``HAS_FB``: ``1'b1`` for the two PLL monitors, unit ``clk_mon_0``; ``1'b0``
for the reference clock's, ``clk_mon_1``). 40 units. The elaboration reads the RAM macro's
simulation model (``dv/models/fakeram7_128x64.sv``) as the lint does, so that the trace buffer's
tiles elaborate; the flow takes the macro as a black box with its Liberty timing and LEF
(``ADDITIONAL_LIBS`` and ``ADDITIONAL_LEFS`` in ``syn/config_unit.mk``, as in the whole block's
settings).

Parameters. Every value goes to the flow as the sized literal of the elaboration
(``VERILOG_TOP_PARAMS``, which the flow hands to slang as ``-G name=value``; written per unit to
``build/pnr_units/<unit>/unit.mk``). That covers the topology tables (``CLK_PD``, ``CLK_DVFS``,
``DVFS_PLL``, ``RST_PD``, ``SLOT_TYPE_RST``, ``BRG_MASK``, ``PORT_MASK``) and the APB slave's
decode structure ``REG_CFG``: a packed array or packed structure is one integral value, so no
table is copied by hand and none can drift from the Bring-up wrapper. A type parameter would stop
the listing with an error (there is none).

================  ====================  ==========================================================
Unit              Module                Instances (Bring-up); parameters
================  ====================  ==========================================================
rst_sync          arp_rst_sync          ``u_aon_rst_sync``, ``u_apb_rst_sync``; STAGES 2
apb_if            arp_apb_if            ``u_apb_if``; REG_CFG (352 bits), CMD_DEPTH 16,
                                        RSP_DEPTH 2
regs              arp_regs              ``u_regs``; NUM_PD 3, NUM_SLOT 2, NUM_CLK 8, NUM_PLL 2,
                                        NUM_DVFS 1, NUM_SENSOR 2, NUM_RST 4, NUM_BRIDGE 2,
                                        NUM_WAKE 4, QDEPTH 2, NUM_WKUP_CMP 2, NUM_CLUSTER 1,
                                        SLOT_TYPE_RST, CLK_PD, RST_PD
dep_matrix        arp_dep_matrix        ``u_dep``; NUM_PD 3
pd_policy         arp_pd_policy         ``g_pd[0..2].u_policy``; QDEPTH 2
devch_0/1/2       arp_devch             ``g_pd[d].u_devch``; NUM_SLOT 2, NUM_BRIDGE 2, BRG_MASK
pd_seq            arp_pd_seq            ``g_pd[0..2].u_seq``; NUM_LGC_SEG 2, NUM_RAM_SEG 1
qch_combiner_0/1  arp_qch_combiner      ``g_brg[b].u_combiner``; NUM_PORT 3, PORT_MASK
inrush_arb        arp_inrush_arb        ``u_inrush``; NUM_PD 3
clk_ctrl          arp_clk_ctrl          ``u_clk_ctrl``; NUM_PD 3, NUM_CLK 8, NUM_PLL 2, NUM_DVFS 1,
                                        CLK_PD, CLK_DVFS, DVFS_PLL
clk_gen           arp_clk_gen           ``g_clk[0..7].u_clk_gen``; NUM_SRC 3
rst_ctrl          arp_rst_ctrl          ``u_rst_ctrl``; NUM_PD 3, NUM_RST 4, RST_PD, MIN_HOLD 32
pll_regs          arp_pll_regs          ``u_pll_regs``; NUM_PLL 2
pll_mgr           arp_pll_mgr           ``u_pll_mgr``; NUM_PLL 2
dvfs_regs         arp_dvfs_regs         ``u_dvfs_regs``; NUM_DVFS 1, NUM_OPP 4
dvfs_req_merge    arp_dvfs_req_merge    ``g_dvfs[0].u_req_merge``; none
dvfs              arp_dvfs              ``g_dvfs[0].u_dvfs``; NUM_OPP 4
avs               arp_avs               ``g_dvfs[0].u_avs``; NUM_OPP 4, NUM_ROSC 1
dvfs_gov          arp_dvfs_gov          ``g_dvfs[0].u_gov``; NUM_OPP 4, NUM_BUSY 2
avs_regs          arp_avs_regs          ``u_avs_regs``; NUM_DVFS 1, NUM_OPP 4, NUM_ROSC 1
dvfs_gov_regs     arp_dvfs_gov_regs     ``u_gov_regs``; NUM_DVFS 1, NUM_OPP 4
therm_regs        arp_therm_regs        ``u_therm_regs``; NUM_SENSOR 2, NUM_DVFS 1, NUM_PD 3,
                                        NUM_OPP 4
thermal           arp_thermal           ``u_thermal``; NUM_SENSOR 2, NUM_DVFS 1, NUM_PD 3,
                                        NUM_OPP 4
cluster_regs      arp_cluster_regs      ``u_cluster_regs``; NUM_PD 3, NUM_CLUSTER 1
cluster           arp_cluster           ``g_cluster[0].u_cluster``; NUM_PD 3, NUM_MEMBER 2
energy            arp_energy            ``u_energy``; NUM_PD 3, NUM_DVFS 1, NUM_OPP 4, NUM_CLK 8,
                                        CLK_PD, CLK_DVFS
wkup_timer        arp_wkup_timer        ``u_wkup``; NUM_WKUP_CMP 2, NUM_PD 3
wkup_regs         arp_wkup_regs         ``u_wkup_regs``; NUM_WKUP_CMP 2, NUM_PD 3
sys_regs          arp_sys_regs          ``u_sys_regs``; NUM_PD 3, NUM_DVFS 1, NUM_WAKE 4,
                                        NUM_WKUP_CMP 2, NUM_SYS_ROW 4
sys_state         arp_sys_state         ``u_sys_state``; NUM_PD 3, NUM_DVFS 1, NUM_OPP 4,
                                        NUM_WAKE 4, NUM_WKUP_CMP 2, NUM_SYS_ROW 4
dbg               arp_dbg               ``u_dbg``; NUM_PD 3
clkmon_regs       arp_clkmon_regs       ``u_clkmon_regs``; NUM_PLL 2
clk_mon_0/1       arp_clk_mon           ``g_clk_mon[0..1].u_clk_mon`` (HAS_FB 1), ``u_ref_clk_mon``
                                        (HAS_FB 0)
droop             arp_droop             ``g_dvfs[0].u_droop``; none
stats             arp_stats             ``u_stats``; NUM_PD 3
trace             arp_trace             ``u_trace``; NUM_PD 3, NUM_DVFS 1, NUM_PLL 2,
                                        NUM_SENSOR 2, DEPTH 128
================  ====================  ==========================================================

The glue of ``arp_pmu_top`` itself (wiring, the cluster hold merge, the settled-OFF terms of the
thermal manager, the relock request select, a few gates) belongs to no unit and is not laid out
on its own; the flattened timing of ``make synth CONFIG=bringup`` (before placement) covers it
with the paths between units.

Unit constraints (``syn/constraints_unit.sdc``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One file for every unit: clocks on whichever of the unit's clock ports exist, at the whole
block's periods (ps):

- ``aon_clk_i``: ``aon_clk`` 5000; ``apb_clk_i``: ``apb_clk`` 2500;
- the clock generator's ``src_clk_i[s]``: ``ref_clk`` (s = 0) and ``pll_clk_<p>`` (s = 1 + p),
  1600 each; its flops behind the mux are timed in every source, as in the whole block;
- the reset controller's ``tgt_clk_i[r]``: ``tgt_clk_<r>`` 1600, the divider output of the reset
  domain's clock generator at its fastest ratio;
- the reset synchronizer cell's ``clk_i`` and ``ack_clk_i``: one clock on both, ``apb_clk``
  2500. In the block one instance has aon_clk and the other apb_clk, the same clock on both ports
  each time; the faster of the two uses is laid out.

- the clock frequency monitor's ``mon_clk_i``: ``mon_clk`` 1600, the monitored PLL output or
  reference clock.

Clock crossings, as in the whole block: for every ordered pair of clocks of two families
(``aon_clk``, ``apb_clk``, each source clock, ``mon_clk``, and the reset controller's target
clocks as one family) a datapath-only maximum delay of one period of the capturing clock and a
false path on hold; the Gray pointers of the APB slave's FIFOs within 2500 ps; no clock groups and
no false path on setup. The reset controller's target clocks are one family among themselves,
asynchronous to ``aon_clk`` (their release synchronizers take the reset from aon_clk through the
reset synchronizer cell): in the block each is a divider output that every source reaches, and
two of them on one source are timed against each other; here they always are (same period and
phase), which is no weaker.

Ports. Each data port is timed against one clock: the APB side of the APB slave (the bus,
``presetn_i``, ``apb_rst_ni``) in ``apb_clk``; the reset controller's ``rst_no[r]`` in
``tgt_clk_<r>``, the clock of the release synchronizer that drives it; every other port of a unit
with ``aon_clk_i`` in ``aon_clk``, and the ports of the reset synchronizer cell in its clock. The
clock generator's ``clk_o`` and ``clk_free_o`` carry clocks and get no delay; they are the two
unconstrained endpoint patterns the constraints name, with their reason.

Port budget (maximum delays), the same on every port: input delay 30 % of the period of the port's
clock, which stands for the sending unit's clock-to-output, its logic after its flop and the wire
between the two units; output delay 30 %, for the wire, the receiving unit's logic before its flop
and that flop's setup. A unit so has 70 % of the period for a path from an input or to an output
and 40 % for a path from an input straight to an output. An input whose path ends at a flop of
another clock family (a crossing into the unit: the clock generator's ratio, gate arm, QACCEPTn
and droop inputs in the source and output clocks, the reset controller's requests in the target
clocks, the clock monitor's enable and request in ``mon_clk``) keeps 70 % of the capturing clock's
period from the pin: a datapath-only maximum delay from the inputs of one clock to the other
clock that adds back the inputs' delay, which the timer counts in the path. The budget bounds
each unit alone: it does not prove a path through two units (two halves of 70 % each would not fit
one period); those paths are timed only by the flattened timing before placement of ``make synth
CONFIG=bringup``.

Minimum delays (hold), 0 on every port: between two units of one clock the sender's flop may
change its output at the clock edge and the receiver's flop may need its data at the edge, no
hold budget being assumed on either side. The input delays of a clock (maximum and minimum) are
taken from that clock's arrival at one of the unit's own registers (``set_input_delay
-reference_pin``, the clock pin of the first register ``all_registers -clock_pins`` gives; before
the clock tree exists that arrival is ideal, the port's): in the block the sending unit hangs on the
same clock tree, so its edge is no earlier than a flop's of the tree. This assumes a balanced tree:
the skew between the two units' flops is not budgeted. A unit with no register on a clock keeps the
port as the reference. With the delays taken at the port instead (the sender's clock latency
counted as none) the flow's hold repair at the clock tree stage reached its buffer limit
(RSZ-0060) in ``clk_ctrl``, ``pd_policy``, ``cluster_regs``, ``dvfs_gov_regs`` and ``sys_regs``.
An input that reaches the first flop of a synchronizer (the first flop of
``arp_sync2``, the release chain of ``arp_rst_sync``) is asynchronous in the block (a pin
synchronized inside, or a level from another clock): hold and removal there are not requirements,
and the constraints set a false path on hold from every input to those flops (found by their
instance names ``meta_q`` and ``stage_q``).

Every data input is driven by ``BUFx2_ASAP7_75t_R`` (about the strength of the neighbouring unit's
flop or gate) and every output drives 5 fF (about 20 um of signal wire at the platform's 0.17 fF
per um and a few cell inputs of the neighbouring unit); the clock inputs get neither.

Flow, timing and checks
~~~~~~~~~~~~~~~~~~~~~~~

- Settings: ``syn/config_unit.mk`` with ``UNIT=<unit>`` reads the unit's module and parameters
  (``unit.mk``) and otherwise takes the whole block's settings (``syn/config_bringup.mk``): the
  file list of the block without the wrappers, slang, ``-noabc``, corners WC and BC, core
  utilization 40 %, placement density 0.55, hold repair 20 ps above zero (a margin for the
  parasitics of detailed routing), the flow's per-stage metric reports skipped. One exception: a
  unit whose pins need a longer die perimeter than a 40 % die has gets a lower utilization
  (``layout.mk``, written after its synthesis): the pin placer offers about one position per
  0.096 um of perimeter (2,088 on 206.4 um, measured when the register block's 3,131 pins did
  not fit a 40 % die), so the die is made square with 0.12 um of perimeter per pin.
- ``syn/pnr_units.py run`` (``make pnr-units``) lays out each unit from scratch (its earlier
  results removed) into ``build/pnr_units/<unit>/`` (``synth.log``, ``flow.log``, ``sta.log``,
  ``report.txt``; the whole run in ``run.log``): the flow from synthesis through floorplan,
  placement, clock tree synthesis, global and detailed routing to the final stage, then
  ``syn/sta_final.tcl``, then ``syn/flow_report.py pnr --unit``. ``PNR_CORES`` (default 4) bounds
  the flow threads of all units together: a synthesis takes one thread, a layout one, or two
  above 5,000 cells (``PNR_BIG_CELLS``); the largest elaborations are synthesized first, and a
  unit is laid out as soon as it is synthesized, the largest first. A layout that does not fit
  the threads left holds back the smaller layouts and new syntheses, unless a layout of two
  threads is running: the waiting layout gets its threads when it ends, and the threads left
  meanwhile take the next layouts that fit and syntheses. ``PNR_UNITS=<unit ...>`` runs only
  those. It prints one line per unit and step, then every unit's report, and fails if
  any unit failed a step or a check. ``pnr_units.py check <build> <unit ...>`` runs the timing,
  routing check and report alone, for a unit whose flow completed after its run was stopped.
- Timing and routing check: ``syn/sta_final.tcl`` runs in the flow's environment on the routed
  design (``6_final.odb``, the flow's final constraints, parasitics extracted by the flow's
  final stage, propagated clocks) at both corners of the flow, WC (slow) and BC (fast), setup
  and hold, recovery and removal of the asynchronous resets included. It writes per corner,
  check and capture clock the worst slack, the sum of negative slacks and the failing endpoint
  count, the cell count and area, the signal nets without routing (with the flow's own
  ``design_is_routed``) and the timer's constraint checks.
- Summary: ``syn/flow_report.py pnr`` prints cells and area after synthesis and after layout, the
  utilization, the routed nets, the detailed router's DRC violations (its last iteration in the
  log and its report), WNS and TNS per corner, check and clock group, and the clock crossings per
  corner. It fails on an unrouted net, on a DRC violation, on negative setup or hold slack at
  either corner, on a crossing setup path without a maximum delay or a crossing hold path, on an
  exception other than a false path on hold, on an unconstrained
  endpoint that the constraints do not name, on any other constraint-check finding, on a missing
  report and on a line it cannot parse. With ``--unit`` (a unit of ``make pnr-units``) every
  clock of the unit's constraints must have setup and hold timing at both corners, and several
  clocks on one register clock pin are accepted only in the clock generator unit (its flops
  behind the mux, one source at a time).

Clock definitions and the clock tree. The flow's clock tree synthesis takes the root net of every
clock of the constraints and stops when two clocks share one ("Clock ... overlaps a previous
clock"). A first layout run, with one generated clock per source on each generator's mux and
divider roots, stopped there. The constraints therefore define no clock on those roots (nor on
``gclk_o``): the source clocks reach every flop of an output clock domain by propagation through
the mux and the divider's bypass gate, which is the timing the divide-by-1 clocks expressed
(ratio 1, 625 MHz); the sources stay asynchronous to each other, so no path between two sources
through one generator is timed.

``make gate`` (also run by ``make pnr``) simulates the Bring-up netlist of the flow's synthesis of
the whole block (``build/pnr_bringup/results/.../1_2_yosys.v``, the same settings as ``make
pnr-flow``; the flow's synthesis step runs first if the netlist is missing or out of date) in Icarus
Verilog with the platform's standard-cell Verilog models (``asap7sc7p5t_*_RVT_TT`` AO, OA, SIMPLE,
INVBUF and SEQ), bench ``dv/gate/arp_gate_tb.sv``, log ``build/pnr_bringup/gate/sim.log``. The cell
models are functional: their timing checks and path delays are not enabled, so the run checks logic
and reset behaviour, not timing. Every flop and latch starts unknown (no initial value anywhere);
the pins are driven from time zero, the clocks at 200, 400 and 625 MHz with unrelated phases, and
simple models answer every handshake after a few ns (switch segments, device Q-Channel and P-Channel
slots, bridges, clock Q-Channels with QACTIVE high, PLL lock, regulator, sensors, ring-oscillator
monitors with a constant count); the busy levels, the system sleep request and the debug power-up
requests are held low. Checks, each an error that fails the run:

- with ``por_ni`` and ``presetn_i`` low, every output equals its reset value of the top-level
  port table (:doc:`integration`), ``gclk_o`` low;
- from two aon_clk cycles after the release of both resets to the end, no output bit is unknown
  at any aon_clk edge, and 100 cycles after the release every output still holds its reset
  value;
- a directed top-level sequence with expected values from :doc:`registers`, :doc:`sequences` and
  :doc:`architecture`: ID, CONFIG0 and CONFIG1 of the Bring-up configuration, the reset values of
  INRUSH_BUDGET, ACK_TIMEOUT and RST_REASON (power-on), PSLVERR on an unmapped address, an IRQ_EN
  write read back; then domain 0 to ON and back to OFF through PD_REQ, each request ending with
  the DONE interrupt, PD_STATUS (settled mode, target, not busy, no fault, result DONE) and
  PD_DONE read and cleared, and ``irq_s_o`` falling after the clear; after each request the pins of
  domain 0 (switch and retention controls, segment enables, isolation, save and restore, device
  QREQn, PSTATE and PREQ, the QREQn of its clocks 0, 3 and 6, its reset domains 0 and 3), those
  of domains 1 and 2 (unchanged, OFF), RST_STATUS, CLK_STATUS of clock 0 and the edges of
  ``gclk_o[0]`` (running at the reference clock in ON, none in OFF); on every aon_clk edge of the
  sequence the step order at the pins (isolation off only with every segment on and both reset
  domains released, device QREQn high only with isolation off, a segment off only with
  isolation on and reset asserted, the clocks' QREQn high only with the logic segments on).

The bench was checked to fail on a planted error in a copy (a wrong PSTATE value expected; an
unknown ``dft_test_en_i``, which leaves the clock gates and outputs unknown).

Result of ``make pnr``
~~~~~~~~~~~~~~~~~~~~~~

``make pnr PNR_CORES=5`` on commit c1a9ee8 (the constraints and flow files of the test command's
run and of ``make synth`` above, and their RTL but for the two units below), one command: ``make
pnr-units`` laid out all 40 units from one settings file and one constraints file (the input
delays from a register's clock arrival, as described above) in 3 hours 39 minutes, then ``make
gate`` passed (below); 3 hours 46 minutes in all, with ``make synth`` on Phone and simulations
beside it (load average 7 to 18 on 8 cores). Every unit passed ``syn/flow_report.py pnr --unit``:
every net routed, no router DRC violation, no negative setup or hold slack at WC or BC, no
crossing path without its maximum delay and no crossing hold path, no unconstrained endpoint but
the clock generator's two named ones, only false paths on hold among the exceptions. Cells after
synthesis and after layout (clock tree, buffers and hold repair; tap, end cap and filler cells not
counted), the area of the routed cells in um^2, signal nets (none without routing in any row),
router DRC violations, the worst slack in ps per clock, check and corner (TNS 0 and no failing
endpoint in every row; recovery and removal in the setup and hold columns; Set and Hld: setup and
hold), and the layout's minutes. The rows ``pd_policy`` and ``pd_seq`` are from a later run of
the same target on commit 98c459e, whose RTL differs from c1a9ee8 in those two units (the fault
clear's status and abandon) and in two comments of the shared package: ``make pnr
PNR_UNITS="pd_policy pd_seq" PNR_CORES=4`` laid out the two units with the same settings and
constraints (17 minutes, both passed the same checks). The row ``cluster`` is from a run on
commit e179ba2, whose RTL differs from 98c459e in the cluster unit alone (its judging after a rise
of the enable) and in one comment of the policy unit: ``make pnr PNR_UNITS="cluster" PNR_CORES=4``
laid it out with the same settings and constraints (4.7 minutes, passed the same checks) and
then ran ``make gate`` (passed, below). The other 37 units were not laid out again: their sources
are those of c1a9ee8 but for the two comments.

  ============== ====== ====== ======= ====== === ========= ======= ======= ====== ====== ====
  Unit           Cells  Routed um^2    Nets   DRC Clock     Set WC  Set BC  Hld WC Hld BC Min
  ============== ====== ====== ======= ====== === ========= ======= ======= ====== ====== ====
  apb_if         6,452  7,679  1035.5  7,733  0   aon_clk   735.6   878.6   53.9   21.9   31
                                                  apb_clk   843.1   1340.4  48.0   18.2
  avs            2,611  3,182  372.3   3,500  0   aon_clk   2566.7  3071.4  46.0   19.3   22
  avs_regs       1,783  2,474  291.3   2,578  0   aon_clk   2796.1  3173.9  48.4   21.0   20
  clk_ctrl       2,873  3,703  470.0   3,893  0   aon_clk   1392.1  1717.4  42.9   19.4   18
  clk_gen        666    871    116.8   879    0   aon_clk   2983.4  3264.5  38.7   18.6   16
                                                  pll_clk_0 727.4   754.5   66.3   30.3
                                                  pll_clk_1 685.7   754.4   66.3   30.3
                                                  ref_clk   723.7   753.9   66.3   30.3
  clk_mon_0      947    1,193  156.4   1,250  0   aon_clk   1828.6  1918.1  40.0   19.8   10
                                                  mon_clk   697.2   927.1   67.6   30.6
  clk_mon_1      885    1,135  150.5   1,193  0   aon_clk   1802.3  1906.1  52.4   26.5   18
                                                  mon_clk   685.5   913.0   67.9   30.5
  clkmon_regs    1,415  1,921  221.4   2,051  0   aon_clk   1746.1  1876.9  33.1   16.3   13
  cluster        696    872    103.8   1,052  0   aon_clk   1331.8  1694.2  39.7   19.2   4
  cluster_regs   726    1,029  117.2   1,181  0   aon_clk   1265.1  1665.0  42.8   18.7   8
  dbg            152    239    24.6    381    0   aon_clk   3226.4  3379.2  39.2   19.8   5
  dep_matrix     240    320    38.7    363    0   aon_clk   3080.4  3306.3  39.8   17.3   6
  devch_0        698    864    109.9   907    0   aon_clk   2860.3  3209.1  38.3   19.5   16
  devch_1        745    915    118.0   950    0   aon_clk   2828.7  3192.7  36.6   15.7   8
  devch_2        736    893    112.9   936    0   aon_clk   2854.7  3201.2  40.9   19.2   11
  droop          304    418    52.5    435    0   aon_clk   1770.2  1899.4  38.8   19.1   5
  dvfs           1,168  1,369  153.8   1,501  0   aon_clk   1154.6  1614.7  49.6   21.4   21
  dvfs_gov       1,116  1,413  166.2   1,467  0   aon_clk   1690.5  1859.3  37.3   17.1   11
  dvfs_gov_regs  595    919    100.4   1,057  0   aon_clk   3046.4  3290.8  41.2   18.7   8
  dvfs_regs      966    1,445  167.5   1,540  0   aon_clk   2869.4  3217.8  41.0   18.2   12
  dvfs_req_merge 38     67     7.8     78     0   aon_clk   1738.2  1877.4  44.6   19.3   4
  energy         9,033  9,928  1289.8  10,097 0   aon_clk   1527.1  1770.3  31.2   19.3   31
  inrush_arb     4,639  4,614  537.7   4,687  0   aon_clk   1325.7  2516.2  34.5   15.2   50
  pd_policy      765    953    113.4   1,171  0   aon_clk   1369.1  1711.5  42.9   19.5   10
  pd_seq         1,495  1,780  201.2   1,928  0   aon_clk   1047.3  1565.5  42.0   18.2   16
  pll_mgr        1,248  1,547  191.1   1,612  0   aon_clk   1657.0  1840.3  28.4   16.4   14
  pll_regs       537    853    95.8    948    0   aon_clk   3001.6  3276.6  42.8   19.4   8
  qch_combiner_0 71     107    14.4    114    0   aon_clk   3231.5  3377.8  52.2   26.1   6
  qch_combiner_1 74     109    14.4    116    0   aon_clk   3228.8  3379.1  40.6   19.6   6
  regs           8,569  11,159 1314.9  12,849 0   aon_clk   1068.3  1548.8  39.8   13.2   63
  rst_ctrl       253    360    43.0    388    0   aon_clk   2947.9  3249.8  41.5   19.2   8
                                                  tgt_clk_0 371.0   515.6   67.8   30.9
                                                  tgt_clk_1 369.9   514.9   69.0   30.9
                                                  tgt_clk_2 371.9   515.8   67.7   30.8
                                                  tgt_clk_3 368.8   514.4   67.8   30.9
  rst_sync       12     30     3.7     35     0   apb_clk   822.1   914.5   52.8   22.6   4
  stats          18,291 19,773 2974.6  19,737 0   aon_clk   1741.5  2676.9  40.8   15.6   86
  sys_regs       1,217  1,590  151.4   1,709  0   aon_clk   1714.1  1869.0  36.1   14.9   12
  sys_state      609    878    100.7   1,505  0   aon_clk   2737.1  3158.1  43.9   22.2   9
  therm_regs     1,655  2,243  270.6   2,330  0   aon_clk   2808.4  3187.0  36.8   17.1   22
  thermal        3,121  3,442  410.2   3,647  0   aon_clk   1854.7  1926.9  45.0   19.3   38
  trace          6,328  6,945  1390.6  7,463  0   aon_clk   2292.3  2951.8  47.6   18.9   38
  wkup_regs      1,995  2,771  319.9   3,007  0   aon_clk   1771.9  1889.7  42.4   18.4   19
  wkup_timer     1,433  1,826  220.5   2,086  0   aon_clk   1073.5  1576.1  41.5   15.9   14
  ============== ====== ====== ======= ====== === ========= ======= ======= ====== ====== ====

The worst setup slack of all units is the reset controller's +368.8 ps at WC in ``tgt_clk_3``
(1600 ps), the worst hold slack the register block's +13.2 ps at BC. The units with clock
crossings: ``apb_if`` (112 crossing endpoint paths at each corner, the command FIFO's Gray
pointers and entries among them, worst crossing slack +1871.8 ps at WC), ``clk_gen`` (810 paths in
12 ordered clock pairs, worst +685.7 ps at WC), ``clk_mon_0`` and ``clk_mon_1`` (``aon_clk`` and
``mon_clk``) and ``rst_ctrl`` (16 paths, worst +368.8 ps); every one under its maximum delay, no
crossing hold path. Earlier layouts of these units (in several runs and with the input delays at
the port for some of them) are superseded by this run.

Gate-level check
~~~~~~~~~~~~~~~~

``make gate`` in the ``make pnr`` run on commit e179ba2 above: the flow's synthesis of the whole
block gave 85,995 cells and 12,658.8 um^2 (``build/pnr_bringup/reports/.../synth_stat.txt``); in
Icarus from X every control output was at its reset value in reset, every output known and at its
reset value 100 cycles after reset, the DONE interrupt came 39 aon_clk cycles after the PD_REQ
write to ON and 40 after the write to OFF, every check of the directed sequence held: PASS.

What was not run: a simulation of a routed netlist (clock tree and hold buffers) and any
simulation with cell delays; the timing of the paths between units and of the top-level glue
after placement (the units are timed alone, against their port budgets; the flattened timing of
``make synth CONFIG=bringup`` before placement covers them, on e179ba2 above); the Phone layout
(outside the requirement).

Whole-block layout of release 1.0 (``make pnr-flow``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the layout went unit by unit, ``make pnr`` laid out the whole block with ``make pnr-flow``
(``syn/config_bringup.mk``, ``syn/constraints.sdc``, ``build/pnr_bringup/``; the same timing and
checks; flow settings as for the units, core utilization 40 %).

``make pnr`` (``PNR_CORES=4``) passed on commit 7bb4ae9 of the main line (the fault clear
interrupts; none of the next release's units): layout, timing and routing check, summary and
``make gate``. It took about 2 hours on this 8-core machine while other builds shared it (detailed
routing 102 minutes; peak memory 12.6 GB). What it printed:

- cells and area: 34,088 cells and 4,805.0 um^2 after synthesis; routed design 39,450 cells
  (clock tree and repair buffers included) and 57,774 tap, end cap and filler cells; 5,302.0 um^2
  of cells (fillers not counted) in a core of 11,981.0 um^2: utilization 44.3 %;
- routing: 39,343 signal nets, 39,331 of two or more pins, none without routing (the flow's
  check: routed); router DRC violations 0 (last iteration of the detailed router, its report
  and the flow's metric); wire length 158,625 um;
- timing of the routed design (propagated clocks, extracted parasitics), WNS in ps, TNS 0 and no
  failing endpoint in every row:

  ========  ======  =======  =======  =========  =========  =======
  Check     Corner  aon_clk  apb_clk  pll_clk_0  pll_clk_1  ref_clk
  ========  ======  =======  =======  =========  =========  =======
  setup     WC      3074.0   1187.9   415.5      694.9      681.2
  setup     BC      3580.3   1644.9   601.7      752.9      757.7
  hold      WC      59.5     66.9     66.3       66.3       66.3
  hold      BC      22.3     28.6     30.2       30.2       30.2
  ========  ======  =======  =======  =========  =========  =======

  Recovery and removal of the asynchronous resets are in the setup and hold rows. The source
  clocks' rows include the output clock logic they reach through the generators;
- constraint checks: 8 unconstrained endpoints, all ``gclk_o`` (named by the constraints with
  their reason), 328 register clock pins with several clocks, all in the output clock domains
  (per-source clocks, one source at a time), no other finding;
- ``make gate`` on the netlist of that synthesis: every control output at its reset value in
  reset, every output known and at its reset value 100 cycles after reset, the DONE interrupt 39
  aon_clk cycles after the PD_REQ write to ON and 40 after the write to OFF; PASS.

``syn/flow_report.py pnr`` read the same reports again with the same figures and verdict.

What was not run: a simulation of the routed netlist (clock tree and hold buffers) and any
simulation with cell delays; the Phone layout (outside the requirement).

