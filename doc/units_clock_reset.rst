Clock, reset, PLL, DVFS and thermal units
=========================================

Behaviour at the ports connected in ``arp_pmu_top``. Microarchitecture: :doc:`uarch_clk` and
:doc:`uarch_rst`.

.. toctree::
   :maxdepth: 1

   uarch_clk
   uarch_rst

Clock controller (arp_clk_ctrl, aon_clk)
----------------------------------------

One control machine per gated clock c, driving the clock's Q-Channel (``qreqn_o[c]``; inputs
through ``arp_sync2``) and the aon side of its clock generator (``gen_ctl_o[c]``).

- States of a clock: RUN (gate open, QREQn high), STOPPING (QREQn low, waiting), STOPPED (QREQn
  low, gate closed), OPEN (gate open, QREQn low), EXITING (QREQn high, waiting for QACCEPTn).
- Stop (RUN -> STOPPED): QREQn falls and ``gate_arm`` rises in the same cycle. The clock generator
  closes the gate itself once its own synchronized QACCEPTn is low (so the gate closes within the
  latency target on sources of 200 MHz and faster; see the clock generator), and reports the
  closed gate back. On QDENY high the controller drops
  ``gate_arm``, raises QREQn, waits for QDENY low and QACCEPTn high, and returns to RUN: the clock
  never stopped.
- Open (STOPPED -> OPEN): ``gate_arm`` falls; the generator opens the gate; OPEN when the gate is
  reported open. QREQn stays low.
- Exit (OPEN -> RUN): QREQn rises only while the gate is reported open; RUN when QACCEPTn is high.
  So the clock runs before its device leaves the stopped state.
- Idle auto-gating, when ``autogate_en`` is set and the domain requests RUN: QACTIVE low for
  ``hyst`` consecutive aon_clk cycles starts a stop; QACTIVE high while stopped by auto-gating
  (synchronized) opens the gate and exits at once. A deny restarts the hysteresis count.
- Domain requests (``dom_req_i[d].state``): every clock whose ``CLK_PD`` is d is driven to the
  requested state (CLKD_STOP, CLKD_OPEN, CLKD_RUN) along the transitions above (from RUN or an
  idle-gated state to OPEN goes through STOPPED; from STOPPED to RUN goes through OPEN).
  ``dom_rsp_o[d].state`` equals the request once every clock of d has reached it (a clock
  idle-gated while the domain requests RUN counts as RUN). If a clock denies during a domain
  stop, ``dom_rsp_o[d].denied`` rises, the state reported stays CLKD_RUN, and ``denied`` falls
  once the request is back at CLKD_RUN and every clock of the domain has returned to RUN (the
  clocks that had accepted the stop exit again first). ``dom_rsp_o[d].idle``: the domain requests RUN and every
  clock of d is gated by auto-gating. A domain with no clock answers at once.
- Source and divider: for a clock outside every DVFS domain (and for a clock of DVFS domain k until
  that domain's controller sends its first ratio) ``cfg_i[c].src`` and ``div_m1`` are sent to the
  generator
  whenever they differ from what it uses and it is ready (``cfg_valid``/``cfg_ready``). A source
  value above NUM_PLL is sent as the reference clock (0).
- Forced release: if the generator waits for source edges (``sw_busy``: a source switch, a ratio
  change, the ratio crossing returning to ready) for ``ack_timeout_i`` consecutive aon_clk cycles
  (0: never), ``force_rel`` rises until that wait ends. ``force_rel`` is a timeout only: the
  generator acts on it only for a source that its activity detector sees stopped (clock generator,
  below), so a wait on a running source, however slow, is never cut short and ends by itself, and
  every value of ``ack_timeout_i`` is legal for the clocks. A change that also raises the ratio
  waits first for the ratio on the old source; if that source is seen stopped once the timeout
  has passed, the new source is selected at once and the same forced release clears the old
  source's enable. Every other change that a stopped source keeps from completing is given up
  once the timeout has passed and that source is seen stopped: a switch whose new source stops
  before it has taken over (after the old source's enable is off, whether the old source fell
  normally, was cleared by the release, or never ran since power-on reset, the new source gets
  one timeout of its own), a ratio change on a source that has stopped, a ratio still in flight
  when the new source stops after taking over. The generator is then ready again with the select
  kept and its divider held (the ratio is sent again with the next change); the change counts as
  in use, and the next configuration, such as the PLL manager's fallback to the reference clock,
  is taken. A change given up resumes by itself if its source runs again before a new one is
  offered. Outcome, with a non-zero ``ack_timeout_i`` T and every source either stopped or
  running at the specification's slowest source frequency or faster: every change offered to a
  generator completes or is given up, and the generator is ready again within 8 max(T, 1024) +
  64 aon_clk cycles of taking it (1024 covers the longest wait of a change on running sources at
  the slowest source frequency and the stopped-source decision; checked by an assertion in the
  channel); with T = 0 a change waits until its source runs.
- DVFS hooks: ``dvfs_div_req_i[k]``/``dvfs_div_ack_o[k]`` (four-phase): apply ``dvfs_div_m1_i[k]`` to
  every clock of DVFS domain k, acknowledge when all are done. PLL hooks:
  ``pll_fallback_req_i[p]``/``pll_fallback_ack_o[p]`` (four-phase): move every clock whose source is
  PLL p to the reference clock, acknowledge when done; on release move them back. "Done" going
  to the reference clock also waits for every clock whose generator still uses PLL p, or has a
  change to or from it in flight, even if its CLK_CFG no longer selects p (software moved it
  meanwhile): the acknowledge, after which the PLL manager may remove the PLL output, never comes
  while a clock uses that output (assertion). The DVFS controllers and the PLL manager drive
  them.
- Status per clock: ``arp_clk_sts_t``.

Clock generator (arp_clk_gen, one per gated clock)
--------------------------------------------------

- Glitch-free mux (``arp_clk_mux``) over ``src_clk_i`` (0 reference, 1 + p PLL p), then the integer
  divider (ratio ``div_m1`` + 1, 1 to 16), then the technology clock gate (``arp_clk_gate``).
  ``clk_free_o`` is the divider output before the gate (for reset release synchronizers);
  ``clk_o`` the gated clock.
- Divider: even ratios and ratio 1 have a 50 % duty cycle; an odd ratio N > 1 has a high phase of
  (N - 1) / 2 source cycles and a low phase of (N + 1) / 2 source cycles. A new ratio takes
  effect at an output period boundary; no output pulse (high or low phase) is shorter than the
  shorter phase of the old and the new setting.
- Configuration: the source select is an aon register held stable until the mux's enables
  (synchronized back to aon) show the switch complete; the ratio crosses through ``arp_hs_cdc`` and
  its application is reported back by a toggle through ``arp_sync2``. ``cfg_ready`` returns when
  the change is complete in the output clock domain.
- Gate: enable = NOT (``gate_arm`` AND QACCEPTn low), both synchronized by ``arp_sync2`` in the
  mux output clock (the source in use), registered there only at a mux output edge after which
  the divider output is low (every edge at ratio 1; in a divided setting every edge that neither
  starts nor continues a high phase), so the gate's enable changes only in a low phase of the
  clock it gates and no pulse is cut; gate state synchronized back to aon (``gate_open``).
  Latency target: a clock gate closes within 4 aon_clk cycles of the last QACCEPTn falling at
  the pin, that is no rising edge of ``clk_o`` comes later. The last rising edge that passes
  comes at most 3 source cycles after the pin (4 with a late-resolving synchronizer), whatever
  the ratio, so the target is met on sources of 200 MHz and faster. On a slower source it is
  missed: the limit is 4 source cycles (a 19.2 MHz reference clock: up to 208 ns, 41.6 aon_clk
  cycles).
- Nothing wider than the 4-bit divider counter and its registered compare in the output clock
  domain (625 MHz).
- Source activity: one detector per source in each generator. aon_clk sends a level (a ping,
  inverted each time its echo returns) through an ``arp_sync2`` in the source's clock and takes the
  echo back through an ``arp_sync2`` in aon_clk. A free-running aon_clk counter cuts time into
  windows of 64 cycles; a source is seen stopped at the end of a whole window in which no echo
  returned, and seen running again at the end of the first window with one. Slowest source
  frequency: every source, while it runs, runs at 12.5 MHz or faster (period at most 80 ns, 16
  aon_clk cycles). An echo then returns within 3 source cycles plus 3 aon_clk cycles (51 cycles),
  so a running source is never seen stopped; a source that stops is seen stopped at most 136
  aon_clk cycles after its last edge. A source that runs slower than that is outside the
  specification: it may be taken as stopped and a forced release may cut its clock.
- Source that stops mid-switch: the mux waits for the old source's enable to fall in the old source
  domain; if the old source has stopped, aon raises ``force_rel`` after the timeout, and once the
  old source is seen stopped the generator applies it, which clears the old source's enable
  asynchronously. A stopped clock cannot glitch, so the forced release is safe; the
  microarchitecture section gives the hazard analysis. A source that stops while the generator
  waits for it in any other way (new source of a switch, ratio change, ratio crossing) makes the
  change be given up as stated under forced release above; no stopped source leaves the
  generator, and with it the clock's channel, not ready for longer than that bound. A source that
  runs is never released, whatever ``ack_timeout_i``: its change completes by itself.

Reset controller (arp_rst_ctrl)
-------------------------------

- Sources: power-on (``por_ni``, resets the controller itself and every reset domain output),
  warm-reset pin, watchdog pin (both synchronized), software system reset (``sys_rst_req_i``),
  thermal trip (``thermal_trip_i``, from the thermal manager; tied low until it is built), software
  per reset domain (``cfg_i[r].sw_assert``) and the sequencers (``pd_rst_req_i[d]``).
- System reset (warm, watchdog, software system, thermal): every reset domain output asserts; the
  reason register loads the causes seen (replacing the previous value); after the source is gone
  the reset domains release in stage order. The PMU's own registers are not reset.
- Per reset domain r: held = system reset active OR ``sw_assert`` OR ``pd_rst_req_i[RST_PD[r]]``.
  Assertion: an aon flop drives the asynchronous clear of the release synchronizer in the target
  clock (``arp_rst_sync`` on ``tgt_clk_i[r]``), so ``rst_no[r]`` falls without waiting for the
  target clock; ``por_ni`` clears it directly. Release: r may release when it is not held and every
  reset domain of a lower stage that is not held is released and acknowledged. The release
  acknowledge returns through the cell's acknowledge synchronizer to aon; ``released_o[r]``.
- ``pd_rst_ack_o[d]``: high when every reset domain of d is asserted; low when every reset domain of
  d is released and acknowledged (four-phase with ``pd_rst_req_i[d]``). A power domain with no
  reset domain answers in the next cycle.
- Reset reason (``reason_o``, ``arp_rst_cause_t``): reset only by power-on (POR value: ``por``
  bit set).

PLL manager, DVFS controller and thermal manager
------------------------------------------------

Their behaviour, the interfaces between them and the clock and reset units, their registers and
the DVFS measurement are specified in :doc:`units_pll_dvfs_thermal`; each has its own
microarchitecture section. The clock controller's side of their hooks (the PLL fallback and the
DVFS divider) is specified above.
