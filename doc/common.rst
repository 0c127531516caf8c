Common cells
============

Every clock or reset crossing, clock gate and RAM of the design goes through a cell of
``rtl/common``. Each cell checks its parameters at elaboration and carries concurrent assertions
on its handshakes. Microarchitecture, latencies and hazard analysis: :doc:`uarch_common`.

.. toctree::
   :maxdepth: 1

   uarch_common

arp_sync2
---------

``#(WIDTH = 1, RESET_VAL = '0)``; ports ``clk_i``, ``rst_ni``, ``d_i[WIDTH]``, ``q_o[WIDTH]``. Two
flops per bit in the destination clock, reset to ``RESET_VAL``. Each bit is independent: use it for
single-bit levels or for a value held stable under a handshake. Latency: the output follows two
to three destination edges after the input.

arp_rst_sync
------------

``#(STAGES = 2)``; ports ``clk_i``, ``arst_ni``, ``test_en_i``, ``rst_no``, ``ack_clk_i``,
``ack_rst_ni``, ``rel_ack_o``. ``rst_no`` falls asynchronously with ``arst_ni`` and rises
``STAGES`` edges of ``clk_i`` after ``arst_ni`` rises. In test (``test_en_i``) ``rst_no`` follows
``arst_ni`` directly. ``rel_ack_o`` is ``rst_no`` synchronized (two flops) into ``ack_clk_i``, reset
low by ``ack_rst_ni``, and cleared asynchronously while ``arst_ni`` is low, so it never reports a
stale release.

arp_pulse_sync
--------------

Ports ``src_clk_i``, ``src_rst_ni``, ``src_pulse_i``, ``src_busy_o``, ``dst_clk_i``,
``dst_rst_ni``, ``dst_pulse_o``. A single-cycle source pulse becomes a single-cycle destination
pulse (toggle, two-flop synchronizer, edge detect). ``src_busy_o`` is high until the toggle has
been seen back in the source domain; a pulse while busy is a usage error (assertion).

arp_hs_cdc
----------

``#(WIDTH = 8, RESET_VAL = '0)``; ports ``src_clk_i``, ``src_rst_ni``, ``src_valid_i``,
``src_ready_o``, ``src_data_i[WIDTH]``, ``dst_clk_i``, ``dst_rst_ni``, ``dst_valid_o``,
``dst_ready_i``, ``dst_data_o[WIDTH]``. Multi-bit transfer under a four-phase handshake: on
``src_valid_i && src_ready_o`` the source captures the data into a holding register that stays
stable until the transfer is acknowledged; ``src_ready_o`` is low from then until the destination's
acknowledge has returned. The destination presents ``dst_valid_o`` with the held data until
``dst_ready_i``; ``dst_data_o`` is a destination register loaded with the data, reset to
``RESET_VAL``. No data is lost, duplicated or reordered.

arp_async_fifo
--------------

``#(WIDTH = 8, DEPTH = 8)`` (DEPTH a power of two, 2 to 64; WIDTH x DEPTH up to 4,096 bits, above
that the RAM wrapper would be needed); ports ``wclk_i``, ``wrst_ni``, ``wvalid_i``, ``wready_o``,
``wdata_i[WIDTH]``, ``rclk_i``, ``rrst_ni``, ``rvalid_o``, ``rready_i``, ``rdata_o[WIDTH]``.
Gray-coded pointers synchronized with ``arp_sync2``; flop storage written in the write clock and
read by the read clock only where the read pointer says the entry is full. ``wready_o`` is not full;
``rvalid_o`` is not empty; ``rdata_o`` is the head entry (first-word fall-through). Both ends must be
reset together (the integrator resets both from the same source through their own synchronizers).

arp_clk_gate
------------

Ports ``clk_i``, ``en_i``, ``test_en_i``, ``clk_o``. Latch-based integrated clock gate: the enable
(``en_i`` OR ``test_en_i``) is captured while ``clk_i`` is low and ``clk_o`` = ``clk_i`` AND the
latched enable. With ``SYNTHESIS`` defined the cell is the ASAP7 integrated clock gate
``ICGx1_ASAP7_75t_R``; otherwise a behavioural model. This is the only place that chooses.

arp_clk_mux
-----------

``#(NUM_SRC = 2)``; ports ``clk_i[NUM_SRC]``, ``rst_ni``, ``sel_i[$clog2(NUM_SRC)]``,
``force_i``, ``clk_o``, ``en_o[NUM_SRC]``. Glitch-free mux: each source i has an enable chain in
its own clock domain (two flops on the rising edge, the last enable flop on the falling edge, so
the enable changes only while the source is low). Source i turns on when ``sel_i`` == i and every
other source's enable is seen off (synchronized into domain i); it turns off when ``sel_i`` != i.
``clk_o`` is the OR of (source AND its low-phase enable). ``sel_i`` must be held stable until
``en_o`` shows the switch complete (one-hot at the selected source). ``force_i`` asynchronously
clears the enable chains of every source other than ``sel_i``: it is used only for a source that
has stopped (a stopped clock cannot glitch), after a timeout. ``en_o[i]`` is the enable in source
domain i (synchronize before use). After ``rst_ni`` every enable is off and the source selected by
``sel_i`` turns on after its synchronizer. ``force_i`` acts asynchronously (it is not synchronized
into any source domain), so it must be a flop output, and ``sel_i`` does not change while it is
high. A ``sel_i`` value at or above ``NUM_SRC`` selects no source (``clk_o`` stays low).
``NUM_SRC`` is 1 to 16.

Hazards: (1) switching while both sources run: the old enable falls while the old source is low,
the new enable rises while the new source is low, and the new source waits for the old enable's
fall through its synchronizer, so no pulse is shorter than a phase of either source. (2) old source
stopped low: its enable cannot fall; ``force_i`` clears it; the output was low (enable AND a low
clock), so no pulse is cut. (3) old source stopped high: its enable is still on and ``clk_o`` is
held high; clearing the enable ends that high phase, which has lasted at least the timeout, longer
than any phase. (4) an old source that restarts while ``force_i`` is high stays disabled (its chain
is held clear).
