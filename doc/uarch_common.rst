Common cells: microarchitecture
===============================

Structure, latency, reset behaviour and hazards of the cells in ``rtl/common``. Ports and
behaviour at the ports are in :doc:`common`. Latencies are counted in edges of the receiving
clock; "two to three" means two when the first synchronizer flop resolves before the next edge
and three when it resolves late or the input changes just after an edge.

General rules
-------------

- Every flop has an active-low asynchronous reset, including the FIFO storage and the data
  registers of ``arp_hs_cdc`` (so a design started from X leaves reset with every output known).
- Synchronizer flops are the two flops of ``arp_sync2`` and nothing else; no cell synchronizes with
  a flop of its own. Their input path is asynchronous: the SDC gives it a false path or a maximum
  delay, and layout keeps the two flops together.
- A multi-bit value crosses without a synchronizer only where a handshake holds it stable for at
  least two receiving edges before the receiver uses it (``arp_hs_cdc`` data, FIFO entries). These
  paths need a maximum delay of one receiving period in the SDC.
- Each cell's two ends are reset from one source, each through its own reset synchronizer. A reset
  of one end alone is outside the cells' contract (see each cell below).
- Assertions use the macros of ``arp_assert.svh``. Single-expression properties use
  ``ARP_ASSERT_EXPR`` so that the formal flow can read them. The reset inputs are sampled by the
  assertions' reset qualifier, which Verilator reports as SYNCASYNCNET; each such port carries a
  ``lint_off SYNCASYNCNET`` waiver with that reason.

arp_sync2
---------

Two flops per bit (``meta_q``, ``sync_q``) on the rising edge, reset to ``RESET_VAL``. ``q_o`` is
``sync_q``. Latency two to three edges. Bits are independent: for a multi-bit value the receiver
may see a mix of old and new bits for one edge, so only levels, Gray codes or handshake-held values
go through it.

arp_rst_sync
------------

- A ``STAGES``-flop shift chain on ``clk_i`` cleared by ``arst_ni`` and shifting in one; ``rst_no``
  is its last flop, or ``arst_ni`` itself when ``test_en_i`` is high (a plain mux, so the reset tree
  is controllable from the pin in scan).
- Assertion is asynchronous (zero clock edges). Release: ``rst_no`` rises at the ``STAGES``-th
  rising edge after ``arst_ni`` rises (``STAGES`` + 1 if the first flop resolves late).
- Acknowledge: ``rst_no`` through an ``arp_sync2`` on ``ack_clk_i``, reset by ``ack_rst_ni AND
  arst_ni``. ``rel_ack_o`` rises two to three ``ack_clk_i`` edges after ``rst_no`` and falls at once
  with ``arst_ni``. When ``arst_ni`` rises the acknowledge flops leave reset asynchronously to
  ``ack_clk_i``, but their input is still low (``rst_no`` needs at least one ``clk_i`` edge), equal
  to their reset value, so the release cannot leave them metastable. A glitch of the AND can only
  coincide with a real reset of one of its inputs.
- Assertions: ``rst_no`` is low one edge after ``arst_ni`` is seen low (outside test); a reported
  acknowledge implies ``rst_no`` high.

arp_pulse_sync
--------------

- Source: a toggle flop flips on ``src_pulse_i`` while not busy. Destination: ``arp_sync2`` of the
  toggle, a flop holding the last value seen, ``dst_pulse_o`` = their XOR. The destination's held
  toggle returns through an ``arp_sync2`` into the source; ``src_busy_o`` = source toggle XOR
  returned toggle.
- Latency: ``dst_pulse_o`` is high for the destination cycle after the second (or third) rising
  destination edge following the source edge that took the pulse. ``src_busy_o`` is high for three
  to four destination cycles plus two to three source cycles. Minimum spacing of pulses is that
  busy time.
- A pulse while busy is dropped (the toggle does not flip) and flagged by an assertion; dropping it
  keeps the two toggles consistent, where flipping would cancel the pending pulse. The
  destination assertion checks that ``dst_pulse_o`` is never high two cycles in a row.
- Reset of one end alone may make the toggles differ: one spurious pulse or one lost pulse.

arp_hs_cdc
----------

- Source: request flop ``src_req_q``, holding register ``src_data_q`` (loaded on accept), and the
  synchronized acknowledge. ``src_ready_o`` = NOT request AND NOT acknowledge, so a new transfer
  starts only after the previous four-phase cycle has completely finished.
- Destination: synchronized request, acknowledge flop ``dst_ack_q``, output valid ``dst_valid_q``
  and output register ``dst_data_q``. The destination loads (``dst_load``) when the request is high
  and not yet acknowledged and the output register is free or being read in the same cycle; the
  load raises the acknowledge and ``dst_valid_o``. The acknowledge falls after the request is seen
  low. So one transfer may be waiting in ``dst_data_q`` while the next is already held in
  ``src_data_q``; neither is overwritten before it is taken.
- Latency: ``dst_valid_o`` rises three edges (four if late) of ``dst_clk_i`` after the accepting
  source edge. Full cycle until ``src_ready_o`` returns: about six destination plus five source
  cycles (request, acknowledge, request low, acknowledge low, each through a synchronizer and a
  flop).
- ``src_data_q`` is stable from the request's rise until the acknowledge returns; at the
  destination load it has been stable for at least the two synchronizer edges.
- ``src_valid_i`` may fall without being taken (nothing is captured then); the cell imposes no
  hold rule on the source.
- Assertions: held data stable while not ready; no accept while a transfer is pending; destination
  output held (valid and data) until ``dst_ready_i``; the destination loads only an
  unacknowledged request.

arp_async_fifo
--------------

- Pointers of ``log2(DEPTH) + 1`` bits (one wrap bit). Each side keeps a binary pointer (entry
  address and increment) and a registered Gray copy computed from the next binary value, so the
  Gray register changes one bit per increment and has no combinational glitch at its output.
- Full (write side): write Gray equals the synchronized read Gray with its two top bits inverted.
  Empty (read side): read Gray equals the synchronized write Gray. Both are comparisons of flops,
  one short compare in front of ``wready_o`` / ``rvalid_o``.
- Storage: ``DEPTH`` registers of ``WIDTH`` bits, written in ``wclk_i`` with one enable per entry;
  ``rdata_o`` is a ``DEPTH``-to-1 mux on the read pointer (first-word fall-through). An entry is
  read only when the synchronized write pointer has passed it, that is at least two read edges
  after it was written, and it is not rewritten until the synchronized read pointer has passed it.
- Latency: a word written at a write edge is visible two to three read edges later; freed space
  two to three write edges after the read edge. The status each side sees is late, never early:
  the FIFO may report full or empty for two to three extra cycles, never the reverse.
- Throughput: one word per cycle on each side while neither status blocks. A continuous stream
  is sustained only when ``DEPTH`` covers the pointer round trip (write, synchronize, read,
  synchronize back); that figure was not measured here.
- Elaboration checks: ``DEPTH`` a power of two, 2 to 64; ``WIDTH`` x ``DEPTH`` at most 4,096 bits.
- Assertions (single expressions): no write when full, no read when empty, each registered Gray
  pointer changes by at most one bit, each Gray pointer matches its binary pointer, occupancy seen
  from either side at most ``DEPTH``. Concurrent: the head entry and ``rvalid_o`` hold until read;
  ``rdata_o`` known while ``rvalid_o``.
- Reset of one end alone leaves the pointers inconsistent; the integration resets both ends
  together.

arp_clk_gate
------------

- With ``SYNTHESIS`` defined: one ASAP7 ``ICGx1_ASAP7_75t_R`` with ``CLK`` = ``clk_i``, ``ENA`` =
  ``en_i``, ``SE`` = ``test_en_i``, ``GCLK`` = ``clk_o`` (pin names from the platform's standard
  cell Liberty and Verilog model: a latch transparent while ``CLK`` is low capturing ``ENA OR SE``,
  then an AND with ``CLK``).
- Otherwise: the same function written as an ``always_latch`` transparent while ``clk_i`` is low
  and an AND. This latch exists only in simulation; the elaboration check reads the cell with
  ``SYNTHESIS`` and finds no latch.
- Latency: the enable value present before a rising edge decides that edge. ``clk_o`` carries only
  whole high phases of ``clk_i``.
- Assertion: the enable is known at each rising edge.

arp_clk_mux
-----------

Structure per source *i*, all in the domain of ``clk_i[i]``:

- ``sel_dec[i]`` = (``sel_i`` == *i*); ``others_on[i]`` = OR of the enables of every other source;
  request ``en_req[i]`` = ``sel_dec[i]`` AND NOT ``others_on[i]``.
- Enable chain: an ``arp_sync2`` (two rising-edge flops) on the request, then a falling-edge flop
  ``en_q`` = ``en_o[i]``. The request is asynchronous to source *i* (``sel_i`` comes from the
  output clock domain, the other enables from their own sources); the two rising-edge flops are its
  synchronizer, the falling-edge flop moves the change into the low phase of source *i*.
- Chain reset: ``rst_ni`` AND NOT (``force_i`` AND NOT ``sel_dec[i]``).
- Output: ``clk_o`` = OR over *i* of (``clk_i[i]`` AND ``en_q``), plain two-input ANDs and one OR.
  No latch (the falling-edge flop is a flop) and no loop (enables are flop outputs).

One synchronizer per source samples the OR of the other enables, rather than one per pair of
sources. This is safe because the OR cannot glitch: while source *i* is not yet enabled, the other
enables only fall (only the selected source may rise, and it is *i*), so the OR falls once, at the
last of them; while *i* is enabled, every other enable is off and stays off, so the OR is a
constant. ``sel_i`` is stable for the whole switch; a decode glitch at the moment ``sel_i`` changes
is masked because the old source is still enabled then, which holds every other request low.

Latency, switching from running source *a* to running source *b* (``sel_i`` changes):

- ``en_o[a]`` falls at the falling edge after two to three rising edges of *a*.
- ``en_o[b]`` rises at the falling edge after two to three rising edges of *b*, counted from the
  fall of ``en_o[a]``.
- So ``clk_o`` is low between the last high phase of *a* and the first high phase of *b*, for
  about 2.5 to 3.5 periods of *b*.
- After ``rst_ni`` rises the selected source turns on after two to three rising edges and one
  falling edge of that source.

Hazard analysis:

1. Both sources running: ``en_o[a]`` changes only while *a* is low, so the last high phase of *a*
   on ``clk_o`` is whole; ``en_o[b]`` changes only while *b* is low and only after ``en_o[a]`` has
   been seen off through the synchronizer, so the first high phase of *b* is whole and cannot
   overlap *a*. No pulse on ``clk_o`` is shorter than a phase of either source.
2. Old source stopped low: ``en_o[a]`` cannot fall (its chain has no clock). ``clk_o`` is low
   (AND with a low clock). The clock controller raises ``force_i`` after its timeout; the chain of
   *a* is cleared asynchronously, ``en_o[a]`` falls while *a* is low, nothing is cut, and *b* turns
   on as in case 1.
3. Old source stopped high: ``en_o[a]`` is on and ``clk_o`` is held high. Clearing ``en_o[a]``
   by ``force_i`` ends that high phase; it has lasted at least the timeout, longer than any phase
   of any source, so the falling edge on ``clk_o`` ends a long phase, not a runt.
4. Old source restarting while ``force_i`` is high: its chain is held in reset and its enable
   stays off. When ``force_i`` falls the chain leaves reset with its request low (not selected),
   equal to the reset value, so the asynchronous release cannot make a flop metastable or turn the
   enable on.
5. ``rst_ni`` release: asynchronous to every source; the selected source's first flop may go
   metastable (its request is high), which the second flop absorbs; the falling-edge flop sees
   only the resolved value.
6. Chain reset glitches: the reset term changes only when ``force_i`` or ``sel_i`` changes.
   ``force_i`` must be a flop output and ``sel_i`` must not change while ``force_i`` is high; with
   ``force_i`` low the term is masked whatever ``sel_i`` does.
7. Usage errors not handled: changing ``sel_i`` before the switch completes can enable two
   sources (flagged by the assertions below); a selected source that is not running never turns
   on and ``clk_o`` stays low (the clock controller's timeout reports it); a ``sel_i`` at or above
   ``NUM_SRC`` turns every source off.

Assertions, written per source domain because each enable lives in its own domain:

- in domain *i*: while ``en_o[i]`` is on, no other enable is on;
- in domain *i*: ``en_o[i]`` rises only while ``sel_i`` selects *i*;
- in domain *i*: while ``force_i`` is high and *i* is not selected, ``en_o[i]`` is off;
- ``sel_i`` below ``NUM_SRC`` (when ``NUM_SRC`` is not a power of two), on ``clk_o``.

DFT: the chain resets depend on ``force_i``, an aon flop; in scan the integration must hold
``force_i`` low (the cell has no test input of its own).

What was run
------------

Verilator lint (``-Wall``), slang and the Yosys elaboration check (``read_slang -D SYNTHESIS``,
``proc``, ``check -assert``, with the ASAP7 sequential Liberty read as a library for the clock
gate) on every cell with default and non-default parameters, and short smoke simulations of each
cell. The unit tests of these cells are written separately from the specification.
