# Arroyo-PMU

Power, clock and reset management subsystem IP for phone application processors, in
SystemVerilog. It sits in the always-on domain under a system control processor, which programs
it through APB4, and drives the digital controls of the chip's power switches, isolation,
retention, clock gates, dividers, PLLs, voltage regulator requests and resets.

Release 1.0 is the block of the first release (features below), identification register version
1.0. The main line also carries the next release's units in RTL with their tests (security split,
adaptive voltage scaling, DVFS governor, cluster idle, energy counters) and the release after
the next's system sleep and wake units in RTL, served, with their first top-level tests; their
state is in "Next release units" and "Known issues": they are not part of release 1.0's
sign-off.

Test command: `make lint test elab coverage formal mutants`

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

## Block diagram

```
                 apb_clk                          aon_clk
 APB4 --> arp_apb_if ==cmd FIFO==> arp_regs (+arp_irq, arp_reg_access) --> irq_s_o, irq_ns_o
  PPROT     decode   <==rsp FIFO==   |  configuration, status, events, wake masks  <---- wake_i
                                     |  unit ranges: arp_pll_regs, arp_dvfs_regs, arp_therm_regs,
                                     |  arp_regs_sec, arp_avs_regs, arp_dvfs_gov_regs,
                                     |  arp_cluster_regs, arp_energy_regs
                      arp_cluster[c] --> hold of each cluster domain's target (policy units)
                      arp_energy --> energy counters, throttle cap (with the thermal cap) --> dvfs
 ring oscillators <--> arp_avs[k], busy_i --> arp_dvfs_gov[k] --> arp_dvfs[k] (step, request)
                                     v
                      +------ arp_pd_policy[d] <---> arp_dep_matrix
                      |          |  ^       |   raise / parents-ready / children-clear
                      |          v  | emergency OFF
                      |    arp_devch[d]   arp_pd_seq[d] <---> arp_inrush_arb (shared)
 devices <--P/Q slots-+          |    |     |  |  |
 bridges <--- arp_qch_combiner[b]+    |     |  |  +--> logic/RAM switch segments, iso, save/restore
                                      |     |  +-----> arp_rst_ctrl <-- thermal trip ----> rst_no
                                      |     +--------> arp_clk_ctrl <---> clock Q-Channels
 sensors <--> arp_thermal ------------+                  ^    ^   |
   thermtrip_o <--'   | caps, emergency                  |    |   v  output clock domains
 regulator <--> arp_dvfs[k] --- divider hook ------------+    |  arp_clk_gen[c]: glitch-free
                      | relock                                |  mux, divider, gate --> gclk_o
 PLLs <-------> arp_pll_mgr --- fallback hook ----------------+      ^
 (en, cfg, lock)                        ref_clk, pll_clk ------------+
```

## Features (built and exercised by the tests)

- APB4 slave with PSLVERR: address-class decode in apb_clk, asynchronous command and response
  FIFOs to aon_clk, posted writes with no wait state, reads and checked writes in order,
  pipelined register read mux; an APB-only reset (`presetn_i`) is a synchronized flush of the
  slave and commands carry an epoch, so no late response is ever taken by a later read;
  interrupts (raw, enable, status; 15 sources in release 1.0, every outcome of a request or a
  fault clear that software must act on among them); synchronized wake inputs with
  per-domain masks. C register header and a small driver in `sw/`.
- Per power domain: request queue, software and dynamic mode (activity, wake masks, idle
  hysteresis, floor), ON / OFF / MEM_RET / FULL_RET with the step sequences of the reference
  paper "Low Power Design Using Arm Low Power IP Components" (Section 6.2, Tables 1 to 3),
  rollback on a device or bridge deny, FAULT on an acknowledge timeout with a software clear to
  OFF that quiesces the devices first (a deny refuses the clear) and never removes power under
  clocks that did not stop (the clear is then abandoned, FAULT kept); a clear's outcome is
  reported by PD_FCLR_DONE or PD_FCLR_FAIL and its interrupt source; emergency OFF from the
  thermal manager above every other target, and no new transition after the thermal trip.
- Device channel controller: P-Channel, Q-Channel or absent slots by register (type 3 is written
  as absent), bridge slots, expander and sequencer distributor modes, back-out of exactly the
  accepted slots, a programmable handshake timeout that reports the domain and slot (the
  handshake itself still completes).
- Q-Channel combiner per bridge (N-to-1).
- Dependency matrix: row writes with cycle check (PSLVERR), closure recompute, raise of parents,
  parents wait for children, independent domains in parallel.
- Switch sequencer per domain: segmented logic and RAM switch chains, inrush grants per segment
  (the next segment's grant requested while the current one charges), programmable step delays
  with a prescaler, isolation, retention save and restore, reset and clock ordering around the
  steps, clocks opened during the RAM steps and the device exit in parallel with the clock
  Q-Channel exit on the way up.
- Inrush arbiter: weights against a programmable budget, up to two grants per domain,
  latency-critical class, round robin, ageing, lone grant of a weight above the budget with a
  configuration-error flag.
- Clock controller: per gated clock a Q-Channel handshake that gates after quiescence and ungates
  before exit, idle auto-gating with hysteresis, domain stop/open/run requests, the DVFS divider
  hook and the PLL fallback hook.
- Clock generator per clock: glitch-free mux over the reference clock and every PLL with forced
  release of a stopped old source; every wait for source edges bounded (a change a stopped source
  blocks is parked and resumes when the source runs, ready within 8 timeouts plus 64 cycles); integer
  divider 1 to 16 changeable while running, technology clock gate (ASAP7 integrated clock gate in
  synthesis).
- PLL manager: per PLL enable, lock wait with timeout and retries, lock-loss filter, fallback of
  the PLL's clocks to the reference clock around every enable change, relock after a loss,
  saturating loss counter, software and DVFS requests served one at a time; a loss filtered while
  the clocks move back onto the PLL is kept; a lock that does not fall after a disable fails the
  attempt; the fallback acknowledge waits for every clock whose generator still uses the PLL.
- DVFS controller per DVFS domain: operating-point table in registers, coalesced requests,
  thermal cap and emergency, voltage before frequency going up and frequency before voltage going
  down, regulator handshake with settle and timeout, FAULT and clear, divider-only fast path and
  relock at a new PLL setting.
- Thermal manager: per-sensor sampling with timeout (a failed sensor counts as hot), averaging of
  2^k samples, warm / hot / critical levels with hysteresis bands, caps per DVFS domain over a
  sensor map, and the emergency sequence (DVFS to the lowest point, masked domains OFF children
  first, settled OFF taken from each domain's status, `thermtrip_o` until power-on reset,
  thermal reset cause, every policy unit frozen from the trip).
- Reset controller: power-on, warm-reset pin, watchdog pin, software system and per-domain
  resets, thermal trip; asynchronous assertion, release synchronized in each target clock and
  acknowledged, staged release order, reset-reason register.
- Common cells: 2-flop synchronizer, reset synchronizer with release acknowledge, pulse
  synchronizer, handshake CDC, asynchronous FIFO with Gray pointers, clock gate wrapper,
  glitch-free clock mux.

## Next release units (in RTL, wired at the top level)

Each is disabled at reset, so every release 1.0 test runs with it idle. Their top-level tests are
in `dv/tests/sec`, `dv/tests/avs`, `dv/tests/cluster`, `dv/tests/energy` and `dv/tests/mix` beside
the security tests of `dv/top/tests.txt`; all pass on this landing (no listed known failure).

- Secure and non-secure register split: PPROT[1] carried with every command, attributes per
  power domain, DVFS domain and PLL with a write-once lock, masking of split registers, violation
  record with its secure interrupt and its lossless read-and-clear (SEC_VIOL_POP, which the
  driver uses), banked interrupt registers and the lines `irq_s_o` and `irq_ns_o`. The cluster
  range and the CLUSTER source follow the cluster domain's attribute, the AVS and governor ranges
  their DVFS domain's. Every one of the 23 interrupt sources is seen pending on each line it can
  reach by the security tests (`top_sec_src_dvfs_*` for the thermal, AVS, governor and energy
  sources, `top_sec_src_sys_*` for the system, timer and debug sources, with their pending bits
  moved by attribute changes cycle by cycle).
- Adaptive voltage scaling (`arp_avs`) with per-monitor enables, failed monitors left out of
  later rounds, the STOPPED state and an up step of 1, 2 or 4 codes, and the hardware DVFS
  governor (`arp_dvfs_gov`), both through the DVFS controller; ring-oscillator monitor and
  busy-input models in the test bench, reference models of both units, and 32 top-level tests on
  both configurations (convergence, bounds, timeout, failed monitors, ready monitors, a timeout
  after an abandoned round, up step, suspension, OPP change with a learned offset, governor up,
  down, hysteresis, limits, software override, thermal cap, random) and the DVFS figure's test
  with both enabled.
- Last-man-down cluster idle (`arp_cluster`) with the policy unit's ABORTED result: a transition
  down is cancelled up to the first switch step (the sequencer undoes its clock stop, isolation,
  retention save and reset stages), the stage in PD_STATUS [26:24]; a cluster reference model and
  20 top-level tests, among them an abort at every stage and past the point of no return, a FAULT
  of the held cluster domain, the restarts and stops of an enabled cluster, and the member wake
  latency (`top_cluster_lat_phone`: 79 aon_clk cycles worst, limit 80); with the energy unit,
  one random test of clusters, energy counting and budget throttling (with thermal caps) under
  power traffic, every model at once (`dv/tests/mix`, `top_mix_random_*`: Phone seed 1, Bring-up
  seeds 1 and 2).
- Energy counters and budget throttling (`arp_energy`), the throttle's lowering to one point below
  the lower of the cap and the requested index: a cycle-exact reference model through a probe on
  the unit's ports, checking the unit's read data, events and cap every cycle, and 14 top-level
  tests on both configurations (counter saturation from a bench deposit of the counters among
  them), with the mixed random test above.

The release after the next (system sleep and wake) is in RTL too: the system power-state
controller (`arp_sys_state`, the sleep handshake `sys_sleep_req_i` / `sys_sleep_ack_o`, a move's
load pulse that clears a policy unit's drop), the wake-up timer (`arp_wkup_timer`, its wake
pulses into the policy units) and the debug power requests (`arp_dbg`, `dbg_pwrup_req_i` /
`dbg_pwrup_ack_o`, the policy units' debug hold), wired at the top level with their ranges (9 to
11) and interrupt sources (20 to 22) served. The test bench's register model decodes and predicts
the three ranges; reference models of the controller, the timer and the debug requests; 66
top-level tests on both configurations (`dv/tests/sys`, `dv/tests/wkup`: moves, sleep and wake by
each cause, the non-secure interrupt line among them, races, partial entries by a deny, an abort
and a FAULT in both settings, a deny right before a return, the emergency and the trip during a
move and during sleep, a row's DVFS points under a thermal cap, against a same-cycle DVFS_REQ and
with the governor selected, the two system wake targets, timer matches one-shot and periodic, a
value in the past, the timestamp read across a carry, comparator attributes, debug requests in
OFF, during an entry, under software OFF, dynamic mode and the emergency, during system sleep
and across a sleep entry, under a cluster hold (with the held entry cancelled) and on a domain in
FAULT, random tests, one of the three units together with power traffic) and unit benches
(`dv/unit/sys`, `dv/unit/wkup`).

## Configurations

| | Phone (`arp_pmu_phone`) | Bring-up (`arp_pmu_bringup`) |
|---|---|---|
| power domains / device slots each | 24 / 4 | 3 / 2 |
| gated clocks / PLLs | 64 / 8 | 8 / 2 |
| DVFS domains / operating points | 4 / 16 | 1 / 4 |
| thermal sensors / reset domains | 8 / 32 | 2 / 4 |
| logic / RAM switch segments | 4 / 2 | 2 / 1 |
| queue depth / bridges / wake inputs | 4 / 8 / 32 | 2 / 2 / 4 |
| next release: ring oscillators / busy inputs per DVFS domain | 2 / 4 | 1 / 2 |
| next release: clusters / members each, up to | 4 / 8 | 1 / 2 |

Topology tables (clock to power domain, clock to DVFS domain, DVFS domain to PLL, reset domain to
power domain and clock, bridge to domains) are parameters set in each wrapper.

## Measured results

Figures from `make test` (Verilator, fixed seeds, random initial flop values), Phone unless
noted, in aon_clk cycles. Each is checked by the named test, which fails on a miss.

| Target (the specification's) | Limit | Measured | Test |
|---|---|---|---|
| Wake on an OFF domain to QREQn high, minus step delays | 40 | 34 (33 to 34 over four wake-edge phases, with and without step delays); Bring-up 28 | `top_wakelat_phone` |
| Clock gate closes after the last QACCEPTn falls, output clock at or above aon_clk | 4 | 0.70 to 3.06 (625, 500 and 250 MHz outputs) | `top_clkgate_phone`, `clkrst_gate_phone` |
| 24 domains request ON at once: last finish against the inrush bound | 1.10 x bound | 1.050 x bound | `top_inrush_phone` |
| Back-to-back APB4 policy writes, queues with room | 0 wait states | 0 wait states | `top_apb_phone` (and a check in every test) |
| Frequency change at fixed voltage after the divider switch | 16 | 14.72 (worst of 240 ordered ratio pairs, ratio 16 -> 15); Bring-up 11.00 (ratio 4 -> 3) | `pdt_dvfs_meas_phone` |

Next release target, measured the same way: a member's wake with its cluster down deasserts the
member's QREQn within 80 aon_clk cycles plus both domains' step delays; measured 79 worst (73 to
79 over wake-edge phases and idle modes, with and without step delays), `top_cluster_lat_phone`
(Bring-up 67, `top_cluster_lat_bringup`). The DVFS figure with AVS and the governor enabled
(the 240 ordered ratio pairs along one circuit of the points, each pair started by a governor
request, 724 AVS rounds and 241 governor requests during them): 14.40 of 16,
`pdt_dvfs_meas_avs_gov_phone`.

Release after the next, targets measured the same way (Phone): a wake input during system sleep
deasserts QREQn of the wake row's first domain within 40 cycles plus its step delays: 34 worst
(33 to 34 over four wake-edge phases, with and without a step delay; Bring-up 28),
`top_sys_wakelat_phone`; with every domain in the wake row the whole wake finishes within 10 % of
the bound set by the inrush budget: 1.044 x the bound (Bring-up 1.006), `top_sys_inrush_phone`.

Also measured by `make test`: no runt pulse on any gated clock in any top-level test (clock
monitor on every `gclk_o`); every running clock against its expected source and ratio, and every
clock of a DVFS domain against the rail, in the PLL, DVFS and thermal tests; full mode-pair
coverage (all 12 pairs on every domain, a deny at every chain position in both distributor
modes) and the test plans' other cover points (six corner cases, dependency shapes and depths,
inrush levels, a deny after partial acceptance in each mode), checked by `dv/cov_check.py` on
both configurations.

Verification targets (in the test command):

- Line and branch coverage of `rtl/` (`dv/coverage/cov_report.py`, the report of `make coverage`
  in this landing's `.ci/run` below): over the passing tests' coverage data (unit benches and
  Bring-up top level; the Phone top-level build is not instrumented), lines 1235 of 1250 points,
  98.8 %; branches 1463 of 1498, 97.7 % (limit 90 %); 16 points excluded in 8 entries, each with
  its reason (`dv/coverage/exclusions.txt`). Lowest: `top` (branches 3 of 4, 75.0 %); every unit
  at 94.6 % of branches or above.
- `make formal`: SymbiYosys proofs, each with a cover task and each property also simulated in a
  unit bench: Q-Channel combiner, asynchronous FIFO, handshake crossing, sequencer timers and
  inrush arbiter (3, 2 and 1 domains). All five passed in this landing's `.ci/run` (the
  three-domain arbiter induction in 200 s).
- `make mutants`: 30 one-line RTL faults drawn with `shuf` (15 control, 15 datapath;
  deliberate test bugs applied to copies, `dv/mutants/mutants.tsv`; M27's statement left the RTL
  and the next line of the original draw replaced it, M31): in this landing's `.ci/run`, 28
  killed by their named tests, 2 proved equivalent (M17 by a SymbiYosys miter, M28 by eqy), none
  waived, in 857 s. Each named test passes unmutated, run beside the mutants from a snapshot of
  make test's models. The next release's features have no mutants yet: they are drawn at that
  release's closure.

Synthesis (`make synth`, Phone; OpenROAD flow for ASAP7, timed at the slow corner before
placement, data pins only; see `doc/synthesis.rst`): on b2e42d1, this landing's RTL (the policy
unit split, the DVFS request merge, the policy unit's device-exit and FAULT changes, the timer's
write merge), 360,289 cells, 49,927.6 um^2, worst setup slack aon_clk +2621.5 ps, apb_clk
+965.8 ps, every PLL source +670.8 ps, ref_clk +637.2 ps, TNS 0 in every group, no unconstrained
endpoint but the 64 `gclk_o` ports the constraints name (d12e0c4 before: 361,703 cells,
50,060.0 um^2, aon_clk +2733.8 ps, apb_clk +1038.6 ps). Cells per unit with the hierarchy kept (`make synth-units`, both
configurations, before and after the rework, in `doc/synthesis.rst`): the register block went
from 22,486 to 14,167 cells on Bring-up (37.0 % fewer) and from 94,640 to 54,343 on Phone
(42.6 % fewer). The release 1.0 logic alone was last synthesized on Phone before the next
release's units (225,972 cells, no negative slack, in `doc/synthesis.rst`); Bring-up's synthesis
is part of `make pnr` below.

Layout (`make pnr`, Bring-up, the whole block, stock OpenROAD flow for ASAP7, `PNR_CORES=4`):
passed on commit 7bb4ae9, the release 1.0 RTL (before the next release's units), in about two
hours on the shared 8-core machine. After synthesis 34,088 cells, 4,805.0 um^2; routed 39,450
cells (and 57,774 tap, end cap and filler cells), 5,302.0 um^2 in a core of 11,981.0 um^2, utilization
44.3 %; 39,343 signal nets, none unrouted; 0 router DRC violations. Timing of the routed design
with propagated clocks and extracted parasitics (`syn/sta_final.tcl`), worst slack per check and
corner, TNS 0 ps in every group:

| Check | Corner | aon_clk | apb_clk | pll_clk_0 | pll_clk_1 | ref_clk |
|---|---|---|---|---|---|---|
| setup | WC (slow) | +3074.0 ps | +1187.9 ps | +415.5 ps | +694.9 ps | +681.2 ps |
| setup | BC (fast) | +3580.3 ps | +1644.9 ps | +601.7 ps | +752.9 ps | +757.7 ps |
| hold | WC (slow) | +59.5 ps | +66.9 ps | +66.3 ps | +66.3 ps | +66.3 ps |
| hold | BC (fast) | +22.3 ps | +28.6 ps | +30.2 ps | +30.2 ps | +30.2 ps |

Unconstrained endpoints: the 8 `gclk_o` ports only (each names its reason in the constraints).
`make gate`, run by `make pnr` on the same commit: the synthesized Bring-up netlist in Icarus from
X leaves reset with every control output known and at its reset value, and a directed OFF/ON/OFF
sequence of domain 0 passes at the pins. The layout documentation (`doc/synthesis.rst`) gives the
cells per unit after synthesis (`make synth-units CONFIG=bringup`).

`make lint test elab coverage formal mutants` by `.ci/run` in a fresh clone with an empty HOME
on 3e2d41e (this landing but for its last README and test-plan wording commits), on this 8-core
machine with nothing else running: passed in 47 minutes 57 seconds (exit 0). Lint and elab
clean (beside the tests); `make test` ran 434 tests (25 builds, the 12 proof tasks in the same
pool) in 1,989 s: 433 passed and the one listed known failure failed
(`top_sys_mix_random_phone_s1`, see "Known issues"); the functional coverage check passed
(Phone 288/288 mode pairs, 10/10 deny positions; Bring-up 36/36, 6/6; the corner cases, the AVS,
governor, energy, cluster, security (every interrupt source on each line it can reach), system
state, timer and debug cover points); coverage, formal and mutants as above. The requirements aim
at about 30 minutes for the whole command: the best landing took 33.6 minutes (2,017 s, 353
tests), the previous one 36.5 minutes for 404, this one 48.0 minutes for 434 (the tests of the
next release's and the release after's features added this landing, among them four random
tests), of which the mutants are 14.3 minutes. The runners build, simulate and prove in one
pool, the costliest first by `dv/test_times.txt` (this run scheduled the new tests without a
recorded time; the file now holds this run's times), with Verilator's run-once code at -O0.

`make lint` (Verilator -Wall and slang on both wrappers, Verible format check, the C driver with
-Werror) and `make elab` (Yosys: no latch, combinational loop, undriven or multiply driven net in
either wrapper) are clean.

## Known issues

Release 1.0 (none is a data corruption or a hang):

- The test command's run time misses its aim of about 30 minutes on this 8-core machine: 48.0
  minutes for this landing's 434 tests (best 33.6 minutes, 353 tests), after two rounds of cuts
  (one pool of builds, simulations and proofs, costliest first; run-once code at -O0; mutants
  beside their unmutated tests). The mutants take 14.3 of them.
- The three-domain induction of the inrush arbiter's proof takes 200 s to over 15 minutes
  depending on the machine's load (limit 900 s per task); a time-out fails `make formal`.
- The Phone top-level build is not instrumented for line coverage (its build and run time);
  the line and branch figures cover the unit benches and the Bring-up top level.
- Waits with no bound, by the software's choice: a PLL lock wait with lock timeout 0 (also a lock
  held high after a disable, which then holds OFF_WAIT), and the PLL fallback and a forced clock
  switch when ACK_TIMEOUT is 0; with a trip timeout of 0 a masked domain in FAULT holds the
  thermal OFF step until software clears it.
- The reference model's dynamic-mode timing allowances: it accepts a fall below ON up to about
  3 cycles early and a start up to 12 cycles late (exact counts are checked at the pins by
  `top_dyn_act` only); a PD_SLOT write changes the slot types it uses for activity at once.
- The model does not compare bridge-slot timeout bits once a bridge handshake at the pins is
  long, and would predict no FCLR_DONE for a fault clear that changes nothing at the pins (no
  test makes one).
- The thermal freeze check cannot tell a domain's clock stop from idle gating while QACTIVE has
  been low for the hysteresis; `pdt_emerg_freeze` does not catch a fault that removes only the
  freeze's start guard (its stimuli after the trip are queue writes, which the flush drops;
  `pdt_emerg_timeout` covers that path through its retry).
- Not tested: a lock drop while a relock enters the fallback (the PLL model cannot see that
  state), a stuck lock on a DVFS domain's PLL, a lock loss during a DVFS relock on a DVFS domain
  other than 0.
- The synthesis constraints depend on instance names of the clock generator and reset controller
  (they stop with an error when one is not found); the output clock domains are timed by
  propagating the source clocks through the generators (the layout's clock tree synthesis refuses
  a generated clock per source on one net), at ratio 1.
- Simulation relies on Verilator's `--x-initial-edge` so that random initial values reach every
  asynchronous reset; the assertion macros skip the initialization time step.
- Gate-level simulation covers the synthesized netlist without cell delays; the routed netlist is
  not simulated.
- Mutant M27's statement left the RTL when the register block's unit ranges became an array (its
  one-line fault has no equivalent in the loop that replaced it); the row is kept as removed and
  the next line of the original draw takes its place (`dv/mutants/mutants.tsv`).

Next release units (not part of release 1.0):

- Two checks of the scoreboard inferred a closed gate from the last edge of a clock within its
  run window, and fired at a QREQn rise or a retention restore strobe that came before the first
  edge through a just opened gate (`energy_count_phone`, `energy_random_phone_s1`,
  `energy_random_reqtop_phone_s2`); probes showed the RTL right (the gate opens first, the first
  edge follows one output period later). The pin monitor now waits one period of the clock plus
  one aon_clk cycle for that first edge after either event, and fails when none comes; the three
  tests pass.
- Security split: `top_sec_map_phone` reads the whole map from both worlds at reset and then a
  sample of each range per attribute setting (every access class a range holds, topped up to
  five words), 286 s on Phone. The security cover points are checked by `dv/cov_check.py`
  without the SYS, WKUP and DBG sources: no security test makes them fire on either line (see the
  security test plan); `top_sec_src_dvfs_*` makes the thermal sources fire on `irq_s_o` and AVS,
  GOV and ENERGY on both lines, checked against the interrupt model. The model does
  not predict PD_STATUS busy and mode or CLK_STATUS bits during a transition from the settled
  mode alone; no seed run reads one then.
- Cluster idle: the member wake latency is 79 of 80 cycles worst, a margin of one cycle. The HOLD
  to RUN cover point is reached by a passing test through a FAULT of the cluster domain
  (`top_cluster_fault_*`) and a deny (`top_cluster_idle_*`). No test checks the configuration
  error's absence after a valid CL_CTRL write that names a new domain on Bring-up (the fix's
  assertions check it in every test). The mixed random test found the policy unit asking the
  device channel for a cluster domain's exit a second time when its devices exit before its
  clocks reach RUN (fixed; see the cluster test plan's findings).
- Energy counters: counter saturation is tested with a bench force of the counters to values a
  few counts below 2^48 - 1 (`top_energy_sat_*`); a counter reaching it by counting from a clear
  or reset (about 16.8 million cycles at the largest weight) is not tested; a budget group's
  window energy shows the energy of secure domains in it to the owner of its DVFS domain (the
  register section's rule).

Release after the next (not part of either release): a FAULT and an abort during a system
move, the thermal emergency during a move and during sleep and the trip during a move, the
non-secure interrupt line as a wake source and a row's DVFS request against DVFS_REQ and the
governor have top-level tests on both configurations (`top_sys_fault_*`, `_faultdown_*`,
`_emerg_*`, `_nswake_*`, `_dvfsreq_*`, `_dvfsgov_*`). The random test of system states, timers,
debug requests and power traffic together (`top_sys_mix_random_*`: Phone ROUNDS_PHONE rounds,
Bring-up 20 a seed) makes debug edges, requests to held domains and wake causes only where the
models fix their order against the controller's steps, and keeps the dynamic-mode domains out of
the rows and the timer masks; its domain model accepts either the settled mode before or after a
transition in progress when the system target falls as the software target afterwards (the
specification now gives the one before). `top_sys_mix_random_phone_s1` is a listed known
failure: in its 4 rounds (the Phone run's time budget) no software request reaches a domain with
the system target, a case the test requires (every model check passes). Run by hand with 10
rounds (`+rounds=10`, 36,313 cycles) the same seed also fails the domain model: PD17 moved from
MEM_RET to FULL_RET after a sleep entry reversed two cycles after its load (cycle 12,557), which
the model does not explain. Read from the run's log only (no trace): PD17 was at FULL_RET when
the sleep row gave it MEM_RET at 12,555 and the reversal released it at 12,557; its transition
to MEM_RET started inside those two cycles, and by the system target section the software target
is then the settled mode of the last cycle with the target valid (FULL_RET), to which the domain
returns; the domain model, which takes a transition as in progress only from its first pin
activity, did not count the fall as during a transition. So the model's, by this reading; it is
not fixed and the 10-round run is not in the suite. The debug requests during system sleep, under a cluster
hold and on a domain in FAULT are tested on both configurations (`top_dbg_sleep_*`,
`top_dbg_cluster_*`, `top_dbg_fault_*`); not tested: a fault clear under a debug request with the
switch still failing, and a debug request on a FAULT domain's parent. The register model
predicts every register of ranges 10 and 11 at the cycle its read executes (the one-shot enable
cleared at its match, a periodic value's advance, the events, the timestamp words with their
snapshots, the debug status) from the timer and debug models' facts, and every read of the two
ranges is checked against it beside those models; the timestamp carry test forces the counter
near its carry from the test bench, and the map and security random tests to a random high word.
A software request to a full queue of a domain under the debug hold stalls the APB port like any
full queue (the random test avoids it).

## Layout

`rtl/` (a folder per unit, `rtl/pkg` shared definitions, `rtl/common` cells, `rtl/*.f` file
lists), `dv/` (environment, reference models, unit and top-level tests; `dv/run_tests.py` builds
and runs every `tests.txt`, `dv/cov_check.py` checks the merged functional coverage;
`dv/coverage/` the line and branch report and its exclusions, `dv/formal/` the proofs and their
benches, `dv/mutants/` the mutant table, runner and equivalence proofs, `dv/gate/` the gate-level
bench), `doc/`, `syn/` (timing constraints, flow settings, the timing scripts and report checks
of `make synth` and `make pnr`), `lint/` (format flags and Verilator waivers, each with its
reason), `sw/`.

Tools: Verilator 5.052 with verilator_coverage, slang 11, Yosys 0.69 with read_slang, SymbiYosys
with yices, bitwuzla and abc, eqy, Verible, gcc, coreutils `shuf` (only to repeat the mutant
draw); for `make synth`, `make pnr` and `make gate` the OpenROAD flow scripts in `FLOW_HOME` with the ASAP7 platform (whose Liberty
file `make elab` also reads for the clock-gate cell) and Icarus Verilog.
