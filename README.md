# Arroyo-PMU

Power, clock and reset management subsystem IP for phone application processors, in
SystemVerilog. It sits in the always-on domain under a system control processor, which programs
it through APB4, and drives the digital controls of the chip's power switches, isolation,
retention, clock gates, dividers, PLLs and resets.

Test command: `make lint test elab`

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

## Block diagram

```
                 apb_clk                          aon_clk
 APB4 --> arp_apb_if ==cmd FIFO==> arp_regs (+arp_irq) --------------------------------> irq_o
            decode   <==rsp FIFO==   |  configuration, status, events, wake masks  <---- wake_i
                                     v
                      +------ arp_pd_policy[d] <---> arp_dep_matrix
                      |          |          |   raise / parents-ready / children-clear
                      |          v          v
                      |    arp_devch[d]   arp_pd_seq[d] <---> arp_inrush_arb (shared)
 devices <--P/Q slots-+          |          |  |  |
 bridges <--- arp_qch_combiner[b]+          |  |  +--> logic/RAM switch segments, iso, save/restore
                                            |  +-----> arp_rst_ctrl --------------------> rst_no
                                            +--------> arp_clk_ctrl <---> clock Q-Channels
                                                          |
                               output clock domains       v
                    ref_clk, pll_clk ---> arp_clk_gen[c]: glitch-free mux, divider, gate -> gclk_o
```

## Features (built and exercised by the tests)

- APB4 slave with PSLVERR: address-class decode in apb_clk, asynchronous command and response
  FIFOs to aon_clk, posted writes with no wait state, reads and checked writes in order,
  pipelined register read mux; interrupts (raw, enable, status, level `irq_o`); synchronized wake
  inputs with per-domain masks. C register header and a small driver in `sw/`.
- Per power domain: request queue, software and dynamic mode, ON / OFF / MEM_RET / FULL_RET with
  the step sequences of the reference paper "Low Power Design Using Arm Low Power IP Components"
  (Section 6.2, Tables 1 to 3), rollback on a device or bridge deny, FAULT on an acknowledge
  timeout with software clear to OFF.
- Device channel controller: P-Channel, Q-Channel or absent slots by register, bridge slots,
  expander and sequencer distributor modes, back-out of exactly the accepted slots.
- Q-Channel combiner per bridge (N-to-1).
- Dependency matrix: row writes with cycle check (PSLVERR), closure recompute, raise of parents,
  parents wait for children, independent domains in parallel.
- Switch sequencer per domain: segmented logic and RAM switch chains, inrush grants per segment,
  programmable step delays with a prescaler, isolation, retention save and restore, reset and
  clock ordering around the steps.
- Inrush arbiter: weights against a programmable budget, latency-critical class, round robin,
  ageing, lone grant of a weight above the budget with a configuration-error flag.
- Clock controller: per gated clock a Q-Channel handshake that gates after quiescence and ungates
  before exit, idle auto-gating with hysteresis, domain stop/open/run requests.
- Clock generator per clock: glitch-free mux over the reference clock and every PLL with forced
  release of a stopped source, integer divider 1 to 16 changeable while running, technology
  clock gate (ASAP7 integrated clock gate in synthesis).
- Reset controller: power-on, warm-reset pin, watchdog pin, software system and per-domain
  resets; asynchronous assertion, release synchronized in each target clock and acknowledged,
  staged release order, reset-reason register.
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
| Back-to-back APB4 policy writes, queues with room | 0 wait states | 0 wait states over 72 PD_REQ and 48 configuration writes | `top_apb_phone` |
| Clock gate closes after the last QACCEPTn falls, output clock at or above aon_clk | 4 | 0.9 to 3.06 (625, 500 and 250 MHz outputs) | `top_clkgate_phone`, `clkrst_gate_phone` |
| 24 domains request ON at once: last finish against the inrush bound | 1.10 x bound | 3988 cycles against a bound of 3804: 1.048 x | `top_inrush_phone` |
| Wake on an OFF domain to QREQn high, minus step delays | 40 | not measured (see known issues) | none |
| Frequency change at fixed voltage after the divider switch | 16 | not measured (see known issues) | none |

Also measured: reads and checked writes take up to 14 APB wait states (`top_apb_phone`); no runt
pulse on any gated clock in any top-level test (clock monitor on every `gclk_o`).

`make lint test elab` from a fresh clone took 5.5 minutes on an 8-core machine (144 tests); a
2-core machine was not measured and will take several times longer.

`make lint` (Verilator -Wall and slang on both wrappers, Verible format check, the C driver with
-Werror) and `make elab` (Yosys: no latch, combinational loop, undriven or multiply driven net in
either wrapper) are clean. Synthesis and layout targets are not yet part of the Makefile.

## Known issues

- The PLL manager, DVFS controller and thermal manager are not built: `pll_en_o`, `pll_cfg_o`,
  `vreg_req_o`, `vreg_code_o`, `ts_req_o` and `thermtrip_o` are held at their reset values from
  flops, `pll_lock_i`, `vreg_ack_i`, `ts_ack_i` and `ts_data_i` are unused, interrupt bits 6 to 10
  stay zero and the register ranges at 0x2000 to 0x2BFF are unmapped (PSLVERR).
- Until the DVFS controller and PLL manager exist, the clock controller's DVFS and PLL hooks are
  tied idle, so the CLK_CFG registers drive every clock, including those in DVFS domains, and the
  reset controller's thermal-trip input is tied low.
- The wake-latency target (40 cycles) is not measured: dynamic mode is in the RTL but no test
  exercises it yet. The units' own cycle counts (wake synchronizer and policy about 3, six
  segments at 4 cycles each, clocks open about 7, reset release about 5 to 6, clock Q-Channel
  exit about 6, device exit about 2) add up to about 50, so the target is expected to be missed.
- The DVFS frequency-change target (16 cycles) cannot be measured until the DVFS controller is
  built.
- The coverage, formal and mutant targets of the verification plan are not yet in the Makefile;
  no formal proof has been run. `make synth` and `make pnr` do not exist yet (syn/ holds the
  constraints and flow settings only).
- An APB-only reset (presetn_i) while a read or checked write is outstanding can leave that
  command's late response to be taken by the next read: commands and responses carry no tag.
- The device channel controller has no timeout: a device or bridge that never answers holds its
  domain's request forever (the specification gives no timeout for device channels).
- After a forced source switch away from a source that has not run since power-on reset, a few
  output phases at ratio 1 on the new source can be shorter than allowed before the re-sent ratio
  applies; the forced release also assumes ACK_TIMEOUT is longer than any switch with both
  sources running, and a ratio increase together with a switch away from a stopped source takes
  two ACK_TIMEOUT periods (`clkrst_stop_phone` measures 441 cycles with a timeout of 200).
- The clock-gate latency reaches 4 aon_clk cycles in the worst case of a late-resolving
  synchronizer with an output clock at exactly 200 MHz (simulation does not model
  metastability; measured worst 3.06).
- Slot type 3 in PD_SLOT reads back as written and acts as absent.
- The top-level reference model reads which request a transition belongs to from the pins; a
  request written within about ten cycles of a transition's start can be misread, so the random
  test keeps one queue entry free per domain. In a domain whose clocks all have idle
  auto-gating it tells a denied pair through ON from a raise by its own estimate.
- Staged reset release is checked within a power domain only, not across power domains that
  power up together.
- Simulation relies on Verilator's `--x-initial-edge` so that random initial values reach every
  asynchronous reset; the assertion macros skip the initialization time step.

## Layout

`rtl/` (a folder per unit, `rtl/pkg` shared definitions, `rtl/common` cells, `rtl/*.f` file
lists), `dv/` (environment, reference model, unit and top-level tests; `dv/run_tests.py` builds
and runs every `tests.txt`), `doc/`, `syn/` (timing constraints and flow settings), `lint/`
(format flags and Verilator waivers, each with its reason), `sw/`.

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, gcc. The ASAP7 platform of
OpenROAD-flow-scripts (`FLOW_HOME`) provides the Liberty file that `make elab` reads for the
clock-gate cell.
