Dependency matrix microarchitecture (arp_dep_matrix)
====================================================

Behaviour at the ports: the dependency matrix section of :doc:`units_power`. File:
``rtl/dep/arp_dep_matrix.sv``. NUM_PD up to 32.

State
-----

==============  ==================  ==========================================================
Register        Width               Content
==============  ==================  ==========================================================
``a_q``         NUM_PD x NUM_PD     table, [child][parent]; ``row_o`` reads it
``t_q``         NUM_PD x NUM_PD     closure, [descendant][ancestor]
``busy_q``      1                   closure recompute in progress; ``wr_ready_o`` = not busy
``piv_q``       5                   Warshall pivot
``rsp_q``       2                   done / error pulse
outputs         3 x NUM_PD          raise, parents-ready, children-clear
==============  ==================  ==========================================================

Reset: table and closure empty, raise low, parents-ready and children-clear high.

Row write and cycle check
-------------------------

A write is taken when ``wr_i.valid`` and ``wr_ready_o`` are high (cycle t). In the same cycle the
unit selects column ``child`` of the closure (``T[p][child]`` for every p: the child is an ancestor
of p) and refuses the write when a new parent p has the child as an ancestor, or when the child is
among its own parents. Only a path that ends at the child can close a cycle, and such a path never
uses the child's own row, so the closure of the table before the write gives the exact answer for
the new row. A child index at or above NUM_PD is refused as well; parent bits at or above NUM_PD
are ignored.

Accepted: the row is replaced at the end of cycle t, ``rsp_o.done`` pulses in t+1, the closure is
loaded with the new table and the recompute starts. Refused: nothing changes, ``rsp_o.done`` and
``rsp_o.error`` pulse in t+1, ready stays high (no recompute).

Closure recompute
-----------------

Warshall's algorithm, one pivot k per cycle: ``T[i][*] |= T[i][k] ? T[k][*] : 0`` for every row i
(a row mux, a column mux and NUM_PD x NUM_PD AND-OR gates per cycle). Pivots 0 to NUM_PD-1 run in
cycles t+1 to t+NUM_PD with ``busy_o`` high; the next write is taken from t+NUM_PD+1. The writes
come from the checked register path, which waits for the response anyway.

Decisions
---------

Registered, from the table as it stands after this cycle's write (so a write accepted in cycle t
governs the outputs from t+1) and from this cycle's ``need_on_i`` / ``is_on_i``:

- ``raise_o[p]`` = OR over c of (A[c][p] and ``need_on_i[c]``)
- ``parents_ready_o[c]`` = AND over p of (not A[c][p] or ``is_on_i[p]``)
- ``children_clear_o[p]`` = not (OR over c of (A[c][p] and ``need_on_i[c]``))

Each is one 32-input reduction after the row mux of the write. Reprogramming while transitions are
in flight needs nothing more: the unit holds no transition state, so the new table governs every
decision from the cycle after the write, and a newly added parent of an ON child is raised at once.

Cycle counts
------------

==================================================================  ================================
Event                                                               aon_clk cycles
==================================================================  ================================
write taken -> response pulse, new row, outputs from the new table  1
write accepted -> next write taken                                  NUM_PD + 1 (25 at Phone)
write refused -> next write taken                                   1
``need_on_i`` / ``is_on_i`` -> outputs                              1
==================================================================  ================================

Assertions
----------

Error only with done; the table changes only through an accepted write; no write taken while busy;
when not busy the closure has no domain as its own ancestor (the table is acyclic) and contains
every edge of the table; the register block holds a write stable until taken; known values on the
response, ready and the decisions.

What was run
------------

Verilator ``--lint-only -Wall`` at NUM_PD 24, 3 and 32; slang; Yosys ``read_slang -D SYNTHESIS``
with ``check -assert``; the Verible format check; a designer's smoke simulation of 400 random row
writes at NUM_PD 24 against a closure computed by search in the testbench (refusals, busy length,
rows and the three decisions). The unit tests are not written yet.
