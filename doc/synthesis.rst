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
- Summary and check: ``syn/flow_report.py synth`` prints cell count, area, worst setup slack (WNS) and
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

Exceptions, each with its reason in the file:

- ``set_clock_groups -asynchronous`` between ``aon_clk``, ``apb_clk`` and each source clock (with
  the output clock domains it reaches): every crossing between them goes through a common
  synchronizer cell, and a path between two sources through one generator does not exist in
  operation (the mux passes one source at a time), so it is not timed.

Ports: 20 % of the period against the clock that launches or captures them. APB inputs and
outputs in ``apb_clk``; the reset domain outputs ``rst_no[r]`` in every source clock (each reaches
the divider output that clocks the reset domain's release synchronizer, checked from that
synchronizer's clock root); every other input and output in ``aon_clk`` (the asynchronous inputs
have no clock of their own; ``aon_clk`` bounds their path to the first synchronizer flop); the
clock inputs carry the clocks. ``gclk_o`` carries the gated output clocks themselves (the source
clocks reach it through the generator) and has no data delay: it is the one endpoint pattern the
constraints name as unconstrained, with that reason.

The constraints use only commands and collections of the flow's timer; they depend on the
instance names of the clock generator (``u_clk_gen``, ``u_div.u_byp_gate.u_icg``,
``u_gate.u_icg``) and of the reset controller's release synchronizers
(``u_rst_ctrl.g_rst[r].u_rst_sync.stage_q``), and stop with an error when one is not found.

Results
-------

Source: ``make synth`` and ``make synth CONFIG=bringup`` (summary of ``syn/flow_report.py synth``),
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

Runs of ``make synth`` on the main line, each end to end (flow synthesis, timing, summary; the
summary passed: no negative slack, only the named ``gclk_o`` endpoints unconstrained). A: Phone
at the version with every unit wired in, the emergency OFF and device channel timeout wiring
included, with the earlier constraints (per-source generated clocks on the generator roots, so the
output clocks form their own groups). B: Phone after the constraints change above (source clocks
propagated through the generators; the output clock logic is then timed in each source's group,
and ``ref_clk`` shows a clock-gating check at a mux gate). C: Phone and Bring-up at the version
with the fault clear, bounded clock generator waits, exact thermal OFF step, PLL manager and DVFS
changes and the fallback acknowledge fix, the version the last full test run used.

=====================  ============  ============  ============  ============
Figure                 A: Phone      B: Phone      C: Phone      C: Bring-up
=====================  ============  ============  ============  ============
cells                  219,956       221,713       225,972       34,247
area (um^2)            31,291.4      31,377.4      31,931.9      4,812.9
aon_clk WNS            2780.0        2756.3        2717.1        3691.0
apb_clk WNS            1261.3        1242.1        1232.9        1137.4
PLL source WNS         670.8         670.8         670.8         670.8
``ref_clk`` WNS        670.8         637.1         637.2         633.2
output clocks WNS      991.6         (in source)   (in source)   (in source)
TNS, every group       0             0             0             0
=====================  ============  ============  ============  ============

Slack in ps at the slow corner before placement. The Phone run takes 20 to 65 minutes on this
machine, depending on its load.

What was not run: hold timing and the fast corner before placement (the layout's timing covers
both on Bring-up, below), timing with propagated clocks of the Phone netlist.

Layout and gate-level check
---------------------------

``make pnr`` lays out the smallest shipped configuration, Bring-up (``arp_pmu_bringup``), as one
block: it synthesizes to about 34,000 cells, below the 40,000 cells above which the layout would
go unit by unit. It is not part of the per-change checks and needs the flow in ``$FLOW_HOME``.

- Flow: the stock OpenROAD flow from ``syn/config_bringup.mk`` and ``syn/constraints.sdc`` (the
  same settings and constraints as ``make synth CONFIG=bringup``) through floorplan (core
  utilization 40 %), placement (target density 0.55), clock tree synthesis, global and detailed
  routing and the final stage, into ``build/pnr_bringup/`` (log ``flow.log``); ``PNR_CORES``
  (default 4) sets its thread count. Layout-only settings: hold repair (clock tree and global
  routing stages) aims 20 ps above zero, a margin for the parasitics of detailed routing, after
  which the flow repairs nothing; the flow's per-stage metric reports are skipped, as the final
  timing comes from ``syn/sta_final.tcl``.
- Timing and routing check: ``syn/sta_final.tcl`` runs in the flow's environment on the routed
  design (``6_final.odb``, the flow's final constraints, parasitics extracted by the flow's
  final stage, propagated clocks) at both corners of the flow, WC (slow) and BC (fast), setup
  and hold, recovery and removal of the asynchronous resets included. It writes per corner,
  check and capture clock the worst slack, the sum of negative slacks and the failing endpoint
  count, the cell count and area, the signal nets without routing (with the flow's own
  ``design_is_routed``) and the timer's constraint checks.
- Summary: ``syn/flow_report.py pnr`` prints cells and area after synthesis and after layout, the
  utilization, the routed nets, the detailed router's DRC violations (its last iteration in the
  log and its report), and WNS and TNS per corner, check and clock group. It fails on an unrouted
  net, on a DRC violation, on negative setup or hold slack at either corner, on an unconstrained
  endpoint that the constraints do not name, on any other constraint-check finding, on a missing
  report and on a line it cannot parse. ``make pnr`` then runs ``make gate``; it fails if either
  fails.

Clock definitions and the clock tree. The flow's clock tree synthesis takes the root net of every
clock of the constraints and stops when two clocks share one ("Clock ... overlaps a previous
clock"). A first layout run, with one generated clock per source on each generator's mux and
divider roots, stopped there. The constraints therefore define no clock on those roots (nor on
``gclk_o``): the source clocks reach every flop of an output clock domain by propagation through
the mux and the divider's bypass gate, which is the timing the divide-by-1 clocks expressed
(ratio 1, 625 MHz); the sources stay asynchronous to each other, so no path between two sources
through one generator is timed.

``make gate`` (also run by ``make pnr``) simulates the Bring-up netlist of the flow's synthesis
(``build/pnr_bringup/results/.../1_2_yosys.v``; the flow's synthesis step runs first if the
netlist is missing or out of date) in Icarus Verilog with the platform's standard-cell Verilog
models (``asap7sc7p5t_*_RVT_TT`` AO, OA, SIMPLE, INVBUF and SEQ), bench ``dv/gate/arp_gate_tb.sv``,
log ``build/pnr_bringup/gate/sim.log``. The cell models are functional: their timing checks and
path delays are not enabled, so the run checks logic and reset behaviour, not timing. Every flop
and latch starts unknown (no initial value anywhere); the pins are driven from time zero, the
clocks at 200, 400 and 625 MHz with unrelated phases, and simple models answer every handshake
after a few ns (switch segments, device Q-Channel and P-Channel slots, bridges, clock
Q-Channels with QACTIVE high, PLL lock, regulator, sensors). Checks, each an error that fails
the run:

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
  PD_DONE read and cleared, and ``irq_o`` falling after the clear; after each request the pins of
  domain 0 (switch and retention controls, segment enables, isolation, save and restore, device
  QREQn, PSTATE and PREQ, the QREQn of its clocks 0, 3 and 6, its reset domains 0 and 3), those
  of domains 1 and 2 (unchanged, OFF), RST_STATUS, CLK_STATUS of clock 0 and the edges of
  ``gclk_o[0]`` (running at the reference clock in ON, none in OFF); on every aon_clk edge of the
  sequence the step order at the pins (isolation off only with every segment on and both reset
  domains released, device QREQn high only with isolation off, a segment off only with
  isolation on and reset asserted, the clocks' QREQn high only with the logic segments on).

The bench was checked to fail on a planted error in a copy (a wrong PSTATE value expected; an
unknown ``dft_test_en_i``, which leaves the clock gates and outputs unknown).

Layout runs. The first, with one generated clock per source on each generator's roots,
stopped at clock tree synthesis with "Clock gclk0_mux_pll_clk_1 overlaps a previous clock" (its
floorplan-stage timing showed -9.1 ns at the asynchronous set pins on the then unbuffered reset
nets; after global placement, with the reset nets buffered, the worst slack was +660.9 ps). The
second, with the constraints above, from the design of the main line after the formal and
coverage targets were added (no RTL change since): synthesis 33,967 cells, 4,790.9 um^2; core
11,963.3 um^2 at 40.0 % utilization (5,086 um^2, 43 %, with the tap cells); placement and clock
tree synthesis completed, one tree per clock source port, traced through the generators' muxes,
dividers and gates; after clock tree synthesis 39,223 cells, no setup violation, two hold
endpoints (worst +11.0 ps against the 20 ps margin) repaired with two buffers (worst +22.0 ps);
global routing of 39,111 nets with no overflow on any layer (212,484 um), after which the flow's
repair, timed with global-route parasitics, found no setup violation and no hold violation
within its 20 ps margin. Detailed routing of that run had not finished when these figures were
taken (its pin access alone took 47 minutes; the machine ran at a load average of 40 to 95 on 8
cores): the router's DRC count and the per-corner setup and hold timing of the routed design
with extracted parasitics, which ``make pnr`` requires, are not shown here.

Gate-level check: ``make gate`` passed on the version the last full test run used (with the
fault clear, clock generator, PLL manager and DVFS changes), and before that on the netlist of the
flow's synthesis of the main line before the constraints change, and the same compile and simulation commands passed on the
synthesized netlist of the second layout run: every output at its reset value in reset, every
output known and at its reset value 100 cycles after reset, and the directed sequence (the DONE
interrupt 39 aon_clk cycles after the PD_REQ write to ON completed on APB, 40 for the write to
OFF).

What was not run: a simulation of the routed netlist (clock tree and hold buffers) and any
simulation with cell delays; the Phone layout (outside the requirement).

