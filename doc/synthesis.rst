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
- Summary and check: ``syn/synth_report.py`` prints cell count, area, worst setup slack (WNS) and
  total negative slack (TNS) per clock group and the unconstrained endpoints. It fails on negative
  slack, on an unconstrained endpoint that the constraints do not name with a reason, on any
  other constraint-check finding (several clocks are accepted only on the flops of a clock
  generator and of the reset release synchronizers, whose per-source clocks are physically
  exclusive), on a missing report and on a line it cannot parse.

Constraints (``syn/constraints.sdc``)
-------------------------------------

Clocks (periods in ps): ``aon_clk`` 5000, ``apb_clk`` 2500, ``ref_clk`` and ``pll_clk_<p>`` 1600
(the output clocks' 625 MHz).

Output clock domains. For each clock generator ``g_clk[c]`` the constraints find two clock roots
in the flattened netlist: the cell driving the clock input of the divider's bypass gate (the source
mux output) and the cell driving the clock input of the output gate (the divider output), each
traced back through buffers and inverters. On the mux root one generated clock per source,
``gclk<c>_mux_<source>``, divide-by-1 of that source; on the divider root one per source,
``gclk<c>_div_<source>``, divide-by-1 of the mux clock, that is the divider at its fastest ratio
(ratio 1, the bypass). So every flop of the domain (divider, ratio crossing destination, gate
enable logic and its synchronizers, the reset release synchronizers of the reset domains on that
clock) is timed at 625 MHz. The mux enable chains are on the sources themselves.

Exceptions, each with its reason in the file:

- per generator, ``set_clock_groups -physically_exclusive`` over its per-source clock pairs: the
  mux passes one source at a time;
- ``set_clock_groups -asynchronous`` between ``aon_clk``, ``apb_clk`` and each source with every
  output clock generated from it: every crossing between them goes through a common
  synchronizer cell.

Ports: 20 % of the period against the clock that launches or captures them. APB inputs and
outputs in ``apb_clk``; the reset domain outputs ``rst_no[r]`` in the divider output clocks of the
generator whose divider output clocks the reset domain's release synchronizer (found from that
synchronizer's clock root); every other input and output in ``aon_clk`` (the asynchronous inputs
have no clock of their own; ``aon_clk`` bounds their path to the first synchronizer flop); the
clock inputs carry the clocks. ``gclk_o`` carries the gated output clocks themselves and has no
data delay: it is the one endpoint pattern the constraints name as unconstrained, with that
reason.

The constraints use only commands and collections of the flow's timer; they depend on the
instance names of the clock generator (``u_clk_gen``, ``u_div.u_byp_gate.u_icg``,
``u_gate.u_icg``) and of the reset controller's release synchronizers
(``u_rst_ctrl.g_rst[r].u_rst_sync.stage_q``), and stop with an error when one is not found.

Results
-------

Source: ``make synth`` and ``make synth CONFIG=bringup`` (summary of ``syn/synth_report.py``),
slow corner, before placement. WNS and TNS in ps, per clock group: ``aon_clk``, ``apb_clk``, each
source alone (its mux enable chains; every source clock has the same figures) and the output
clocks generated from the sources (again the same for every source).

First run: Phone netlist of the design as it was before the PLL manager, DVFS controller and
thermal manager existed and before the clock generator's forced-release and power-on changes
(the flow's synthesis run from that version, timed with these constraints); Bring-up netlist of
the design with those clock generator changes, still without the three units. The Phone netlist
of the first run was also timed with these constraints after the flow's synthesis of that
version; a full ``make synth`` of Phone on the main line between the two runs was stopped to
leave the machine to the second run.

=====================  ==============  =============
Figure                 Phone           Bring-up
=====================  ==============  =============
cells                  171,214         24,092
area (um^2)            24,413.4        3,408.6
aon_clk WNS / TNS      2796.4 / 0      3778.6 / 0
apb_clk WNS / TNS      1409.2 / 0      1434.5 / 0
source clock WNS/TNS   670.8 / 0       670.8 / 0
output clocks WNS/TNS  1034.0 / 0      1048.6 / 0
unconstrained          64 (``gclk_o``  8 (``gclk_o``
endpoints              named)          named)
=====================  ==============  =============

The Bring-up cell count decides how the layout is run (whole block below 40,000 cells).

Early check of the PLL manager, DVFS controller and thermal manager before they were wired into
the top level: each unit alone, with the Phone parameters, through the same flow and timing at the
slow corner, ``aon_clk`` only and 20 % delays on every port, in a scratch setup outside the
repository (not a make target). Cells and worst setup slack (ps): ``arp_dvfs`` (16 operating
points) 2,419, +2458.8; ``arp_pll_mgr`` (8 PLLs) 4,691, +2854.4; ``arp_thermal`` (8 sensors, 4
DVFS domains, 24 power domains, 16 operating points) 9,429, +2895.9; their register blocks
``arp_dvfs_regs`` 9,384, +3506.4; ``arp_therm_regs`` 4,303, +3602.8; ``arp_pll_regs`` 1,332,
+3679.1. No path of these units fails on its own; paths between them and the rest are timed only
in the second run.

Second run: the design with the PLL manager, DVFS controllers and thermal manager wired into the
top level, from a version of that top-level wiring before it was on the main line (the clock
generator as above plus the parked switch), run through the same flow, constraints, timing script
and summary. No path fails in either configuration.

=====================  ==============  =============
Figure                 Phone           Bring-up
=====================  ==============  =============
cells                  204,393         32,632
area (um^2)            29,362.4        4,599.2
aon_clk WNS / TNS      2723.2 / 0      3709.0 / 0
apb_clk WNS / TNS      1133.7 / 0      1214.3 / 0
source clock WNS/TNS   670.8 / 0       670.8 / 0
output clocks WNS/TNS  991.7 / 0       1049.2 / 0
unconstrained          64 (``gclk_o``  8 (``gclk_o``
endpoints              named)          named)
=====================  ==============  =============

Bring-up stays below 40,000 cells with the three units: its layout runs on the whole block.

What was not run: hold timing, the fast corner, placement and routing (``make pnr``), timing
with propagated clocks.
