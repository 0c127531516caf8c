Cluster idle unit (arp_cluster)
===============================

Last-man-down coordination of a cluster: one cluster domain (shared logic and RAM, such as a
level-2 cache) and a member set (the cores below it). Once every member is down for the
programmed residency hysteresis, the unit lowers the cluster domain's own target to the cluster's
idle mode; when a member wants to come up again, the dependency matrix raises the cluster domain
first (the members are its dependency children) and the unit lets its own target go back. A
transition of the cluster domain down is cancelled (result ABORTED) when a member wants up before
the transition's point of no return. In aon_clk. One ``arp_cluster`` per cluster and one register
file, ``arp_cluster_regs``, for all clusters (range 0x3800). Files: ``rtl/cluster/arp_cluster.sv``,
``rtl/cluster/arp_cluster_regs.sv``.

The policy unit's side (the lowered target and the abort, also available to a domain in dynamic
mode) is in :doc:`uarch_policy`, sections "Cluster hold" and "Abort".

Parameters
----------

===============  ============  ===========  ====================================================
Parameter        Phone         Bring-up     Meaning
===============  ============  ===========  ====================================================
``NUM_CLUSTER``  4             1            clusters (1 to ``MAX_CLUSTER`` = 4)
``NUM_MEMBER``   8             2            most members a cluster may have (1 to NUM_PD - 1);
                                            more is a configuration error
===============  ============  ===========  ====================================================

Both are parameters of ``arp_pmu_top`` and of both wrappers, checked at elaboration. Every cluster
is disabled at reset (CL_CTRL enable 0): the block then behaves exactly as without the unit.

Terms
-----

For a power domain d, from its policy unit's outputs in the same cycle:

- **down**: ``need_on_o`` low (the settled mode is below ON, the effective target is below ON and
  no transition through ON is pending or running), status ``busy`` low and ``fault`` low. So a
  member moving between two low modes, waiting in FAULT, or asking for ON is not down.
- **wants up**: ``need_on_o`` high: the effective target is ON, or the domain is ON, or a
  transition that uses ON (``arp_pair_uses_on``) is pending or running. This is the signal that
  makes the dependency matrix raise the domain's parents.

A member's target "leaving its low mode" in the architecture's words is the member becoming
"wants up": a target that stays below ON without a pair through ON (such as MEM_RET to OFF) needs
no cluster and does not wake it.

Registers
---------

Range 0x3800 (1 KiB, ``CLUSTER_BASE``), served when ``REG_RANGES_MAPPED`` bit 6 is set. Cluster k
(k < ``NUM_CLUSTER``) at 0x3800 + 0x20 k; every other address of the range is UNMAPPED (PSLVERR).
Access classes as in :doc:`registers` (decided in apb_clk by ``arp_cluster_class``).

=======  ============  =====  ======  ===========================================================
Offset   Name          Class  Reset   Fields
=======  ============  =====  ======  ===========================================================
0x00     CL_CTRL       RW     0       [0] enable, [5:4] idle mode (``arp_mode_e``: 0 OFF,
                                      1 MEM_RET, 2 FULL_RET; 3 is stored and is a configuration
                                      error), [12:8] cluster domain index
0x04     CL_MEMBERS    RW     0       bit d: domain d is a member (bits at and above NUM_PD are
                                      not stored and read 0)
0x08     CL_HYST       RW     0       [23:0] residency hysteresis, aon_clk cycles (0 acts as 1)
0x0C     CL_STATUS     RO     0       [1:0] state (0 IDLE, 1 RUN, 2 COUNT, 3 HOLD), [2] members
                                      down, [3] cluster down, [4] configuration error, [8] error:
                                      cluster domain, [9] error: idle mode, [10] error: member
                                      count, [11] error: a member not a dependency child, [12]
                                      error: cluster domain shared
0x10     CL_MDOWN      RO     0       bit d: member d is down (as seen by the unit)
0x14     CL_COUNT      RO     0       [15:0] cluster-down entries, [31:16] aborts; each
                                      saturates at 0xFFFF
0x18     CL_EVT        W1C    0       [0] DOWN: a cluster-down entry, [1] ABORT: a transition of
                                      the cluster domain ended ABORTED, [2] CFG_ERR: the
                                      configuration error was raised
0x1C     CL_CMD        CMD    -       [0] 1: clear both counts of CL_COUNT
=======  ============  =====  ======  ===========================================================

- Configuration writes take effect in the cycle after the write (the unit's decisions follow the
  cycle counts below). A write that changes the cluster domain or the member set of an enabled
  cluster restarts it: the hold falls in the cycle the unit first sees the new value, the state
  goes to RUN and the residency count starts again (no entry or abort of the old domain is
  counted in that cycle). A change of the idle mode or the hysteresis applies at once: a held
  cluster domain's target follows the new idle mode. Program the member set, the hysteresis and the members' dependency rows
  (``PD_DEP``) before setting the enable; a cluster enabled before its members are children of
  its domain reports the configuration error within the cycle counts below.
- CL_STATUS, CL_MDOWN and CL_COUNT are read from registers of the unit; a read returns the value
  of the cycle the register block executes it.
- CL_EVT: a bit is set by its event and cleared by writing one; an event in the cycle of the
  clear leaves it set. Any event of cluster k sets the cluster range's event bit k, and so
  ``IRQ_RAW`` bit 18 (CLUSTER).
- CL_CMD bit 0 clears both counts; an event in the same cycle counts after the clear (the count
  reads 1).
- Security resource: every register of cluster k belongs to the power domain named by its
  CL_CTRL cluster-domain field (that domain's attribute bit). A non-secure CL_CTRL write takes
  effect only if both the domain named before the write and the domain the write names are
  non-secure; otherwise it is treated as a non-secure access to a secure register. The member
  set may name domains of either attribute: the unit only reads the members' state, and that
  state is visible to the cluster's owner in CL_MDOWN and CL_STATUS (an integrator keeps secure
  members in secure clusters). The interrupt source follows the register specification's rule
  for sources shared by several resources.

Configuration error
-------------------

An enabled cluster (CL_CTRL enable 1) has a configuration error when any of these holds; each
cause has its CL_STATUS bit:

- [8] the cluster domain index is NUM_PD or above, or the cluster domain is in its own member set;
- [9] the idle mode is 3 (ON);
- [10] the member set is empty or has more than ``NUM_MEMBER`` members;
- [11] a member is not a dependency child of the cluster domain: bit c (the cluster domain) of
  the member's dependency row (``PD_DEP``) is 0. Only the direct parent counts;
- [12] another enabled cluster names the same cluster domain (both report it).

The causes are recomputed every cycle from the registers and the dependency table, so a later
``PD_DEP`` write that removes a member's parent bit raises the error as well. While the error
stands the unit is in IDLE: it holds nothing (a cluster domain it was holding returns to its own
target at once) and counts nothing. CL_STATUS [4] and the causes read 0 while the cluster is
disabled. The CFG_ERR event pulses when [4] rises. When the cause goes away (a register
corrected, a dependency row rewritten, the other cluster disabled) the error clears by itself and
the unit starts again from RUN.

**The error is judged only on causes of the configuration in force.** The causes come out of
the pipeline (see "Pipeline") two cycles after the registers they are computed from, and the
shared-domain cause three (the register file registers its flag, from every cluster's enable
and cluster domain, once more). A write that changes the cluster domain, the member set or the
idle mode, or that sets the enable, therefore leaves causes of the configuration before it in
the pipeline for a while: after a change of the member set or the idle mode the causes are
judged again from the second cycle after the change, after a change of the cluster domain or a
rise of the enable (the unit's first cycle enabled) from the third, each counted from the last
such change when writes follow each other. Until then the error and its CL_STATUS causes keep
the value they had in the cycle before the change (0 if the cluster was disabled then) and the
state neither leaves IDLE nor starts a residency count (COUNT and HOLD meet such a cycle only
after a change of the idle mode alone, and continue: the hold follows the new idle mode at
once). So a cluster enabled on a cluster domain that another enabled cluster names holds
nothing: its first judged causes include the shared domain, and the other cluster keeps its
hold until the same cause reaches it. A write that enables a cluster and names a new cluster
domain, member set or idle mode raises no error, event or interrupt from the causes of the
configuration named before; a valid configuration raises none at all; an invalid one raises
the error and the CFG_ERR event once judged, within the cycle counts below; and rewriting a
cluster in error neither drops nor raises the error in between. Without a change of these
fields or of the enable the causes are judged every cycle: a dependency row or the other
cluster reaches the error with the pipeline's latency alone.

State machine
-------------

Register ``st_q`` (``arp_cl_state_e``), one per cluster, with a 24-bit residency counter. The
inputs are the unit's registered views (see "Pipeline"): ``all_down`` (every member down),
``any_up`` (some member wants up), the error, and the cluster domain's status and result events.

===========  ===================================================  =========  ======================
From         Condition                                            To         Action
===========  ===================================================  =========  ======================
any          enable low or configuration error                    IDLE       hold low
IDLE         enabled, no configuration error, causes judged       RUN
RUN          causes not judged (a change of the configuration)    RUN        counter cleared
RUN          ``all_down`` and max(1, CL_HYST) = 1                 HOLD       hold high
RUN          ``all_down`` and max(1, CL_HYST) > 1                 COUNT      counter = 1
COUNT        not ``all_down``                                     RUN        counter cleared
COUNT        ``all_down`` and counter + 1 >= max(1, CL_HYST)      HOLD       hold high
COUNT        ``all_down`` otherwise                               COUNT      counter + 1
HOLD         ``any_up``                                           RUN        hold low
HOLD         the cluster domain's transition ended DENIED, or     RUN        hold low; the
             the domain entered FAULT                                        residency count
                                                                             starts again
COUNT, HOLD  the cluster domain or the member set changed         RUN        hold low, counter
                                                                             cleared
===========  ===================================================  =========  ======================

So the hold rises after ``all_down`` has been seen in max(1, CL_HYST) consecutive cycles, and
falls as soon as a member wants up. In HOLD a member that stops being down without wanting up
(moving from MEM_RET to OFF, or entering FAULT there) keeps the hold. A deny of the cluster's
entry (a device of the cluster domain denied) restarts the residency count instead of retrying
at once, as a deny restarts a dynamic-mode domain's idle hysteresis. The unit sees the deny
through its pipeline (the result event in stage 1, the state in stage 3) and drops the hold in
the third cycle after the completion; the cluster domain's policy unit applies no hold from the
completion until that fall (:doc:`uarch_policy`, "Cluster hold"), so its handshakes' return to
zero does not start the entry again under the old hold. With every member still down the hold
rises again max(1, CL_HYST) cycles after it fell, and the next attempt follows it.

Hold
----

While cluster k is in HOLD its cluster domain's policy unit sees ``clu_hold_i`` high with
``clu_mode_i`` = the idle mode: its own target (software or dynamic) is replaced by the lower of
that target and the idle mode. The effective target keeps its order: OFF during an emergency,
else ON while the dependency matrix raises the domain, else the (lowered) own target. So the
cluster domain leaves ON only through its policy unit's normal path (device entry, then the
sequencer; ``children_clear_i`` holds, since no member needs it), and a member that wants up
raises it through the dependency matrix one cycle after its ``need_on_o``, earlier than the hold
falls. A domain is held by at most one cluster (a shared cluster domain is a configuration error).

Abort and point of no return
----------------------------

A transition of the cluster domain away from ON that started while the hold was high is
abortable (so is a dynamic-mode domain's with PD_CTRL abort enable set, :doc:`uarch_policy`). If
its effective target is ON (a member's need raises it) in any cycle before its point of no
return, the transition is cancelled: the device channel entry, which cannot be withdrawn before
its response, is answered, the devices that accepted exit (device channel exit to ON: Q-Channel
QREQn high, P-Channel PSTATE ON, in reverse chain order in sequencer mode, exactly the slots a
deny would back out), and the transition completes with result ABORTED: the domain stays ON,
``PD_STATUS`` last result reads ABORTED, the policy unit pulses its ``aborted`` event, and the
cluster counts an abort (CL_COUNT, CL_EVT ABORT, interrupt). If the device channel answers
denied, the result is DENIED as for any deny.

**The point of no return is the first switch step**: the cycle in which the sequencer starts the
first switch step of the down leg (the first logic or RAM switch enable or control change at the
pins). Before it the transition is cancelled wherever it is:

- in the device channel entry (before the sequencer request): the devices that accepted exit, as
  above; abort stage DEVCH;
- in the sequencer's ordering stages before the switch steps (clock stop, isolation on, retention
  save, reset assertion): the policy unit raises the sequencer's cancel; the sequencer undoes the
  stages it completed, in the order :doc:`sequences`, "Abort of a down leg and its undo", states,
  answers its request ABORTED with mode ON, and the devices then exit as after a deny; abort stage
  CLK_STOP, ISO, SAVE or RST, the stage the sequencer was in when it took the cancel (see
  :doc:`uarch_seq`, "Cancel").

From the first switch step on the transition runs to its end and completes DONE (or FAULT); with
the effective target ON the next transition, towards ON, starts as soon as the handshakes have
returned to zero: the domain comes straight back up. The status shows the difference:

- cancelled: ``PD_STATUS`` busy until the device exit is answered, settled mode ON throughout,
  last result ABORTED, abort stage (``PD_STATUS`` [26:24]) the stage the cancel was taken in; no
  ``PD_DONE`` or ``PD_DENY`` bit; CL_COUNT aborts + 1;
- past the point: busy, last result DONE of the down transition (``PD_DONE`` bit, DONE
  interrupt, settled mode the idle mode, CL_COUNT cluster-down entries + 1, CL_EVT DOWN), then
  busy again and DONE of the transition to ON.

Status, counts and events
-------------------------

- CL_STATUS [1:0] ``st_q``: IDLE (disabled or in error), RUN (running: some member not down),
  COUNT (every member down, the residency hysteresis counting), HOLD (the cluster domain's target
  lowered).
- [2] members down: ``all_down`` as the unit sees it, while the state is not IDLE.
- [3] cluster down: the state is not IDLE and the cluster domain is settled below ON (status
  settled mode below ON, busy low, fault low).
- CL_MDOWN: the registered member-down bits of the cluster's members (whatever the state).
- Cluster-down entries: the cluster domain's settled mode goes from ON to a mode below ON while
  the state is not IDLE (also when a member wanted up after the point of no return). DOWN event
  in the same cycle.
- Aborts: the cluster domain's policy unit reports a result ABORTED while the state is not IDLE.
  ABORT event in the same cycle.
- Events reach CL_EVT and the counts one cycle after the unit's decision; ``IRQ_RAW`` bit 18
  follows through the range's event bit 0 as for the other unit ranges.

Pipeline
--------

Every decision is taken from registers; no path runs from one policy unit through the cluster
unit into another policy unit in one cycle.

=======  =======================================================================================
Stage    Registers (per cluster)
=======  =======================================================================================
1        member down and wants-up bits of every domain in the member set (NUM_PD each); the
         dependency column of the cluster domain (bit c of every domain's row: NUM_PD 24:1
         multiplexers); the member count (population count of CL_MEMBERS); the cluster domain's
         settled mode, busy, fault and result events (one multiplexer each); the shared-domain
         flag from the register file
2        ``all_down``, ``any_up`` (one NUM_PD-input reduction each); the configuration error and
         its causes
3        ``st_q``, the residency counter; the causes presented in CL_STATUS, kept while a change
         of the configuration is judged; the hold output and events are decoded from flops
=======  =======================================================================================

The hold reaches the cluster domain's policy unit through one AND-OR of the clusters in
``arp_pmu_top`` (domain index compare, at most ``NUM_CLUSTER`` terms); there it enters the own
target's minimum in front of the existing target logic.

Cycle counts
------------

aon_clk cycles; "seen" is the cycle in which the named signal has the new value at the policy
unit's output (or the register's new value, for a configuration write).

+----------------------------------------------------------------+-------------------------------+
| Event                                                          | Cycles                        |
+================================================================+===============================+
| last member down (its down condition true from cycle t) to     | t + 2 + max(1, CL_HYST)       |
| the hold high (every member still down)                        |                               |
+----------------------------------------------------------------+-------------------------------+
| hold high to the cluster domain's device entry request         | 2 (the policy unit's leaving- |
|                                                                | ON rule)                      |
+----------------------------------------------------------------+-------------------------------+
| a member wants up (``need_on_o`` high in t) to the cluster     | t + 1 (dependency matrix)     |
| domain's ``raise_i``                                           |                               |
+----------------------------------------------------------------+-------------------------------+
| the same to the hold low                                       | t + 3                         |
+----------------------------------------------------------------+-------------------------------+
| a member down or up to CL_MDOWN / CL_STATUS [2]                | 1 / 2                         |
+----------------------------------------------------------------+-------------------------------+
| register or dependency-row change to the configuration error   | 2 (its status bit, and the    |
|                                                                | state IDLE one cycle later);  |
|                                                                | 3 for a change of the cluster |
|                                                                | domain, a rise of the enable  |
|                                                                | or a shared domain; counted   |
|                                                                | from the last change of       |
|                                                                | CL_CTRL or CL_MEMBERS         |
+----------------------------------------------------------------+-------------------------------+
| cluster domain's result event or settled-mode change (seen     | the unit's event in s + 2,    |
| in s) to the count and CL_EVT                                  | CL_COUNT and CL_EVT in s + 3  |
+----------------------------------------------------------------+-------------------------------+
| abort condition in cycle t during the entry, entry acknowledge | exit request in a + 3;        |
| taken in cycle a >= t                                          | ABORTED with the exit answer  |
+----------------------------------------------------------------+-------------------------------+
| the cluster domain's transition completes DENIED in cycle c    | hold low in c + 3; with every |
| (every member still down)                                      | member down, high again in    |
|                                                                | c + 3 + max(1, CL_HYST); no   |
|                                                                | start under the hold between  |
+----------------------------------------------------------------+-------------------------------+
| abort condition first in cycle t during the sequencer request  | sequencer's cancel in t + 1   |
| (the sequencer then before its first switch step), ABORTED     | (taken then); exit request in |
| acknowledge seen in cycle a                                    | a + 1; ABORTED with the exit  |
|                                                                | answer                        |
+----------------------------------------------------------------+-------------------------------+

Wake latency target
-------------------

A member's wake with its cluster down deasserts the member's QREQn within **80 aon_clk cycles
plus both domains' programmed step delays** (Phone). Conditions, as for the wake latency target
of :doc:`sequences`: the member in dynamic mode with the wake input in its wake mask, settled in
a mode below ON; the cluster domain settled in the cluster's idle mode (CL_STATUS cluster down);
the cluster domain's parents ON; no inrush contention; every model answering at once; both
domains' device channels in expander mode. Measured from the wake pin's edge
to QREQn high on every Q-Channel device of the member, minus the sum of both domains' programmed
delays (steps, isolation, retention save and restore). A top-level test measures it over every
idle mode and member low mode and fails on a miss.

Budget (Phone, models at once, delays zero, cycle numbers from the wake pin's edge as in the wake
budget of :doc:`sequences`), cluster domain and member both from OFF:

+------------------------------------------------------------+---------------------+
| Stage                                                      | Cycles (cumulative) |
+============================================================+=====================+
| wake synchronizer (2 flops) and the member's ``pd_wake``   | 3 (3)               |
+------------------------------------------------------------+---------------------+
| member's target ON, ``need_on_o``; the dependency matrix's | 1 (4)               |
| ``raise`` of the cluster domain                            |                     |
+------------------------------------------------------------+---------------------+
| cluster domain: policy decision, ``seq_req`` flop          | 1 (5)               |
+------------------------------------------------------------+---------------------+
| cluster domain's up sequence to its acknowledge (as in the | 27 (32)             |
| wake budget: first logic segment to isolation off)         |                     |
+------------------------------------------------------------+---------------------+
| cluster domain's device exit (request flop, QREQn, two     | 6 (38)              |
| synchronizer flops, acknowledge) beside its clocks' RUN    |                     |
+------------------------------------------------------------+---------------------+
| cluster domain's completion: settled ON, ``is_on_o``       | 1 (39)              |
+------------------------------------------------------------+---------------------+
| member's ``parents_ready`` (dependency matrix register)    | 1 (40)              |
+------------------------------------------------------------+---------------------+
| member: policy decision, ``seq_req`` flop                  | 1 (41)              |
+------------------------------------------------------------+---------------------+
| member's up sequence to its acknowledge                    | 27 (68)             |
+------------------------------------------------------------+---------------------+
| member's device exit request flop, QREQn flop              | 2 (70)              |
+------------------------------------------------------------+---------------------+

About 70 cycles from OFF. A retention mode costs more in each domain's up sequence (MEM_RET to
ON one retention-only step, FULL_RET to ON two retention-only steps and the restore strobe of at
least one cycle), and a P-Channel device of the cluster domain lengthens its device exit (seven
cycles against three for a Q-Channel device), which the member's start waits for. The stages
that are not on this path: the cluster unit's own pipeline (the dependency raise wakes the
cluster domain, not the hold), and the abort (the cluster is settled).

A designer's scratch probe at the Phone top level (outside the repository, not a test of the
suite; cluster domain 22 with member 23, the wake input raised 1 ps after an aon_clk edge at each
of the four phases against the reference clock, every model at once, delays zero) measured, from
the wake pin's edge to the last QREQn of the member's Q-Channel devices: 70 to 72 cycles with
both domains from OFF; at most 74 with either domain in MEM_RET or the member in FULL_RET; 76
with both in FULL_RET and the cluster domain's devices all Q-Channel; 79 with both in FULL_RET
and the cluster domain's slots at their reset types (two of them P-Channel). The margin to 80
is small in that last case; the figure is the top-level test's.

With the sequencer's cancel (the point of no return at the first switch step) the figure is
unchanged: **79 cycles worst** (limit 80), measured by a designer's scratch probe at the Phone
top level on the RTL of this change (outside the repository, not a test of the suite; module
code in a copy of the top-level bench driving the environment's register and model tasks).
Cluster 0 with cluster domain 22 and member 23 (member's dependency row naming 22, CL_HYST 4,
the member in dynamic mode with wake input 31 in its mask and its floor at the low mode, wake
raised 1 ps after an aon_clk edge at each of the four phases of the 20 ns alignment with the
reference clock, every device, bridge, clock and switch model answering at once, every delay
zero, DLY_PRESCALE 0), counted from the wake pin's edge to the aon_clk edge at which the last
QREQn of the member's Q-Channel devices is high; each of the nine pairs of cluster idle mode and
member low mode, with the cluster domain's slots at their reset types and with all of them
Q-Channel: reset types 73 to 77 with the cluster domain from OFF or MEM_RET, 75 to 77 from
FULL_RET with the member below it, 78 to 79 with both in FULL_RET; all Q-Channel 70 to 74, and
75 to 76 with both in FULL_RET. The earlier probe's figures (70 to 72 from OFF with Q-Channel
devices, 76 and 79 with both in FULL_RET) are met again: the cancel acts only in a down leg of
the cluster domain and leaves every up-leg stage with its cycle count, so the change costs this
path no cycle and none was won back; the margin stays 1 cycle in the worst case.

Assertions and cover points
---------------------------

Assertions (``arp_cluster``): the hold only in HOLD, with an idle mode below ON, on one
configured domain that is not a member; the state leaves IDLE only enabled without error; an
error or the enable low puts it in IDLE in the next cycle (hold low); the residency counter is
non-zero in COUNT and zero in IDLE and RUN; no down or abort event while IDLE; the member-down
and wants-up views never both set for a domain, and set only for members; known values on every
output; a deny or fault of the cluster domain in HOLD ends the hold in the next cycle
(``a_left_run``); a CFG_ERR event only from causes judged for the configuration in force and
not all zero (``a_err_evt_judged``); a configuration whose causes, once judged, are all zero
raised no CFG_ERR event in the cycles since its change nor in the cycle it is judged
(``a_valid_cfg_no_err``). In ``arp_pmu_top``: at most one cluster holds a domain.
In ``arp_cluster_regs``: a count at its maximum stays there (no wrap), an event sets its CL_EVT
bit whatever a same-cycle clear, never a write and a read strobe in one cycle.

Cover points (``ARP_COVER`` in ``arp_cluster`` and ``arp_pd_policy``; a ``cover property`` in
``arp_cluster_regs``; simulation): every transition of the state table (IDLE to RUN, RUN to
COUNT, RUN to HOLD, COUNT to RUN, COUNT to HOLD, HOLD to RUN by a member, HOLD to RUN by a deny or
fault, COUNT or HOLD to RUN by a change of the cluster domain or member set, any state to IDLE by
the enable and by an error), a cluster-down entry, an abort, a count saturating; a change of
the configuration while enabled: of the cluster domain, of the member set and of the idle mode
(``c_new_dom_en``, ``c_new_mem_en``, ``c_new_mode_en``), from IDLE without error (the enable
written with a new configuration, ``c_new_cfg_idle``) and outside IDLE (``c_new_cfg_run``), the
causes judged valid and in error after it (``c_judged_valid``, ``c_judged_err``), RUN waiting
for the judgement with every member down (``c_judge_wait``), an error held across a rewrite
(``c_err_held``); in
``arp_pd_policy``: an abort condition first seen while the entry request waits for its
acknowledge, an abort condition first seen in the acknowledge's cycle, a deny taking precedence
over a pending abort, a pending abort cancelled by an emergency, the sequencer's cancel raised
(``c_seq_cancel``), the sequencer's ABORTED answer (``c_seq_aborted``), a cancel the sequencer
ignored past the point of no return (the down leg answered DONE, ``c_past_point``), an
ABORTED completion, a deny under the hold (``c_clu_deny``), a cycle in which the hold would have
started the entry again had it been applied after that deny (``c_clu_deny_blocked``) and the
hold's fall after it (``c_clu_deny_end``); in ``arp_pd_seq``: a cancel taken in each of its stages and one ignored in
``PH_STEP`` (:doc:`uarch_seq`).

What was run
------------

Verilator ``--lint-only -Wall`` of ``arp_cluster`` and ``arp_cluster_regs`` alone at NUM_PD 24
and 3; ``make lint`` (Verilator, slang, the Verible format check, the C driver) and ``make elab``
on both configurations with the units wired. The power-path top-level tests on both
configurations with every cluster disabled (top_onoff, top_deny, top_dep, top_dyn_act,
top_dyn_wake, top_dyn_dep, top_dyn_deny, top_dyn_switch, top_wakelat, top_random seed 1) and
top_apb, top_reset and top_mut_strb: all pass; top_wakelat_phone measures 34 cycles, as before.
A designer's scratch probe (outside the repository; the reference model does not know clusters,
so its mismatch reports were expected and ignored; no design assertion fired) programmed cluster
0 through its registers on both configurations: the configuration error with its cause, event
and interrupt before the member's dependency row, the hold to each idle mode, the cluster wake
latency (figures above), a cluster-down entry counted and its event, the counts and events
cleared, the error again when the row was cleared (the hold fell, the cluster domain returned to
its own target), the cluster disabled; an abort (cluster domain devices answering after 40
cycles, the member's wake during the entry: PD_STATUS last result ABORTED, settled ON, the member
then up) and a wake past the point of no return (during a 200-tick isolation delay of the way
down: the transition completed DONE and the domain came straight back up). The unit tests, the
reference model's cluster prediction and the top-level tests of the feature are not written by
the designer and were not run.

For the sequencer's cancel (the point of no return at the first switch step) and the
``ARP_COVER`` cover points of this unit: ``make lint`` and ``make elab`` on both configurations
(clean); the sequencer's unit tests and a scratch simulation of the cancel (:doc:`uarch_seq`,
"What was run"). With every cluster disabled: on the RTL before the ordering stages moved to
``arp_seq_order``, top_pairs, top_deny, top_corner, top_timeout, top_fclr, top_dyn_act,
top_dyn_deny, top_dyn_dep, top_dyn_switch, top_dyn_wake, top_random_*_s1 and the eight pdt_emerg
tests on both configurations, with top_wakelat_phone and top_inrush_phone: 40 of 40 pass
(top_wakelat_phone 34 cycles, as before); on the final RTL, the Bring-up half of that list with
top_wakelat_bringup: 20 of 20 pass (the Phone half was not run again on the final RTL: the move
leaves every cycle unchanged in the scratch simulation and the unit tests). The member wake
latency (figures above) by the scratch probe on the final RTL. A second scratch probe (outside
the repository; the reference model does not know clusters, so its mismatch reports were
expected and ignored; no design assertion fired) on Bring-up with the final RTL: cluster domain 1
ON, member 2 in dynamic mode at FULL_RET, cluster 0 enabled towards OFF (towards FULL_RET for the
save case), the member's wake raised 10 cycles after the cluster domain's transition reached
the stage under test: devices answering after 60 cycles (PD_STATUS of domain 1: settled ON, last
result ABORTED, abort stage 1 DEVCH), clock devices answering after 80 cycles (stage 2
CLK_STOP), a STEP_ISO delay of 120 (stage 3 ISO), a STEP_SAVE delay of 120 (stage 4 SAVE); each
time CL_COUNT aborts + 1 and the member then ON; and with a LGC_OFF delay of 150, a wake during
the switch steps: last result DONE, CL_COUNT cluster-down entries + 1, the domain back ON, abort
stage still 4 (kept until the next ABORTED). The reset stage (RST) was not reached at the top
level (the reset controller acknowledges an assertion within a few cycles); it is in the
sequencer's scratch simulation. The feature's unit and top-level tests are not written by this
change.

For the deny under the hold (the policy unit applies no hold from a DENIED completion until the
hold falls, :doc:`uarch_policy`, "Cluster hold") and the sequencer's code brought together
(:doc:`uarch_seq`, "What was run"): ``make lint`` and ``make elab`` on both configurations
(clean). Top-level tests on both configurations: top_cluster_stage, top_cluster_past,
top_cluster_two, top_cluster_cfg, top_cluster_random_s1, top_cluster_lat, top_onoff, top_deny,
top_dep, top_dyn_deny and top_corner, with top_random_bringup_s1: 23 of 23 pass
(top_cluster_lat_phone 79 cycles worst, top_cluster_lat_bringup 67, as before). top_cluster_idle
and top_cluster_devch still fail, on both configurations (the reasons are in the test list's
known failures): in top_cluster_idle each denied attempt now comes a residency count after the
previous deny and no abort is counted; the test then reads CL_STATUS right after the denied
entry's close at the pins, in a cycle in which this unit is still in HOLD by its pipeline (the
model accepts the read, the test's own expectation is COUNT). In top_cluster_devch the read of
PD_STATUS [13] after a deny with an abort pending reads 1, as the register section states for a
domain raised by a child (the member wants up). On Phone both tests also fail on checks that
fail the same way on the RTL before this change (run on both). A designer's scratch probe
(outside the repository) on Bring-up traced the deny in top_cluster_idle: the policy unit's
DENIED completion in cycle c, the hold low from c + 3 with no start in between, the state COUNT
from c + 4 and HOLD again from c + 63 at CL_HYST 60. The member wake latency was not probed
again: the change acts only after a deny under the hold.

For the configuration error judged only on causes of the configuration in force (see
"Configuration error"): ``make lint`` and ``make elab`` on both configurations (clean). The
cluster top-level tests on both configurations with top_onoff_phone: top_cluster_stage,
top_cluster_past, top_cluster_two, top_cluster_cfg, top_cluster_random_s1 and top_cluster_lat on
both, with top_onoff_phone: 13 of 13 pass (top_cluster_lat_phone 79 cycles worst,
top_cluster_lat_bringup 67, as before). top_cluster_idle and top_cluster_devch still fail on
both configurations, for the reasons in the test list's known failures; top_cluster_idle_phone
no longer reads CFG_ERR in CL_EVT (its one remaining error is the CL_STATUS read in HOLD, as on
Bring-up). A designer's scratch probe (outside the repository) drove the unit alone at NUM_PD 10:
one write enabling the cluster and naming a new valid domain gives no error, cause or event in
20 cycles, as does the enable written with a new domain after a disable; a member set with a
non-child member raises the error in the second cycle after the write with one event, a domain
whose children the members are not in the third, the idle mode ON in the second; the member set
corrected while in error keeps the error for those cycles and clears it with no new event. The
same probe on a scratch copy with the old error (taken from the pipeline's causes at once) stops
at ``a_err_evt_judged`` and, with that assertion removed, at ``a_valid_cfg_no_err``, in the
first case. The cover points added here were not counted.
