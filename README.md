# Arroyo-PMU

Power, clock and reset management subsystem IP for phone application processors, in
SystemVerilog. It sits in the always-on domain under a system control processor, which programs
it through APB4, and drives the digital controls of the chip's power switches, isolation,
retention, clock gates, dividers, PLLs, voltage regulator requests and resets.

Test command: `make lint test elab coverage formal mutants`

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

## Block diagram

```
                 apb_clk                          aon_clk
 APB4 --> arp_apb_if ==cmd FIFO==> arp_regs (+arp_irq) --------------------------------> irq_o
            decode   <==rsp FIFO==   |  configuration, status, events, wake masks  <---- wake_i
                                     |  unit ranges: arp_pll_regs, arp_dvfs_regs, arp_therm_regs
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
  interrupts (13 sources: raw, enable, status, level `irq_o`); synchronized wake inputs with
  per-domain masks. C register header and a small driver in `sw/`.
- Per power domain: request queue, software and dynamic mode (activity, wake masks, idle
  hysteresis, floor), ON / OFF / MEM_RET / FULL_RET with the step sequences of the reference
  paper "Low Power Design Using Arm Low Power IP Components" (Section 6.2, Tables 1 to 3),
  rollback on a device or bridge deny, FAULT on an acknowledge timeout with a software clear to
  OFF that quiesces the devices first (a deny refuses the clear) and never removes power under
  clocks that did not stop (the clear is then abandoned, FAULT kept), emergency OFF from the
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

## Configurations

| | Phone (`arp_pmu_phone`) | Bring-up (`arp_pmu_bringup`) |
|---|---|---|
| power domains / device slots each | 24 / 4 | 3 / 2 |
| gated clocks / PLLs | 64 / 8 | 8 / 2 |
| DVFS domains / operating points | 4 / 16 | 1 / 4 |
| thermal sensors / reset domains | 8 / 32 | 2 / 4 |
| logic / RAM switch segments | 4 / 2 | 2 / 1 |
| queue depth / bridges / wake inputs | 4 / 8 / 32 | 2 / 2 / 4 |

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
| Frequency change at fixed voltage after the divider switch | 16 | 14.72 (worst of 240 ordered ratio pairs, ratio 16 -> 15); Bring-up 10.00 | `pdt_dvfs_meas_phone` |

Also measured by `make test`: no runt pulse on any gated clock in any top-level test (clock
monitor on every `gclk_o`); every running clock against its expected source and ratio, and every
clock of a DVFS domain against the rail, in the PLL, DVFS and thermal tests; full mode-pair
coverage (all 12 pairs on every domain, a deny at every chain position in both distributor
modes) and the test plans' other cover points (six corner cases, dependency shapes and depths,
inrush levels, a deny after partial acceptance in each mode), checked by `dv/cov_check.py` on
both configurations.

Verification targets (in the test command):

- `make coverage`: line and branch coverage of `rtl/` over the 243 passing tests (unit benches
  and Bring-up top level; the Phone top-level build is not instrumented): lines 729 of 736
  points, 99.0 %; branches 908 of 932, 97.4 % (limit 90 %); 16 points excluded in 8 entries, each
  with its reason (`dv/coverage/exclusions.txt`); lowest unit: PLL branches 88.5 %.
- `make formal`: SymbiYosys proofs, each with a cover task and each property also simulated in a
  unit bench: Q-Channel combiner, asynchronous FIFO, handshake crossing, sequencer timers and
  inrush arbiter (3, 2 and 1 domains). All five passed in the last run (the three-domain
  arbiter induction in 171 s).
- `make mutants`: 30 one-line RTL faults drawn with `shuf` (15 control, 15 datapath;
  deliberate test bugs applied to copies, `dv/mutants/mutants.tsv`): 28 killed by their named
  tests, 2 proved equivalent (a SymbiYosys miter and eqy), none waived.
  Each named test first passes unmutated; the last run took 56 minutes (four at a time).

Synthesis (`make synth`, Phone, and `make synth CONFIG=bringup`; OpenROAD flow for ASAP7, timed
at the slow corner before placement, data pins only; see `doc/synthesis.rst`): Phone
225,972 cells, 31,932 um^2, worst setup slack aon_clk +2717 ps, apb_clk +1233 ps, clock
sources and output clock logic +637 ps, no negative slack; Bring-up 34,247 cells, 4,812.9 um^2,
aon_clk +3691 ps, apb_clk +1137 ps, sources +633 ps, no negative slack. Both on the version the
last full test run used.

Layout (`make pnr`, Bring-up, the whole block): not passed yet. A run of an earlier version (before
the fault clear, clock generator, PLL manager and DVFS changes) completed placement, clock tree
synthesis (39,223 cells, no setup violation, two hold endpoints repaired, worst hold +22 ps) and
global routing (39,111 nets, no overflow; no setup or hold violation with global-route
parasitics); its detailed routing did not finish, so there is no router DRC count and no routed
timing per corner. `make gate` (the synthesized Bring-up netlist in Icarus from X: every output
at its reset value in reset and known after it, and a directed OFF/ON/OFF sequence of domain 0
at the pins) passed on the version the last full test run used.

`make lint test elab coverage formal mutants` from a fresh clone with an empty HOME (`.ci/run`)
passed in 78 minutes on this 8-core machine, with a layout and two synthesis runs sharing it:
lint clean, 243 tests passed with no known failure listed, the functional and line/branch
coverage checks passed, elab clean, 5 proofs passed, 30 mutants resolved (28 killed, 2
equivalent).

`make lint` (Verilator -Wall and slang on both wrappers, Verible format check, the C driver with
-Werror) and `make elab` (Yosys: no latch, combinational loop, undriven or multiply driven net in
either wrapper) are clean.

## Known issues

- `make pnr` has not passed: detailed routing of Bring-up (about 39,000 cells after clock tree
  synthesis) did not finish on this shared machine (pin access alone took 47 minutes at a load
  of 40 to 95); the routed design's DRC count and per-corner setup and hold slack are unknown.
- The three-domain induction of the inrush arbiter's proof takes 200 s to over 15 minutes
  depending on the machine's load (limit 900 s per task); a time-out fails `make formal`.
- The CI run takes longer than the half hour the verification plan aims at (`make mutants`
  builds one Bring-up or unit bench per mutant; `make test` builds both top levels).
- The Phone top-level build is not instrumented for line coverage (its build and run time);
  the figures cover the unit benches and the Bring-up top level.
- Waits with no bound, by the software's choice: a PLL lock wait with lock timeout 0, and the
  PLL fallback and a forced clock switch when ACK_TIMEOUT is 0; with a trip timeout of 0 a masked
  domain in FAULT holds the thermal OFF step until software clears it.
- An abandoned fault clear (clocks that do not stop) raises no new interrupt; only the status
  shows it.
- Not tested: a PLL lock stuck high after a disable (the attempt fails by design), software
  raising the voltage code of the operating point in use (voltage-before-frequency against the
  acknowledged code), a masked domain in FAULT at the thermal OFF step, DVFS requests while the
  domain's PLL is OFF or in ERROR, a lock loss of a DVFS domain's PLL during a DVFS relock; the
  trip timeout expiring in emergency step 1.
- The thermal freeze check does not watch auto-gated clocks, and a domain sharing a bridge with a
  domain in progress at the trip counts as in progress.
- The top-level reference model has no dynamic mode (dynamic-mode tests give it a predicted
  target; the idle hysteresis is checked at the pins only), does not predict IRQ_RAW bits 6 to 11
  (a hook exists, unused) and predicts bit 12 and the device channel timeout registers only while
  no timeout was programmed; after a record closes it allows 16 cycles plus the last step's delay.
- Coverage counts a denied pair through ON in a domain whose clocks all auto-gate as a pair to ON.
- The synthesis constraints depend on instance names of the clock generator and reset controller
  (they stop with an error when one is not found); the output clock domains are timed by
  propagating the source clocks through the generators (the layout's clock tree synthesis refuses
  a generated clock per source on one net), at ratio 1.
- Simulation relies on Verilator's `--x-initial-edge` so that random initial values reach every
  asynchronous reset; the assertion macros skip the initialization time step.
- The reference model class (`dv/env/arp_ref_model.svh`) is one class of about 1,100 lines, and
  the switch sequencer (`arp_pd_seq`) is at about 600 lines of logic.
- Gate-level simulation covers the synthesized netlist without cell delays; the routed netlist is
  not simulated.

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
with yices, bitwuzla and abc, eqy, Verible, gcc, coreutils `shuf`; for `make synth`, `make pnr`
and `make gate` the OpenROAD flow scripts in `FLOW_HOME` with the ASAP7 platform (whose Liberty
file `make elab` also reads for the clock-gate cell) and Icarus Verilog.
