Inrush arbiter microarchitecture (arp_inrush_arb)
=================================================

Shared by every switch sequencer. Behaviour at the ports: the inrush arbiter section of
:doc:`units_power`. File: ``rtl/inrush/arp_inrush_arb.sv``.

Pipeline
--------

One decision per cycle, made in the cycle of the request; the grant pulse ``gnt_o`` is a flop, so
the latency from a request (weight fitting, no competitor) to its grant pulse is one cycle, and a
grant can be given in every cycle, including the cycle of a release. There is no other pipeline
stage. A sequencer asks for the next segment's grant while the current segment's acknowledge is
in flight (a second request), so with no contention that grant is already held when the
acknowledge is seen and a segment takes three cycles.

Decision path, in order:

1. Grants held after this cycle's release (``held_after``: none, one or two; a release frees the
   older grant). ``waiting[d]`` = ``req``, not in the cycle of its own grant pulse (the request is
   still high there but is the one just granted), and fewer than two held after the release. A
   waiting request is a first request when nothing is held after the release, a second request
   otherwise.
2. Weight kept = sum over the domains of the weight they hold after this cycle's release: per
   domain a two-way mux between the registered sum of its held weights and the registered weight
   of its newer grant (which is what remains when the older one is released). A balanced adder
   tree of ceil(log2(NUM_PD)) levels (5 at Phone) of 9-bit leaves; the adders map to log-depth
   carry logic. No running in-use register exists, so the in-use sum cannot drift from the grants
   held.
3. Slack = ``budget_i`` - weight kept (signed), then one compare per domain: fit when its weight
   <= slack, or when the weight kept is zero (a weight above the budget is then granted alone).
4. Candidates: the oldest aged requests if any first request is aged; otherwise the waiting first
   requests that fit; if no first request waits at all, the second requests that fit. A second
   request is never aged, so an early grant never takes budget or a grant cycle that another
   domain's segment asks for. Latency-critical candidates first; round robin within the chosen
   class (exclusive prefix OR of the last winner, log depth). The pick is granted only if it
   fits.
5. The grant vector and the granted weight (one-hot AND-OR mux) are registered.

Estimate at the ASAP7 slow corner (not yet run through synthesis): tree about 1.5 ns, slack and
compares about 0.6 ns, class and round-robin pick about 0.8 ns, weight mux about 0.3 ns; the
sequencer's request and release bits add a gate or two after their flops. The 24 age counters,
the age-order matrix and the over-budget compares are in parallel with the tree, not in series;
the first or second request choice adds a 24-input OR and a mux level to the candidate step.
If synthesis shows the path too long, the first cut is to register the slack of the weights that
are not released in the cycle; that would need the release to be announced one cycle earlier and
is a change of the sequencer interface, so it is not done now.

State
-----

==================  =========================  ================================================
Register            Width                      Content
==================  =========================  ================================================
``held_q``          NUM_PD x 2                 grants held: none, one, two (``held_e``)
``sum_w_q``         NUM_PD x 9                 sum of the weights held (data, loaded on a grant
                                               or a release)
``rem_w_q``         NUM_PD x 8                 weight of the newer grant when two are held, zero
                                               otherwise (what remains after a release)
``gnt_q``           NUM_PD                     grant pulse
``age_cnt_q``       NUM_PD x 8                 cycles waited by the current request, saturating
``waiting_q``       NUM_PD                     waiting in the previous cycle (arrival detect)
``older_q``         NUM_PD x NUM_PD            [i][j]: i was waiting when j arrived
``last_lc_q``,      NUM_PD each                last winner of each class, one-hot (zero after
``last_nc_q``                                  reset: index 0 first)
``gnt_w_q``,        8, 13                      status: weight granted last cycle, weight kept
``in_use_eff_q``                               last cycle
``cfg_err_q``       1                          pulse: a weight above the budget was granted
==================  =========================  ================================================

``in_use_o`` = ``in_use_eff_q`` + ``gnt_w_q``: the sum of the weights held in the current cycle,
an adder of two flops.

Ageing and order
----------------

``age_cnt_q[d]`` counts the cycles the current request has waited before this one (zero in its
first cycle), as a second request too, and restarts with every request: between two segments'
requests a domain spends at least its grant-pulse cycle not waiting. Only a first request is
aged; a second request that becomes a first one (the older grant released) is aged at once if it
has waited long enough. A request is aged when the count is at least ``age_i``
(so aged in the cycle after it has waited ``age_i`` cycles; ``age_i`` = 0 ages every request at
once, which makes the arbiter oldest-first).

The order matrix records arrival: when j starts waiting, ``older[i][j]`` is set for every i already
waiting and ``older[j][*]`` is cleared; requests arriving in the same cycle are tied. The oldest
aged requests are the aged requests that no other aged request is older than. While any request is
aged, only these may be granted, and nothing is granted until the one picked (class first, then
round robin) fits; the others keep waiting. Because ages grow with waiting time, the oldest waiting
request is aged first, so the order matrix never has to be compared with the counts.

Choices where the specification leaves room
-------------------------------------------

- Class priority applies among the requests that fit: a latency-critical request that does not fit
  does not hold back a fitting request of the other class (only ageing blocks).
- Ties between oldest aged requests (same arrival cycle) are broken by class, then round robin.
- Each class has its own round-robin pointer (the last winner of that class has the lowest
  priority within it).

Error behaviour
---------------

A weight above ``budget_i`` is granted only when the weight kept is zero; ``cfg_err_o`` pulses in
the cycle of its grant pulse. While it is held nothing else fits (the in-use sum already exceeds the
budget). If software lowers the budget below the weights held, no grant is given until the weight
kept fits again. A release of a domain that holds nothing is a requester error (assertion).

Assertions
----------

Single expressions (``ARP_ASSERT_EXPR``, for the formal flow): in-use sum <= budget, except while a
lone grant above the budget is held or after the budget was lowered below the weights held (both
tracked by simulation and formal-only registers); at most one grant per cycle; a grant only to a
requesting domain; no grant to a domain that is not waiting (so never a third grant); a second
request granted only when no first request waits; a domain holding two requests only in a cycle
that releases one; release only of a held weight; in-use sum within its 10-bit field. Concurrent: a waiting request
stays until granted, it falls in the cycle after the grant pulse, and its kind is stable until
granted. Known values on every output.

What was run
------------

Verilator ``--lint-only -Wall`` at NUM_PD 24, 3, 32 and 1; slang; Yosys ``read_slang -D SYNTHESIS``
with ``check -assert``; the Verible format check; a designer's smoke simulation of six sequencers on
the arbiter (in-use sum checked every cycle against an outside sum of the grants, budget never
exceeded, a weight above the budget granted alone with the error pulse). The formal proof and the
unit tests are not written yet.

With two grants per domain: lint at NUM_PD 24; the ``dv/unit/inrush`` tests of main (one grant
per domain) pass unchanged; ``top_inrush_phone`` measured 3995 cycles against a bound of 3804
(1.050, limit 1.10; 1.048 with one grant per domain). The formal proof is not run. A designer's
standalone synthesis of the arbiter alone at NUM_PD 24 (Yosys with ABC on the ASAP7 slow-corner
Liberty, no wire load, OpenSTA with a 5 ns clock and 0.5 ns input delay on the requests): worst
path from a request input to a grant flop 3.7 ns, slack 1.25 ns. This is not the project's
synthesis flow (``make synth``), which gives the project's figures.
