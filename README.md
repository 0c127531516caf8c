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
  rollback on a device or bridge deny, FAULT on an acknowledge timeout with software clear to OFF,
  emergency OFF from the thermal manager above every other target.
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
  release of a stopped old source and abandonment of a switch whose new source stops, integer
  divider 1 to 16 changeable while running, technology clock gate (ASAP7 integrated clock gate in
  synthesis).
- PLL manager: per PLL enable, lock wait with timeout and retries, lock-loss filter, fallback of
  the PLL's clocks to the reference clock around every enable change, relock after a loss,
  saturating loss counter, software and DVFS requests served one at a time.
- DVFS controller per DVFS domain: operating-point table in registers, coalesced requests,
  thermal cap and emergency, voltage before frequency going up and frequency before voltage going
  down, regulator handshake with settle and timeout, FAULT and clear, divider-only fast path and
  relock at a new PLL setting.
- Thermal manager: per-sensor sampling with timeout (a failed sensor counts as hot), averaging of
  2^k samples, warm / hot / critical levels with hysteresis bands, caps per DVFS domain over a
  sensor map, and the emergency sequence (DVFS to the lowest point, masked domains OFF children
  first, `thermtrip_o` until power-on reset, thermal reset cause).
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
| Clock gate closes after the last QACCEPTn falls, output clock at or above aon_clk | 4 | 0.9 to 3.06 (625, 500 and 250 MHz outputs) | `top_clkgate_phone`, `clkrst_gate_phone` |
| 24 domains request ON at once: last finish against the inrush bound | 1.10 x bound | 1.050 x bound | `top_inrush_phone` |
| Back-to-back APB4 policy writes, queues with room | 0 wait states | 0 wait states | `top_apb_phone` (and a check in every test) |
| Frequency change at fixed voltage after the divider switch | 16 | 15 (worst of 240 ordered ratio pairs, ratio 16 -> 15; earlier runs of the same test gave 16.00); Bring-up 11 | `pdt_dvfs_meas_phone` |

Also measured: no runt pulse on any gated clock in any top-level test (clock monitor on every
`gclk_o`); full mode-pair coverage (all 12 pairs on every domain, a deny at every chain
position in both distributor modes) checked after `make test` by `dv/cov_check.py` on both
configurations.

Synthesis (`make synth`, Phone, and `make synth CONFIG=bringup`; OpenROAD flow for ASAP7, timed
at the slow corner before placement, data pins only; figures of the run with every unit wired
in, see `doc/synthesis.rst`): Phone 204,393 cells, 29,362 um^2, worst setup slack aon_clk
+2723 ps, apb_clk +1134 ps, clock sources +671 ps, output clocks +992 ps, no negative slack;
Bring-up 32,632 cells, 4,599 um^2, no negative slack. That run was made from the top-level wiring
just before it reached the main line (the emergency OFF and device channel timeout wiring came
later and were not synthesized; a `make synth` of the final Phone design was started and stopped
unfinished); hold timing, the fast corner and layout were not run.

`make lint test elab` from a fresh clone with an empty HOME (`.ci/run`) took 14 minutes on an
8-core machine: 214 tests, 210 passed and the 4 listed known failures failed; the coverage check
passed on both configurations. A 2-core machine was not measured and will take several times
longer.

`make lint` (Verilator -Wall and slang on both wrappers, Verible format check, the C driver with
-Werror) and `make elab` (Yosys: no latch, combinational loop, undriven or multiply driven net in
either wrapper) are clean.

## Known issues

- `pdt_emerg_timeout_phone` and `_bringup` fail: after a trip by the emergency timeout the thermal
  reset holds every reset domain while a masked domain that keeps denying is still retried, so its
  devices are exited after each deny with their reset asserted; the specification does not yet
  say what a domain does after the trip.
- `pdt_random_phone_s2` fails: a PLL in no DVFS domain does not return to LOCKED within 4000 cycles
  after a short random lock drop; not analysed (the PLL manager or the test's PLL model).
- `pdt_therm_avg_phone` fails: one sensor's average at k = 0 differs from the model's by one
  sample; the unit's designer reads it as the test taking its expected value too late, not
  confirmed.
- `make pnr` (layout of Bring-up), the coverage, formal and mutant targets of the verification
  plan are not yet in the Makefile; no formal proof is part of the checks.
- The DVFS frequency change at fixed voltage meets 16 cycles with little margin (worst 15 in the
  last run, 16.00 in earlier ones); a shorter clock controller hook path (7 to 13 cycles in a
  designer's bench) is not in, as it moves a source switch's gap onto a sample of the top-level
  bench's clock-run check, which must first be widened.
- A clock RUN timeout on the way up to ON comes after the devices have exited; the FAULT clear then
  drives the domain OFF without a device entry. If the clocks never report stopped during a
  fault clear, the clear goes on after the timeout with the clocks possibly still running.
- A clock switch whose old source never ran since power-on reset and whose new source also stops
  can still hang the clock channel (the other stopped-source cases complete).
- The thermal manager's OFF step trusts the domains' settled-OFF status only from its fourth cycle
  (it assumes a policy unit shows busy within four cycles of the OFF request).
- The top-level reference model has no dynamic mode: dynamic-mode tests give it a predicted
  target; the idle hysteresis is checked at the pins only. It does not predict PD_WAKE, IRQ_RAW
  bit 5 or bits 6 to 12 and some of its timing allowances are generous upper bounds (16 cycles
  plus the largest step delay after a record closes; 24 cycles of command FIFO drain).
- The dependency-rule assertion at the pins is on in the dependency tests only.
- Coverage counts a denied pair through ON in a domain whose clocks all auto-gate as a pair to ON.
- The PLL, DVFS and thermal checks see only the first clock of each DVFS domain; random lock losses
  hit only PLLs that no DVFS domain uses; DVFS requests while the domain's PLL is OFF or in ERROR
  are not tested.
- The synthesis constraints depend on instance names of the clock generator and reset controller
  (they stop with an error when one is not found).
- Simulation relies on Verilator's `--x-initial-edge` so that random initial values reach every
  asynchronous reset; the assertion macros skip the initialization time step.
- The reference model class (`dv/env/arp_ref_model.svh`) is one class of about 1,100 lines.

## Layout

`rtl/` (a folder per unit, `rtl/pkg` shared definitions, `rtl/common` cells, `rtl/*.f` file
lists), `dv/` (environment, reference models, unit and top-level tests; `dv/run_tests.py` builds
and runs every `tests.txt`, `dv/cov_check.py` checks the merged coverage), `doc/`, `syn/` (timing
constraints, flow settings, the timing script and report check of `make synth`), `lint/` (format
flags and Verilator waivers, each with its reason), `sw/`.

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, gcc; for `make synth` the
OpenROAD flow scripts in `FLOW_HOME` with the ASAP7 platform, whose Liberty file `make elab` also
reads for the clock-gate cell.
