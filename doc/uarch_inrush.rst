Inrush arbiter microarchitecture (arp_inrush_arb)
=================================================

Shared by every switch sequencer. Behaviour at the ports: the inrush arbiter section of
:doc:`units_power`. File: ``rtl/inrush/arp_inrush_arb.sv``.

Pipeline
--------

One decision per cycle, made in the cycle of the requests; the grant pulses ``gnt_o`` are flops,
so the latency from a request (weight fitting, no competitor) to its grant pulse is one cycle, and
grants can be given in every cycle, including the cycle of a release, to several domains at once
(one per domain). There is no other pipeline stage. A sequencer asks for the next segment's grant
while the current segment's acknowledge is in flight (a second request), so with no contention
that grant is already held when the acknowledge is seen and a segment takes three cycles; with
the prefix rule this holds for every domain at once as long as the budget allows it.

Decision path, in order:

1. Grants held after this cycle's release (``held_after``: none, one or two; a release frees the
   older grant). ``waiting[d]`` = ``req``, not in the cycle of its own grant pulse (the request is
   still high there but is the one just granted), and fewer than two held after the release. A
   waiting request is a first request when nothing is held after the release, a second request
   otherwise.
2. Weight kept K = sum over the domains of the weight they hold after this cycle's release: per
   domain a two-way mux between the registered sum of its held weights and the registered weight
   of its newer grant (which is what remains when the older one is released). A balanced adder
   tree of ceil(log2(NUM_PD)) levels (5 at Phone) of 9-bit leaves. No running in-use register
   exists, so the in-use sum cannot drift from the grants held. Slack = ``budget_i`` - K
   (signed).
3. In parallel with step 2: the candidates (the oldest aged requests while a first request is
   aged, otherwise every waiting request) and their lanes, ``lane[d]`` = {second request, not
   latency-critical}: lane 0 first latency-critical, 1 first other, 2 second latency-critical,
   3 second other, which is the order of the lanes. ``above[d]``: the index is above the last
   winner of the domain's class (exclusive prefix OR of the one-hot last winner).
4. Also in parallel with step 2, the sum S(i) of the weights up to candidate i in the order (the
   units' specification, inrush arbiter section). Per lane g the candidates' weights by index
   (zero for other domains) go through a Sklansky prefix adder (log2(NUM_PD) levels): L_g(i).
   Two offsets per lane, balanced trees of signed leaves over every candidate j:

   - ``off[g][1]`` (for i above the last winner) = the weights of the lanes before g, less the
     weights of lane g at or below the last winner (they are in L_g(i) but come after i);
   - ``off[g][0]`` (for i at or below it) = the weights of the lanes before g, plus the weights
     of lane g above the last winner (they come before i but are not in L_g(i)).

   S(i) = L_lane(i)(i) + off[lane(i)][above(i)]: a four-way and an eight-way mux and one adder per
   domain. The sums are 14-bit two's complement at Phone (``PFX_W`` = 8 + log2 + 1) and wrap;
   S(i) itself lies between 0 and the sum of every weight, so it is exact.
5. Prefix grant: ``pre_gnt[i]`` = candidate and S(i) <= slack, one compare per domain (the two
   branches meet here).
6. Fallback, from the single-grant selection in parallel: fit[d] = weight <= slack, or K = 0;
   the pick is the first oldest aged request while one is aged, else the first waiting first
   request that fits (the first second request that fits when no first request waits), class
   first, then round robin (exclusive prefix OR, log depth); granted if it fits.
   ``gnt_d`` = ``pre_gnt`` when any is set, else the fallback's grant.
7. The grant vector is registered; per domain the held-weight registers are loaded (a grant adds
   its weight, a release removes the older one's); each class's last winner becomes its granted
   domain that comes last in the class's order (the highest granted index at or below the old
   winner, else the highest granted index: a suffix OR, log depth).

The 24 age counters, the age-order matrix and the over-budget compares are in parallel with the
trees, not in series, but the aged selection (``any_aged``) chooses the candidates of steps 3 and
4, so it lies in front of the prefix adders.

Estimate at the ASAP7 slow corner, taking about 0.3 ns per level of 9- to 14-bit adders: the
request branch, with the sequencer's flops in front, is the longer one: waiting and aged
selection about 0.7 ns, the lane prefix adders 1.5 ns, the lane and offset muxes and the
per-domain adder 0.6 ns, the compare 0.4 ns, the choice between the prefix grants and the
fallback 0.2 ns, then the last-winner update (suffix OR) and the held-weight muxes into their
flops about 0.6 ns: about 4 ns of the 5 ns cycle. The kept-sum branch (tree and slack, about
1.9 ns) meets it at the compare (the measured slack is under "What was run"). Area at
NUM_PD 24: 46,923 generic cells before technology mapping (four lane prefix adders, eight offset
trees, two sum trees). If the path does not meet the cycle, the cuts are, in order: the offsets
taken from the lane prefix adders' ends instead of their own trees (less area, a longer path),
the ageing choice registered a cycle early, then a second pipeline stage, which lengthens an
uncontended power-up and must be checked against the wake latency target.

State
-----

============================  ===================  ================================================
Register                      Width                Content
============================  ===================  ================================================
``held_q``                    NUM_PD x 2           grants held: none, one, two (``held_e``)
``sum_w_q``                   NUM_PD x 9           sum of the weights held (data, loaded on a grant
                                                   or a release)
``rem_w_q``                   NUM_PD x 8           weight of the newer grant when two are held, zero
                                                   otherwise (what remains after a release)
``gnt_q``                     NUM_PD               grant pulse
``age_cnt_q``                 NUM_PD x 8           cycles waited by the current request, saturating
``waiting_q``                 NUM_PD               waiting in the previous cycle (arrival detect)
``older_q``                   NUM_PD x NUM_PD      [i][j]: i was waiting when j arrived
``last_lc_q``, ``last_nc_q``  NUM_PD each          last winner of each class, one-hot (zero after
                                                   reset: index 0 first)
``cfg_err_q``                 1                    pulse: a weight above the budget was granted
============================  ===================  ================================================

``in_use_o`` is the sum of the weights held in the current cycle: a balanced adder tree of the
``sum_w_q`` registers (a second tree, beside the kept-sum tree of the decision), so it is right
with any number of grants in the last cycle.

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

- Ties between oldest aged requests (same arrival cycle) are ordered like any candidates (class,
  then round robin), and several of them can be granted in one cycle.
- Each class has its own round-robin pointer (the last winner of that class has the lowest
  priority within it); first and second requests of a class share it.

Error behaviour
---------------

A weight above ``budget_i`` is granted only by the fallback, when the weight kept is zero, and
alone (every candidate after it in the order has a sum S above the budget); ``cfg_err_o`` pulses in
the cycle of its grant pulse. While it is held nothing else fits (the in-use sum already exceeds the
budget). If software lowers the budget below the weights held, no grant is given until the weight
kept fits again. A release of a domain that holds nothing is a requester error (assertion).

Assertions
----------

Single expressions (``ARP_ASSERT_EXPR``, for the formal flow): in-use sum <= budget, except while a
lone grant above the budget is held or after the budget was lowered below the weights held (both
tracked by simulation and formal-only registers); the weights granted in a cycle, summed apart
from the prefix adders, fit the slack, or one grant alone with nothing kept; a weight above the
budget granted only alone with nothing kept; while a first request is aged only oldest aged
requests granted; no cycle without a grant while no request is aged and a waiting first request
fits alone (or, with no first request waiting, a second request); a grant only to a requesting
domain; no grant to a domain that is not waiting (so never a third grant); a second request
granted only when every waiting first request is granted in the same cycle; the last winners
one-hot or zero; a domain holding two requests only in a cycle that releases one; release only
of a held weight; in-use sum within its 10-bit field. Concurrent: a waiting request stays until
granted, it falls in the cycle after the grant pulse, and its kind is stable until granted.
Known values on every output.

What was run
------------

On this RTL, in the test command's run of commit a161699 (``.ci/run``): ``make lint`` and ``make
elab`` (both configurations); the arbiter's unit tests at NUM_PD 3 and 24 (46 tests: random,
heavy, over-budget, weight change, budget, age, second request, several grants, prefix, aged,
over-budget and latency-critical with several grants, releases with several grants), each
comparing every grant, ``in_use_o`` and ``cfg_err_o`` with the unit bench's model every cycle;
the formal proof ``fv_inrush`` at NUM_PD 3 (nine tasks, the assume-guarantee split of the formal
test plan) and NUM_PD 2, and its cover task; the switch sequencer's unit tests; and the top-level
inrush tests on both configurations. At Phone: ``top_inrush_phone`` 3991 cycles against a bound
of 3804 (1.049, limit 1.10); with every domain in dynamic mode woken by one edge, reset budget and
weights, models answering at once, the last of the 24 domains ends 39 cycles after the wake edge,
as long as the longest domain alone (1.000, ``top_inrush_rate_phone``), and the whole system wake
after 38 (0.974, ``top_sys_inrush_rate_phone``); with a budget of 11 it ends after 73 cycles
(``top_inrush_rate_b11_phone``, a listed known failure: 1.87 times a bound of 39 that counts the
segments' charge at the pins, zero here, while the arbiter holds each weight from its grant pulse
to the synchronized acknowledge, three cycles: 144 segments x 3 / 11 is 39 cycles of segments
alone). ``make synth`` on Phone of 7c54a72 (the same RTL) met every clock with the arbiter at 24
domains in the flattened netlist (aon_clk worst setup slack +1577.7 ps before placement); ``make
pnr`` laid out the Bring-up arbiter (3 domains) with +1325.7 ps of setup slack at WC.
