# Arroyo-PMU

Power, clock and reset management subsystem IP for phone application processors, in
SystemVerilog. It sits in the always-on domain under a system control processor, which programs
it through APB4, and drives the digital controls of the chip's power switches, isolation,
retention, clock gates, dividers, PLLs, voltage regulator requests and resets.

Release 1.0 is the block of the first release, signed off (identification register version 1.0).
Release 2.0 is release 1.0 with the security split, adaptive voltage scaling, the DVFS governor,
cluster idle, the energy counters and system sleep and wake; its layout, synthesis and test
command have passed on the main line (see "Release 2.0 record"), but the test command misses its
time aims (8 and 2 cores), so the identification register still reads 1.0.
The main line also carries the features after release 2.0 in RTL, each disabled at reset
(statistics, trace buffer, clock frequency monitors, droop throttle; the full-queue stall bound is
on at reset): their state is in "Features after release 2.0".

Test command: `make lint test elab coverage formal mutants`

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

## Block diagram

```
                 apb_clk                          aon_clk
 APB4 --> arp_apb_if ==cmd FIFO==> arp_regs (+arp_irq, arp_reg_access) --> irq_s_o, irq_ns_o
  PPROT     decode   <==rsp FIFO==   |  dispatcher (full-queue stall bound), configuration,
                                     |  status, events, wake masks  <---- wake_i
                                     |  unit ranges: PLL, DVFS, thermal, security, AVS, governor,
                                     |  cluster, energy, system, timer, debug, statistics, trace,
                                     |  clock monitors
 sys_sleep_req_i --> arp_sys_state --> system targets (policy units), DVFS points
 dbg_pwrup_req_i --> arp_dbg --> debug holds;  arp_wkup_timer --> wake events, timestamp
                      arp_cluster[c] --> hold of each cluster domain's target (policy units)
                      arp_energy --> energy counters, throttle cap (with the thermal cap) --> dvfs
                      arp_stats, arp_trace (RAM through arp_ram_sp) <-- every unit's status
 ring oscillators <--> arp_avs[k], busy_i --> arp_dvfs_gov[k] --> arp_dvfs[k] (step, request)
 droop_i --> arp_droop[k] (hold) ------------------------------+ throttle
                                     v                           |
                      +------ arp_pd_policy[d] <---> arp_dep_matrix
                      |          |  ^       |   raise / parents-ready / children-clear
                      |          v  | emergency OFF              |
                      |    arp_devch[d]   arp_pd_seq[d] <---> arp_inrush_arb (shared)
 devices <--P/Q slots-+          |    |     |  |  |              |
 bridges <--- arp_qch_combiner[b]+    |     |  |  +--> logic/RAM switch segments, iso, save/restore
                                      |     |  +-----> arp_rst_ctrl <-- thermal trip ----> rst_no
                                      |     +--------> arp_clk_ctrl <---> clock Q-Channels
 sensors <--> arp_thermal ------------+                  ^    ^   |      |
   thermtrip_o <--'   | caps, emergency                  |    |   v      v
 regulator <--> arp_dvfs[k] --- divider hook ------------+    |  arp_clk_gen[c]: glitch-free
                      | relock                                |  mux, divider (droop throttle),
 PLLs <-------> arp_pll_mgr --- fallback hook ----------------+  gate --> gclk_o
 (en, cfg, lock)  ^  monitor fault          ref_clk, pll_clk ------------+
                  +--- arp_clk_mon[m] (one per PLL and ref_clk) <--------+
```

## Features (built and exercised by the tests)

Release 1.0:

- APB4 slave with PSLVERR: address-class decode in apb_clk, asynchronous command and response
  FIFOs to aon_clk, posted writes with no wait state, reads and checked writes in order, each
  executed at least five aon_clk cycles after the command before it so that every status read
  shows every earlier command (as its effect, or pending or busy), pipelined register read mux; an
  APB-only reset (`presetn_i`) is a synchronized flush of the slave and commands carry an epoch,
  so no late response is ever taken by a later read; interrupts (raw, enable, status; 15 sources
  in release 1.0, every outcome of a request or a fault clear that software must act on among
  them); synchronized wake inputs with per-domain masks. C register header and a small driver in
  `sw/`.
- Per power domain: request queue, software and dynamic mode (activity, wake masks, idle
  hysteresis, floor), ON / OFF / MEM_RET / FULL_RET with the step sequences of the reference
  paper "Low Power Design Using Arm Low Power IP Components" (Section 6.2, Tables 1 to 3),
  rollback on a device or bridge deny, FAULT on an acknowledge timeout with a software clear to
  OFF that quiesces the devices first (a deny refuses the clear) and never removes power under
  clocks that did not stop (the clear is then abandoned, FAULT kept, as after a switch-off
  acknowledge timeout of the clear); a clear's outcome is reported by PD_FCLR_DONE or
  PD_FCLR_FAIL and its interrupt source, with PD_STATUS busy high until it; emergency OFF from the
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
  Q-Channel exit on the way up; a cancelled down leg is undone by the way up from its clocks-open
  stage (clocks open with the reset held, the retention restore after a save and reset, then the
  reset release and isolation off).
- Inrush arbiter: weights against a programmable budget, several grants per cycle (one per
  domain: the longest prefix of the priority order whose weights fit the slack), up to two grants
  held per domain, latency-critical class, round robin, ageing, lone grant of a weight above the
  budget with a configuration-error flag.
- Clock controller: per gated clock a Q-Channel handshake that gates after quiescence and ungates
  before exit, idle auto-gating with hysteresis, domain stop/open/run requests, the DVFS divider
  hook and the PLL fallback hook.
- Clock generator per clock: glitch-free mux over the reference clock and every PLL (sources of
  12.5 to 625 MHz) with forced release of an old source only once its activity detector sees it
  stopped, so no value of ACK_TIMEOUT cuts a running clock; every wait for source edges bounded (a
  change a stopped source blocks is parked and resumes when the source runs, ready within
  8 max(ACK_TIMEOUT, 1024) plus 64 cycles); integer divider 1 to 16 changeable while running;
  the gate enable synchronized in the source clock and changed only in a low phase of the output;
  technology clock gate (ASAP7 integrated clock gate in synthesis).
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

Release 2.0 (each unit disabled at reset, so every release 1.0 test runs with it idle; top-level
tests in `dv/tests/sec`, `avs`, `cluster`, `energy`, `mix`, `sys` and `wkup` and the security
tests of `dv/top/tests.txt`, on both configurations):

- Secure and non-secure register split: PPROT[1] carried with every command, attributes per
  power domain, DVFS domain and PLL with a write-once lock, masking of split registers, violation
  record with its secure interrupt and its lossless read-and-clear (SEC_VIOL_POP, which the
  driver uses), banked interrupt registers and the lines `irq_s_o` and `irq_ns_o`. The cluster
  range and the CLUSTER source follow the cluster domain's attribute, the AVS and governor ranges
  their DVFS domain's. Each of release 2.0's 23 interrupt sources is seen pending on each line it
  can reach by the security tests (`top_sec_src_dvfs_*`, `top_sec_src_sys_*`), checked as cover
  points by `dv/cov_check.py`.
- Adaptive voltage scaling (`arp_avs`) with per-monitor enables, failed monitors left out of
  later rounds, the STOPPED state and an up step of 1, 2 or 4 codes, and the hardware DVFS
  governor (`arp_dvfs_gov`), both through the DVFS controller; ring-oscillator monitor and
  busy-input models in the test bench, reference models of both units, and 32 top-level tests on
  both configurations and the DVFS figure's test with both enabled.
- Last-man-down cluster idle (`arp_cluster`) with the policy unit's ABORTED result: a transition
  down is cancelled up to the first switch step, the stage in PD_STATUS [26:24]; a cluster
  reference model and 21 top-level tests, among them an abort at every stage and past the point
  of no return and the member wake latency; with the energy unit, a random test of clusters,
  energy counting and budget throttling under power traffic, every model at once
  (`top_mix_random_*`).
- Energy counters and budget throttling (`arp_energy`): a cycle-exact reference model through a
  probe on the unit's ports, and 14 top-level tests on both configurations.
- System sleep and wake: the system power-state controller (`arp_sys_state`, the sleep handshake
  `sys_sleep_req_i` / `sys_sleep_ack_o`), the wake-up timer (`arp_wkup_timer`) and the debug power
  requests (`arp_dbg`, `dbg_pwrup_req_i` / `dbg_pwrup_ack_o`), with ranges 9 to 11 and sources
  20 to 22; reference models of the three units, the register model of their ranges, and top-level
  tests on both configurations of moves, sleep and wake by each cause, races, partial entries,
  FAULT and abort during a move, the emergency and the trip, DVFS points per row, timer matches,
  the timestamp carry, debug requests in every case the specification lists (a fault clear under
  a request with the switch still failing, and a request on a FAULT domain's parent, among them:
  `top_dbg_fclr_*`), a RELEASE or an unnamed move landing during a transition (`top_sys_cut_*`),
  and random tests of system states, timers, debug requests and power traffic together
  (`top_sys_mix_random_*`, among them a 10-round Phone run, `top_sys_mix_random_phone_s1_r10`).

## Features after release 2.0 (in RTL, wired at the top level)

Not part of release 2.0. Each is disabled at reset but the stall bound; shared definitions in the
specification's section "Features after release 2.0: shared definitions", each unit in its own
section. Tests in `dv/tests/obs` and `dv/tests/safe`, written from the specification by others
than the designers.

- RAM wrapper (`arp_ram_sp`): one-port RAM in flops up to 4,096 bits, else tiles of the ASAP7
  macro `fakeram7_128x64` (a black box from its Liberty view in `make elab` and the flow; the
  project's own simulation model in `dv/models`). Phone holds 16 tiles (trace 8, statistics 8),
  Bring-up one (the trace).
- Statistics unit (`arp_stats`, range 12): per domain the residencies of five state classes,
  entries, DENIED / ABORTED / FAULT counts and the longest transitions, totals in RAM with a
  round-robin read-modify-write flush, snapshots, freeze, clears, clear walk after reset; the
  bound of its pending counters proved by SymbiYosys (`fv_stats_pend`, 1, 3 and 24 domains). A
  cycle-exact model and 5 top-level tests (residency, a change at every flush phase, saturation
  from a deposit; Bring-up and, for residency and saturation, Phone).
- Trace buffer (`arp_trace`, range 13, secure only): 64-bit timestamped records of domain
  transitions (with what asked for them: the policy unit's new `cause`), DVFS points, PLL events,
  thermal events, system moves, sleep and wake, security violations; pending flags, round-robin
  arbiter, FIFO, lost count, wrap, stop when full, trigger with post-trigger count. A model of its
  records and RAM accesses and 16 top-level tests (burst, wrap, trigger, filters, clear walk,
  both worlds, random, the ring wrapped and stopped full at each configuration's depth, the
  ABORTED end, PLL loss, relock and lock, thermal and emergency records checked against the
  stimulus and the units' status registers, and clock monitor faults and droop throttle starts,
  types 11 and 12, checked against CM_STATUS and DVFS_DROOP_CNT).
- Full-queue stall bound: a PD_REQ to a full queue waits at most QSTALL_LIMIT aon_clk cycles
  (reset 0x100000, never unbounded), then is dropped and reported by PD_QOVF and source QOVF (23);
  `top_qbound_hold_*`.
- Droop throttle (`droop_i` per DVFS domain, `arp_droop` and each clock generator): the domain's
  clocks at twice their ratio (at most 16), changed at period boundaries, held a programmed
  number of aon_clk cycles after the input falls; DVFS_DROOP, DVFS_DROOP_CNT, the status and
  event bits; `top_droop_ratio_*`, `top_droop_short_*`, `top_droop_change_*`; with a DVFS
  divider change, a voltage step and a PLL fallback in flight, on every DVFS domain and its PLL,
  `top_droop_div_*`, `top_droop_vstep_*`, `top_droop_fb_*`.
- Clock frequency monitors (`arp_clk_mon`, range 14, source CLKMON 24): one per PLL and one for
  ref_clk, windows timed in aon_clk, counts through the handshake crossing, range and no-edge
  faults, the PLL manager's fallback and relock on a fault. A cycle-level reference model of
  the monitors (windows, rules 1 to 4, counts against the test bench's clock edges, status,
  events, the interrupt source, the fault taken as a lock loss) and 8 top-level tests on both
  configurations with the PLL model's frequency error and stop and the reference clock's period
  and stop (`top_clkmon_*`: run count, limits at the edge, fallback and relock, stopped clocks,
  a stop during a mux switch, the reference clock, PLL off or relocking, registers, interrupt
  and security).

## Configurations

| | Phone (`arp_pmu_phone`) | Bring-up (`arp_pmu_bringup`) |
|---|---|---|
| power domains / device slots each | 24 / 4 | 3 / 2 |
| gated clocks / PLLs | 64 / 8 | 8 / 2 |
| DVFS domains / operating points | 4 / 16 | 1 / 4 |
| thermal sensors / reset domains | 8 / 32 | 2 / 4 |
| logic / RAM switch segments | 4 / 2 | 2 / 1 |
| queue depth / bridges / wake inputs | 4 / 8 / 32 | 2 / 2 / 4 |
| ring oscillators / busy inputs per DVFS domain | 2 / 4 | 1 / 2 |
| clusters / members each, up to | 4 / 8 | 1 / 2 |
| system states / wake-up comparators | 8 / 4 | 4 / 2 |
| after release 2.0: trace records / clock monitors / droop inputs | 1,024 / 9 / 4 | 128 / 3 / 1 |

Topology tables (clock to power domain, clock to DVFS domain, DVFS domain to PLL, reset domain to
power domain and clock, bridge to domains) are parameters set in each wrapper.

## Measured results

Figures from `make test` (Verilator, fixed seeds, random initial flop values), Phone unless
noted, in aon_clk cycles. Each is checked by the named test, which fails on a miss.

| Target (the specification's) | Limit | Measured | Test |
|---|---|---|---|
| Wake on an OFF domain to QREQn high, minus step delays | 40 | 34 (33 to 34 over four wake-edge phases, with and without step delays); Bring-up 28 | `top_wakelat_phone` |
| Clock gate closes after the last QACCEPTn falls (last rising edge of the clock) | 4 | 2.26 worst over a 625 MHz PLL and the 250 MHz reference at every ratio 1 to 16 (32 settings); on the 19.2 MHz reference up to 4 source cycles (41.67 aon_clk cycles; a miss, see "Known issues"; one run measured 29.99) | `top_clkgate_lat_phone`, `top_clkgate_lat_ref19_phone`, `top_clkgate_phone`, `clkrst_gate_phone` |
| 24 domains request ON at once: last finish against the inrush bound | 1.10 x bound | 1.049 x bound (budget 16, weights 4, 100-cycle charges); 1.000 with the reset budget and weights and switches answering at once (39 of 39 cycles); budget 11 missed (see "Known issues") | `top_inrush_phone`, `top_inrush_rate_phone`, `top_inrush_rate_b11_phone` |
| Back-to-back APB4 policy writes, queues with room | 0 wait states | 0 wait states | `top_apb_phone` (and a check in every test) |
| A status read right behind a command shows it (the register section's ordering rule) | read executes 5 aon_clk cycles or more after the command | 5 in every pair; up to 22 apb_clk wait states for a read right behind a posted write (14 otherwise) | `top_order_unit_phone`, `top_order_pd_phone`, `top_pll_retry_phone` |
| Frequency change at fixed voltage after the divider switch | 16 | 15.00 (worst of 240 ordered ratio pairs, ratio 16 -> 3); Bring-up 11.00 (ratio 4 -> 3) | `pdt_dvfs_meas_phone` |
| Release 2.0: a member's wake with its cluster down to the member's QREQn high, minus both domains' step delays | 80 | 79 (73 to 79 over wake-edge phases and idle modes); Bring-up 67 | `top_cluster_lat_phone` |
| Release 2.0: a wake input during system sleep to QREQn high of the wake row's first domain, minus its step delays | 40 | 34 (33 to 34 over four wake-edge phases); Bring-up 28 | `top_sys_wakelat_phone` |
| Release 2.0: every domain in the wake row: whole wake against the inrush bound | 1.10 x bound | 1.044 x bound; 0.974 with the reset budget and weights and switches answering at once; Bring-up 1.000 | `top_sys_inrush_phone`, `top_sys_inrush_rate_phone` |
| Release 2.0: the DVFS figure with AVS and the governor enabled | 16 | 14.56 (ratio 16 -> 15) | `pdt_dvfs_meas_avs_gov_phone` |
| After release 2.0: 24 domains end a transition in one cycle, trace enabled: records kept, in arbiter order | 24 of 24, none lost | 24 of 24 (cycles 1,084 to 1,107 for ends in cycle 1,082) | `top_trace_burst_phone` |
| After release 2.0: droop input's rise to the first slowed output period, minus one output period, in source-clock cycles, over every ratio and input phase | 4 | 2.380 worst (at ratio 1); Bring-up 2.739 | `top_droop_ratio_phone` |

Also measured by `make test`: no runt pulse on any gated clock in any top-level test (clock
monitor on every `gclk_o`); every running clock against its expected source and ratio, and every
clock of a DVFS domain against the rail, in the PLL, DVFS and thermal tests; full mode-pair
coverage (all 12 pairs on every domain, a deny at every chain position in both distributor
modes) and the test plans' other cover points, checked by `dv/cov_check.py` on both
configurations.

## Release 2.0 record

What was run on the main line's RTL of this record (the read ordering, the abort undo, the
inrush arbiter's several grants per cycle, the clock generator's forced release and gate enable,
the crossing and port constraints, the features after release 2.0, PD_STATUS busy through a
fault clear with a clear's switch-off timeout reported as its abandon, and the cluster unit's
judging after a rise of the enable). Commits e179ba2 and 0fb3680 have the same RTL, constraints
and flow files (between them a test, its test plan row and test times); the commits after
0fb3680 change one RTL comment (the cluster unit's) and documents only.

- `.ci/run` (the test command) in a fresh clone with an empty HOME on 0fb3680, on this 8-core
  machine (AMD EPYC; the same command of f3aaf0e took 45 minutes 15 seconds on the Intel Xeon at
  2.00 GHz of the earlier records) with `make synth` on Phone beside it for its first 17 minutes:
  passed in 18 minutes 58 seconds. Lint and elab passed; `make test` ran 563 tests (31
  builds, the proofs in the same pool) in 961 s: 562 passed and the listed known failure
  `top_inrush_rate_b11_phone` failed; the functional coverage check passed (every mode pair on
  every domain, a deny at every chain position, the six corner cases, every trace record type 0
  to 12); line and branch coverage 1520 of 1536 lines (99.0 %) and 1758 of 1790 branches
  (98.2 %), lowest `top` (3 of 4 branches) and `pll` (70 of 74); `make formal`: 43 proof tasks
  passed (the inrush arbiter's three-domain proof in nine tasks), the slowest 67 s; `make
  mutants`: 60 run, 54 killed by their named tests, 6 proved equivalent (each proof passed in the
  run), none waived, in 165 s. The same `.ci/run` of 0fb3680 in a fresh clone pinned to two CPUs
  (`taskset -c 0,1`, the machine otherwise quiet) passed in 61 minutes 57 seconds with the same
  verdicts, coverage and proofs (`make test` 3,276 s, `make mutants` 428 s); that of c5bf3f7 (the
  fault clear's RTL, one test fewer) pinned to two CPUs of the Intel machine took 159 minutes 43
  seconds, above CI's 120 minutes (`make test` 8,652 s, `make mutants` 903 s).
- `make pnr` on Bring-up: all 40 units laid out from one settings file and one constraints file
  (the block's flattened synthesis, 85,995 cells, is above the 40,000 cells up to which it is laid
  out whole), every one passed: every net routed, 0 router DRC violations, no negative setup or
  hold slack at WC and BC (worst setup +368.8 ps, the reset controller's target clock; worst hold
  +13.2 ps at BC, the register block), every crossing under its maximum delay. 37 units are from
  the one-command run on c1a9ee8 (`PNR_CORES=5`, 3 hours 46 minutes), whose sources they still
  are but for two comments in the shared package; the policy unit and the switch sequencer were
  laid out again on 98c459e (`make pnr PNR_UNITS="pd_policy pd_seq" PNR_CORES=4`, 17 minutes,
  both passed the same checks; the policy unit's RTL has changed by one comment since), and the
  cluster unit, whose RTL changed, on e179ba2 with `make pnr PNR_UNITS="cluster" PNR_CORES=4`
  (4.7 minutes; passed the same checks: setup WC +1331.8 ps, hold BC +19.2 ps), which then ran
  `make gate`: passed, in Icarus from X every control output at its reset value in reset and
  known after it, the DONE interrupt 39 and 40 aon_clk cycles after the PD_REQ writes to ON and
  OFF, every check of the directed sequence (`doc/synthesis.rst`).
- `make synth` on Phone of e179ba2 (`SYN_CORES=2`, 63 minutes, with the cluster unit's layout and
  the test command's run beside it for part of the time) passed: 483,890 cells, 73,186.5 um^2,
  setup WNS aon_clk +1538.2, apb_clk +943.6, `ref_clk` and every PLL source +622.7 ps, TNS 0,
  every crossing under its maximum delay, only the 64 named `gclk_o` endpoints unconstrained.
  `make synth CONFIG=bringup` of e179ba2 passed (4 minutes): 85,995 cells, 12,658.8 um^2, setup
  WNS aon_clk +2335.4, apb_clk +921.3, `ref_clk` and every PLL source +614.8 ps, TNS 0 (the
  flattened timing of the paths between the laid-out units).

Release 1.0's sign-off record (commit 7bb4ae9 for its layout of the whole Bring-up block: 34,088
cells after synthesis, every net routed, 0 DRC violations, no negative slack at either corner)
is in `doc/synthesis.rst`.

`make lint` (Verilator -Wall and slang on both wrappers, Verible format check, the C driver with
-Werror, no code line past 100 columns) and `make elab` (Yosys: no latch, combinational loop,
undriven or multiply driven net in either wrapper; the RAM macros black boxes) are clean.

## Known issues

One list; a line and its reason each.

Release 2.0's closure:

- The unit-by-unit layout times each unit alone against port budgets (30 % of the period each
  side), so a path through two units and the top-level glue are timed only before placement
  (`make synth CONFIG=bringup`), and its hold budget between units assumes a balanced clock
  tree: the block's flattened synthesis is above the 40,000 cells up to which it is laid out
  whole (`doc/synthesis.rst`).
- The test command's time depends on the machine, and no speed work was done: on this AMD EPYC
  machine `.ci/run` took 18 minutes 58 seconds on 8 cores and 61 minutes 57 seconds pinned to two
  CPUs (within the aims of about 30 and 100), but on the Intel Xeon at 2.00 GHz of the earlier
  records 45 minutes 15 seconds and 159 minutes 43 seconds, above CI's 120-minute limit, so a
  two-core CI machine as slow as that one would stop it; the Phone build and tests take 5,123 of
  the 6,115 slot-seconds of the two-CPU run's `make test` here.
- The identification register reads version 1.0: release 2.0's closure is not declared while the
  test command's time aims are met on one machine and missed on the other (above); changing it is
  an RTL change after this layout.
- The shared packages are kept out of the line and branch figures: with the ranges 12 to 14
  served, Verilator placed 184 points in the register package's decode functions (24 hit, line
  figure 89.0 %), for a reason not found; the modules that call them are covered.

Release 1.0 (none is a data corruption or a hang):

- The inrush arbiter's three-domain induction is proved as nine assume-guarantee tasks, not one
  (one task is undecided after 26 minutes); the formal test plan gives the soundness argument.
- Clock gate latency misses 4 cycles on sources slower than 200 MHz: up to 4 source cycles (41.67
  aon_clk cycles on the 19.2 MHz reference; one run of `top_clkgate_lat_ref19_phone` measured
  29.99 at ratios 1 and 2), since the acceptance is synchronized in the source clock (3 to 4
  source cycles); met on every source of 200 MHz and faster at every ratio
  (`top_clkgate_lat_phone`).
- The inrush target at a budget of 11 with switches that answer at once is missed: 73 cycles
  against a bound of 39 (1.87, `top_inrush_rate_b11_phone`, a listed known failure), since each
  grant holds its weight about four cycles (grant, segment enable flop, two-flop acknowledge
  synchronizer) and about 21 cycles of each sequence lie outside its segments, neither of which
  the bound counts; the Bring-up rate tests (3 domains, 9 segments) cannot fail on a
  one-grant-per-cycle arbiter.
- A source stopped for 64 aon_clk cycles or more that restarts within about 4 cycles of the forced
  release can have its first pulse cut, and a source slower than 12.5 MHz may be taken as stopped:
  the release cannot tell a late edge from none (the clock generator section states the race).
- An abort's undo of a cancelled down leg waits for the clock controller's OPEN and, after a save,
  the restore, with no specified limit, and its RUN wait starts its timeout only after the
  isolation delay: the order the sequences section requires.
- The reference model compares CLK_STATUS from each change's window and does not follow the DVFS
  ratio, a PLL fallback or a stopped source (`clkrst_stop` and `pdt_pll_mux` poll unchecked);
  PD_STATUS busy is compared only where the pins fix it (low with no transition possible, high
  while the domain's record spans the read or a fault clear can have no end yet); the tests that
  read it high on purpose are `top_order_pd` and the fault clear tests (`top_fclr_busy_*`).
- The scoreboard's bound on a software reset's release (14 cycles, releases seen at 6 to 10)
  includes the command's arrival window and no sequencer's lower-stage release, since no test runs
  a transition while software holds a reset domain (`clkrst_rstswon_*` releases with it ON).
- The C driver is not run in simulation: Verilator does not allow timing controls in DPI-exported
  tasks; `top_pll_retry` mirrors `arp_pmu_pll_enable` step by step.
- The Phone top-level build has no line coverage, for its build and run time; the line and branch
  figures cover the unit benches and the Bring-up top level.
- Waits with no bound, by the software's choice: a PLL lock wait with lock timeout 0 (also a lock
  held high after a disable, which holds OFF_WAIT), the PLL fallback and a forced clock switch
  with ACK_TIMEOUT 0, and with trip timeout 0 a masked domain in FAULT holding the thermal OFF step.
- The reference model accepts a dynamic-mode fall below ON up to about 3 cycles early and a start
  up to 12 late, and takes a PD_SLOT write's slot types at once; exact counts are checked at the
  pins by `top_dyn_act` only, and the dynamic tests do not exercise the late-start bound.
- The model does not compare bridge-slot timeout bits once a bridge handshake at the pins is long,
  and would predict no FCLR_DONE for a fault clear that changes nothing at the pins (no test makes
  one): it cannot tell the two cases from the pins.
- The thermal freeze check cannot tell a clock stop from idle gating while QACTIVE has been low for
  the hysteresis, and `pdt_emerg_freeze` misses a fault that removes only the freeze's start guard
  (its later stimuli are flushed queue writes; `pdt_emerg_timeout` covers that path).
- Not tested: a lock drop while a relock enters the fallback (the PLL model cannot see that state),
  a stuck lock on a DVFS domain's PLL, a lock loss during a DVFS relock on a domain other than 0.
- The synthesis constraints depend on instance names of the clock generator and reset controller
  (they stop with an error when one is missing), and time the output clocks by propagating the
  source clocks at ratio 1: clock tree synthesis refuses a generated clock per source on one net.
- Simulation relies on Verilator's `--x-initial-edge` so that random initial values reach every
  asynchronous reset, and the assertion macros skip the initialization time step.
- Gate-level simulation runs the synthesized netlist without cell delays; the routed netlist is
  not simulated.
- Mutant M27's line left the RTL when the register block's unit ranges became an array; its row is
  kept as removed and the draw's next line takes its place (`dv/mutants/mutants.tsv`).

Release 2.0 units:

- Cluster idle: the member wake latency is 79 of 80 cycles worst (a margin of one cycle), and no
  test checks the configuration error's absence after a valid CL_CTRL write naming a new domain on
  Bring-up (the fix's assertions check it in every test).
- Cluster idle: CL_CTRL idle-mode writes at least every second cycle keep a cluster's causes
  unjudged (the configuration error section's rule, counted from the last change), so an error
  arising meanwhile (a shared domain, a removed parent bit) is not presented while they last and
  a cluster in COUNT or HOLD goes on (a scratch proof found it; no second holder: the other
  cluster stays in IDLE).
- Cluster idle: the reference model takes the causes from the cycle a write is certainly in force,
  without the judging window after it, so a CL_STATUS read within about four cycles of the write
  could be mispredicted (no test reads that early); in `top_cluster_share_en_phone` a double hold
  in the rounds with the enable written on, off and on is caught by `a_one_holder` alone.
- Energy counters: saturation is tested from a bench deposit a few counts below 2^48 - 1, not by
  counting (about 16.8 million cycles); a budget group's window energy includes its secure
  domains' energy, shown to the owner of its DVFS domain (the register section's rule).
- Security split: `top_sec_map_phone` reads the whole map from both worlds at reset and a sample of
  each range per attribute setting (about 500 s on Phone), and the model does not compare PD_STATUS
  busy and mode or the CLK_STATUS gate and QREQn bits while a transition may be in flight.
- System sleep and wake: the system model accepts either outcome when the target falls within a
  cycle of a transition's close (`top_sys_cut_*` checks the decided cases); the random test makes
  debug edges and wake causes only where the models fix their order and keeps dynamic-mode domains
  out of the rows; the timestamp carry is reached from a bench deposit of the timer's counter.
- The second mutant draw's Phone run of the AVS-round test (`top_mut2_avsent`, 720 s) is not in the
  suite, for its time; its Bring-up run kills mutant M50.

Features after release 2.0 (not part of release 2.0):

- Clock frequency monitors: a PLL that locks at a wrong frequency is relocked at the same setting
  again and again, one loss each (no escalation to the PLL's error state); not tested: windows
  below the minimum, the 19.2 MHz reference, a fault in the cycle of a lock loss or a request,
  FB_EN on a DVFS domain's PLL, a re-enable after a frozen handshake, the count's saturation; the
  model takes the judged input and, where a window's answer is uncertain, NO_ANS from the design.
- Droop throttle: not tested during a DVFS relock, a fallback whose PLL clock stops, a software
  source switch or a clock gate change; EN = 0 with the input high only on DVFS domain 0 at one
  ratio; the whole-phase check is in the droop tests' recorders, not in the clock monitor every
  test runs (it does not know the ratio in use); in `top_droop_vstep_*` the throttle's IRQ_DVFS
  event is not told apart from the move's own done event.
- Droop interaction tests (`top_droop_div_*`, `_vstep_*`, `_fb_*`): the failure probes on a copy
  did not break the DVFS_EVT set and clear, "no throttled period", "fewer than 8 edges" and the
  PLL-setting checks, so those are not shown to fail; the kept-period check watches one clock of
  one other DVFS domain and the clock outside every DVFS domain; the idle frequency-change figure
  takes 12 ratio pairs and is checked on DVFS domain 0 only, and a HOLD rewrite during a hold is
  not allowed for by the clock check.
- Stall bound: `top_qbound_hold_*` checks the drop time within a window of 7 cycles; PD_QOVF from
  the non-secure world and QOVF in the non-secure bank are not tested.
- Trace buffer: the ABORTED, PLL, thermal and emergency records are tested in one directed test
  (no lock error, critical sensor or emergency by a sensor or the timeout); at Phone depth stop
  when full reads back only the ring's first and last 32 words; `top_trace_cmdroop_*` checks the
  clock monitor records (type 11) of monitors 0, NUM_PLL/2, NUM_PLL - 1 and the reference clock's
  and the droop records (type 12) of every DVFS domain, none lost, and makes no no-edge fault with
  fallback; records pending at a stop or restart are discarded uncounted (the trace section's rule).
- Statistics unit: its read value is the RAM output plus an unregistered 32-bit add; the Phone
  residency test checks four domains (0, 1, 12, 23) and the flush-phase test runs on Bring-up
  only; its pending counters' bound assumes reads of its range at least two cycles apart (the
  register block gives four; an assertion checks it).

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
draw); for `make synth`, `make pnr` and `make gate` the OpenROAD flow scripts in `FLOW_HOME`
with the ASAP7 platform (whose Liberty files `make elab` also reads for the clock-gate cell and
the RAM macro) and Icarus Verilog.
