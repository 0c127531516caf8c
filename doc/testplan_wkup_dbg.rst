Test plan: wake-up timer and debug power requests
=================================================

Top-level tests of the wake-up timer (:doc:`units_wkup`) and the debug power requests
(:doc:`units_dbg`), with the registers of ranges 10 and 11 and the interrupt sources 21 WKUP and
22 DBG (:doc:`registers`) and the ``dbg_pwrup_req_i`` / ``dbg_pwrup_ack_o`` pins
(:doc:`integration`). They run on the top-level environment of the main test plan
(:doc:`testplan`: pin monitor, reference model, scoreboard, protocol assertions, clock monitors,
cycle watchdog) in both configurations, with assertions on. The models and the tests' expected
values are written from those sections, not from the design.

How the models predict
----------------------

Wake-up timer (``arp_ref_wkup``), cycle-exact. Its inputs, per aon_clk cycle, are the ones the
section's rules are written on, observed at the top level: the unit's reset, the register
strobes of range 10 (they leave the register block's execute stage a variable number of cycles
after their APB transfer), the comparator attributes (SEC_WKUP_NS) and the power-domain
attributes, and the test bench's timestamp jump. From them it follows the timestamp (0 in the
first cycle after the reset release, plus one per cycle), the compare on the previous cycle's
timestamp, one-shot and periodic comparators with the software write rules (a write in the cycle
of a hardware update), the two snapshots and the event registers. It compares in every cycle the
timestamp pair, the match, late and wake pulses, the range's event bits and the read data of each
read strobe, and each APB read of the range with the value of its strobe as the reading world
sees it (a non-secure read of a secure comparator's block reads zero). The timer's wake pulses
(compared with the model's, as above) enter the power model's wake events (PD_WAKE, IRQ_RAW bit 5)
as a rising edge of the policy unit's wake input. With the line check on (a test whose IRQ_EN
holds only WKUP and DBG, in the secure bank and, where the test uses it, the non-secure one) it
compares ``irq_s_o`` and ``irq_ns_o`` in every cycle with the pending bits of both sources, set in
the cycle after their event pulse and counted in the bank of the instance's attribute of that
cycle.

Debug power requests (``arp_ref_dbg``). The request pins are driven by the tests, each edge at a
random point of an aon_clk cycle. Per domain and cycle: the debug hold (the policy unit's
``dbg_hold_i``, observed at the top level) must show a level the pin held in the two samples
before; the acknowledge is predicted from the hold, the policy unit's
status (ON, not busy, no FAULT) and the emergency request of the previous cycle, with the rearm
after an emergency fall, and compared at the pins; an acknowledge high needs the domain's switches
ON and isolation off at the pins; DBG_EVT is predicted (a set in the cycle of a clear wins; the
cycle of an acknowledge fall to the emergency is left uncompared, since the section's sentence
allows the fall's cycle or the next); each event has one pulse of source 22 within two cycles of
its cause; the read data of each strobe and each APB read (a non-secure read sees the fields of
non-secure domains only) are compared. The hold enters the power model as a raise of the domain
to ON (above the dependency raise, below the emergency): the hold is taken as certain from two
cycles after its rise and as possible until two cycles after its fall when a transition is
explained, it is a need for ON that raises the domain's parents, and a held domain is expected
settled ON unless the emergency takes it.

Power under the hold (the section's rule that software requests, dynamic mode, a cluster going
idle and a system sleep row do not remove the domain's power while the request is high): a
transition whose record opened at the pins with the hold high for four cycles or more, so one
that started under it (a transition in progress at the rise completes first), must not turn off
a logic or RAM switch segment of the domain while the hold stays high, unless the emergency
requested the domain OFF or the domain was in FAULT (a software fault clear ends at OFF) since
the hold rose; a miss is reported as a SAFETY error with the cycle and the segment enables. The
cluster model takes a debug hold on a member as the member wanting up (its effective target is
ON, :doc:`uarch_cluster`, "Terms"), as it takes the member's own targets. The system model needs
nothing more: a domain held above its row's mode is not at that mode at the pins, so it is not
reached and the move stays in progress.

Register model (``arp_reg_model``), ranges 10 and 11. Every register of both ranges is predicted
at the aon_clk cycle its read executes, from the rules of the two sections: WK_TS_LO and
WK_TS_NS_LO the timestamp of that cycle; WK_TS_HI and WK_TS_NS_HI the snapshot the last LO read of
the same pair loaded (bits 63:32 of that read's cycle, 0 after reset); WK_CTRL_j with its enable
cleared in the cycle after a one-shot hit; WK_VAL_LO_j and WK_VAL_HI_j advanced by max(I, 1) in
the cycle after a periodic hit (a software write in the cycle of an update wins for the word it
writes); WK_IVAL_j and WK_MASK_j as written; WK_EVT_j set two cycles after the hit (late with it)
and cleared by W1C (a set in the cycle of the clear wins); DBG_REQ and DBG_ACK the synchronized
request and the acknowledge of that cycle; DBG_EVT set by the request's rise and the
acknowledge's fall to the emergency and cleared by W1C, the emergency fall's own cycle left open
as in the debug model. The facts of each cycle are handed in by the timer and debug models, one
call per cycle (the timestamp and the compare's timestamp, the comparators' hits, the hold, the
acknowledge and the event causes, and the register strobe of the cycle at the unit, which gives
each access's execute cycle); the register values are the register model's own: each write of
the two ranges that the reference model takes is queued in APB order with its data and byte
enables and applied at its strobe (a strobe with no write queued, or of another offset, is an
error), and the timer model's hits are checked against the register model's comparators in
every cycle. A read's value is compared with the APB data once the read has completed, beside
the timer or debug model's own comparison, so a disagreement of the two models fails the test
that reads. The stored values of a comparator's registers follow the hardware updates while no
write of them is pending (a test that writes a register back, such as the map test's write
values, writes its current value). The timestamp read's window check (the timestamp counted from
the reset) is kept until the test bench's jump moves the counter. Every test that reads the two
ranges through the environment is checked this way: the timer and debug tests, the security
tests (``top_sec_map``, ``top_sec_random``: before their reads the jump moves the timestamp to a
random high word, one comparator runs five late periodic matches with an interval of 2^24 cycles
and one matches once, one-shot, before each pass or in a third of the rounds, with SEC_WKUP_NS
drawn at random; the interrupt model is told of each WKUP pending bit), the reset test and the
system tests' timestamp reads.

Tests
-----

Test names in ``dv/tests/wkup/tests.txt``, each on Phone and Bring-up.

=================  ================================================================================
Test               What it does and checks besides the models
=================  ================================================================================
wkup_oneshot       every comparator one-shot ahead of the timestamp, comparators 0 and 1 on one
                   value; the match in t_V + 2 of the model's timestamp, once, not late, enable
                   read 0, WK_EVT_j, PD_WAKE of the masked domain, IRQ_RAW and the line; a
                   comparator far ahead (Phone) never matches; WK_CTRL_0 and WK_EVT_0 read over
                   and over from 80 cycles before comparator 0's match to 40 after it (the enable
                   read 1, then 0, never 1 after a 0)
wkup_periodic      interval 37: first match in t_V + 2, then every 37 cycles, WK_VAL_LO advanced;
                   interval 0: a match every cycle until disabled, WK_VAL_LO_1 read four times
                   meanwhile (each read above the last); a value 30 cycles in the past with
                   interval 3: a run of late matches in consecutive cycles, then every 3
wkup_past          value 0 enabled: match w + 2 from the enabling strobe, late; a high word
                   rewritten below the timestamp while enabled: w + 2 from that write; periodic
                   100 cycles in the past with interval 400: one late match then on time
wkup_carry         40 timestamp jumps 4 to 43 cycles below a carry, each followed by a LO / HI pair
                   (or interleaved pairs of both worlds): the high word is that of the LO read's
                   cycle; fails unless a LO read fell in the cycle after a carry and a pair was
                   read across one; a one-shot value just past a carry matches in t_V + 2
wkup_sec           comparator 1 non-secure, programmed by the non-secure world, mask of every
                   domain: wakes domain 0 (non-secure) only, pending on irq_ns_o; comparator 0
                   secure, same mask: wakes every domain, irq_s_o; non-secure writes to comparator
                   0 ignored, its reads zero; public timestamp words read by both worlds
wkup_attr          a pending WKUP bit moves from irq_s_o to irq_ns_o and back with SEC_WKUP_NS
                   bit 0, in the cycle the attribute changes
dbg_off            child and parent OFF: the request raises the parent, then the child, the
                   acknowledge follows ON (DBG_REQ and DBG_ACK read four times each meanwhile);
                   DBG_REQ, DBG_ACK, DBG_EVT, IRQ_RAW and the line; the
                   fall of the acknowledge within the synchronizer plus one cycle; both back to
                   OFF; a non-secure domain: its pending bit on irq_ns_o, the split reads
dbg_entry          the request rises during an entry from ON to OFF (a long isolation delay): the
                   entry completes, the domain comes back ON, the acknowledge only then; back to
                   OFF after the request falls
dbg_swoff          under the hold software requests OFF and MEM_RET: the domain stays ON with its
                   acknowledge for 1,500 cycles; after the fall it settles at MEM_RET
dbg_dyn            a dynamic-mode domain with no activity, OFF: the request brings it ON and it stays
                   ON for 2,000 idle cycles; after the fall its own decision takes it OFF
dbg_emerg          under the hold, the thermal emergency (TH_TRIG) takes the domain OFF: the
                   acknowledge falls with the request high, DBG_EVT set, the trip follows; a new
                   request after the trip brings nothing back
wkup_random        seeds 1 and 2: 120 random steps of comparator programming (past, near, far,
                   one-shot and periodic, random masks), clears, reads of either world, debug
                   requests raised and dropped, software requests, waits; then everything released
                   and the domains settled where the model expects
dbg_sleep          parent P, child C and a third domain O; row 0 all ON, sleep row 1 all OFF.
                   Asleep: C's request raises P, then C; the acknowledge once C is ON with its
                   clocks running; the system stays asleep for 500 cycles (sleep acknowledge high,
                   SYS_STATUS), O stays OFF; the fall: C and P back to the row's OFF, still asleep;
                   the same with P's request alone (C stays OFF); a wake input. Then C's request
                   before the sleep request: O goes OFF, C and P stay ON for 1,500 cycles with the
                   entry in progress (sleep acknowledge low, SYS_STATUS ENTRY); the fall: both OFF,
                   the entry completes and the acknowledge rises; a wake input
dbg_cluster        the last cluster, members in dynamic mode without activity, idle mode OFF,
                   hysteresis 200, the cluster domain CD held OFF. A: CD's request: ON for 400
                   cycles, the cluster in HOLD (members down, cluster not down), no entry counted;
                   the fall: OFF under the hold, one entry. B: a member's request: CD first, then
                   the member; RUN; both ON for 400 cycles. C: CD's request in RUN, the member's
                   request falls: the count runs, HOLD with CD ON (not down, no entry); CD's fall:
                   OFF, one entry. D: the held entry of CD with a 120-tick isolation step, CD's
                   request during that step: cancelled (PD_STATUS ABORTED, stage ISO, CL_COUNT
                   aborts, CL_EVT ABORT), CD ON in HOLD; the fall: OFF, one entry
dbg_fault          a withheld logic segment acknowledge (ACK_TIMEOUT 200): 1. software's ON ends in
                   FAULT; the request: FAULT kept, acknowledge low, isolation and switch controls
                   held for 600 cycles; DBG_REQ, DBG_ACK, DBG_EVT; the request falls and rises
                   again in FAULT; the clear under the request: OFF, then ON under the hold, the
                   acknowledge only then; the fall: OFF. 2. The request's own power-up ends in
                   FAULT: no acknowledge; the request falls; the clear: OFF, stays OFF; a new
                   request: ON and acknowledge
dbg_fclr           D (the last) a dependency child of P (the one before), D's logic segment
                   withholding its acknowledge (ACK_TIMEOUT 200). A. D's request: P raised, D's
                   power-up ends in FAULT; for 600 cycles D's acknowledge low, its isolation and
                   switch controls held, P ON at the pins; a clear with the segment still failing:
                   D reaches OFF, the hold's power-up ends in FAULT again (acknowledge never high,
                   P still ON for 600 cycles); the segment answers, a second clear: OFF, then ON
                   under the hold and the acknowledge only then (D and P ON, D's clocks running,
                   PD_STATUS ON, DBG_REQ and DBG_ACK); the fall: D at OFF. B. Software's ON of D
                   ends in FAULT; P's request: P's acknowledge with P ON, D still in FAULT (pins
                   held, acknowledge low) for 400 cycles; P's fall: its acknowledge within 4
                   cycles, D still in FAULT for 200; the clear: D OFF and staying OFF. Fails
                   unless three FAULTs were provoked
=================  ================================================================================

Cover points (``dv/cov_check.py``, each on both configurations, from the COVERAGE line every
top-level test prints): a one-shot, a periodic and a late match, a catch-up run, a LO read in the
cycle after a carry, a pair read across a carry, a match of a non-secure comparator, a wake mask
bit dropped by the attribute; a debug request on a domain in OFF, during an entry from ON and
under dynamic mode, a software request below ON under the hold, an acknowledge fall to the
emergency; a request rising with the system asleep on a domain whose row mode is below ON, a
sleep entry starting with the hold high on a domain the sleep row takes below ON, a request
rising on a cluster domain that may be held and on a member whose cluster domain may be held, a
request rising on a domain in FAULT, FAULT entered under the hold, a FAULT cleared under the
hold.

Faults planted
--------------

One-line faults planted in a scratch copy of ``rtl/wkup`` and ``rtl/dbg`` outside the repository
(two Bring-up builds of it, each fault's line selected by a plusarg of its run, the copy removed
afterwards), each run with the test named; every run failed, with the first check named:

====  ==============================================================  ==================================
No.   Fault (one line)                                                Test: failed by
====  ==============================================================  ==================================
W1    the compare ``TP > V`` instead of ``TP >= V``                   wkup_oneshot, wkup_random (seed
                                                                      1): match, wake and event bits a
                                                                      cycle late against the model
W2    the periodic step takes the interval as written (0 not as 1)    wkup_periodic: late flags of the
                                                                      interval-0 matches (and the
                                                                      timer's assertion a_adv_step)
W3    ``ts_hi_o`` (and the snapshot) take ``hi`` instead of           wkup_carry: timestamp pair in the
      ``hi + c``                                                      cycle after the carry, the pair
                                                                      reads' high words
W4    a non-secure comparator's wake mask not gated by the domains'   wkup_sec: the timer's assertion
      attributes                                                      a_ns_mask, whose 1,000 firings
                                                                      end the run before the match
W5    a one-shot match does not clear the enable                      wkup_oneshot: a second match
                                                                      against the model, WK_CTRL and
                                                                      WK_EVT reads
D1    the emergency does not take the acknowledge down                dbg_emerg: the acknowledge
                                                                      against the model (and the unit's
                                                                      assertion a_ack_emerg)
D2    the acknowledge ignores the policy unit's busy bit              dbg_entry: the acknowledge rises
                                                                      during the entry, with the domain
                                                                      not ON at the pins
D3    the request's rise sets no event                                dbg_off: DBG_EVT read data, the
                                                                      event pulse count, the DBG lines
D4    the debug hold tied low                                         dbg_off, dbg_swoff, dbg_dyn: the
                                                                      hold against the request pin;
                                                                      the acknowledge never rises
W6    the timer register file passes every comparator's attribute     wkup_sec: the wake pulses against
      as secure to the timer                                          the model (a secure domain
                                                                      woken by the non-secure
                                                                      comparator), the PD_WAKE check
====  ==============================================================  ==================================

W1 to W5 and D1 to D4 were first run with an earlier version of the tests (range reads also
compared with the register model's stored values); W1, W4, W6 and D4 (dbg_swoff) were run again
with the tests as committed, with the same results. W4 is caught only by the timer's own
assertion in these runs.

For the composition tests (``dbg_sleep``, ``dbg_cluster``, ``dbg_fault``), one-line faults planted
in a scratch copy of ``rtl/policy`` and ``rtl/sys`` outside the repository (one Bring-up build,
each fault's line selected by a plusarg of its run, the copy removed afterwards). Each was also
run with an existing test of the same area, which passed with the fault (the gap these tests
close); every run of the new tests failed, with the first check named:

====  ==============================================================  ==================================
No.   Fault (one line)                                                Test: failed by
====  ==============================================================  ==================================
D5    policy unit: the debug hold not applied while the system        dbg_sleep: the child's
      target is in use                                                acknowledge never rises asleep
                                                                      (bounded wait, 4,000 cycles);
                                                                      sys_sleep passes
D6    system controller: a domain whose effective target differs      dbg_sleep: the system model, the
      from its system target not waited for by the move               sleep acknowledge rising with
                                                                      the parent (raised by its child)
                                                                      and, under the request, the
                                                                      child still ON; sys_partial
                                                                      passes
D7    policy unit: the debug hold not applied under the (applied)     dbg_cluster: case A, the cluster
      cluster hold                                                    domain's acknowledge never rises
                                                                      (6,000 cycles); cluster_fault
                                                                      passes
D8    policy unit: the sequencer's cancel raised only by the          dbg_cluster: case D, the held
      dependency raise, not by any effective target of ON             entry not cancelled (it runs to
                                                                      OFF and comes back), PD_STATUS
                                                                      result DONE and stage 0,
                                                                      CL_COUNT aborts 0, CL_EVT
                                                                      without ABORT; cluster_stage
                                                                      passes
D9    policy unit: the fault clear not passed to the sequencer        dbg_fault: case 1, the clear
      while the debug hold is high                                    under the request never reaches
                                                                      OFF (4,000 cycles); faultexit
                                                                      passes
D10   policy unit: the debug hold not applied while the request       dbg_swoff: the domain leaves ON
      queue is not empty                                              under the request (the test's
                                                                      check; the request then falls
                                                                      before the switch steps);
                                                                      dbg_sleep passes (no software
                                                                      request in it)
D11   policy unit: the debug hold not applied to a domain settled     dbg_cluster: case A, the domain
      ON under the (applied) cluster hold                             leaves ON under the request
                                                                      (the test's check, cycle 685),
                                                                      then the debug model: the
                                                                      acknowledge high with the domain
                                                                      not ON at the pins, and the
                                                                      power check (SAFETY: the RAM
                                                                      segment turned off under the
                                                                      request, cycle 698);
                                                                      cluster_fault passes
====  ==============================================================  ==================================

D10 and D11 were planted to see the power-under-the-hold check fail: it fires in D11, where the
request stays high through the switch steps; in D10 the test drops the request at its first
failed check, before them.

Faults planted for the register model's prediction of ranges 10 and 11, in a scratch copy of the
worktree outside the repository (one Bring-up build, each fault's line selected by a plusarg of
its run, the copy removed afterwards; the copy without a fault selected passed ``sec_map``). Each
run failed with the register model's read check (``READ 0x48..: ..., expected ... in the bits
timed by the read``) among its errors, beside the timer model's:

====  ==============================================================  ==================================
No.   Fault (one line, ``arp_wkup_regs``)                             Test: failed by
====  ==============================================================  ==================================
R1    a one-shot match does not clear the enable                      wkup_oneshot, sec_map (seed 1),
                                                                      sec_random (seed 1): the timer
                                                                      model's match pulses first, then
                                                                      the register model's WK_CTRL_0
                                                                      reads (enable 1, expected 0) and
                                                                      WK_EVT_0 (late set)
R2    the secure snapshot loaded by a WK_TS_HI read instead of a      wkup_carry, sec_map (seed 1): the
      WK_TS_LO read                                                   timer model's read data of
                                                                      WK_TS_HI and the register
                                                                      model's WK_TS_HI reads (the high
                                                                      word of an earlier HI read, 0
                                                                      before the map test's jump)
====  ==============================================================  ==================================

R2 was not caught by ``sec_random`` (seed 1, Bring-up): its random reads of range 10 read no
WK_TS_HI word whose snapshot differed from the high word of the last HI read.

What was run
------------

Bring-up, the twelve tests of ``dv/tests/wkup/tests.txt`` on the RTL (seed 1 of the random test):
11 passed, ``top_wkup_attr_bringup`` failed (listed in ``dv/known_failures.txt``: after the
SEC_WKUP_NS write the lines move one cycle after the attribute register takes its new value, where
the register section moves the pending bit in that cycle; the register block's own line
assertions fire in the same cycles). Figures: ``dbg_off``'s acknowledge 94 aon_clk cycles after
the request pin rose (a child and its parent from OFF, step delays 0); ``wkup_carry`` 2 LO reads
in the cycle after a carry and 20 pairs across one over its 40 jumps; the random test (seed 1)
3,737 cycles, 3 matches, 10 acknowledge rises, 12 transitions checked.

Phone, the thirteen tests of the file on the RTL (seeds 1 and 2): 12 passed, ``top_wkup_attr_phone``
failed with the same cause (listed). Figures: ``dbg_off``'s acknowledge 131 cycles after the
request pin rose; ``wkup_carry`` 2 LO reads in the cycle after a carry, 20 pairs across one; the
random test 5,389 cycles, 55 matches, 23 transitions (seed 1) and 4,180 cycles, 5 matches, 30
transitions (seed 2).

Cover points, counted by ``dv/cov_check.py`` over the passing tests of both runs (its other checks
need the whole suite and were not run): every one of the thirteen reached on both configurations
(Phone / Bring-up: one-shot 9 / 6, periodic 90 / 59, late 49 / 25, catch-up 60 / 41, LO read after
a carry 2 / 2, pair across a carry 20 / 20, non-secure comparator match 1 / 1, mask bit dropped by
the attribute 23 / 2, request on OFF 21 / 8, during an entry 1 / 3, software request below ON
under the hold 11 / 5, under dynamic mode 1 / 1, acknowledge fall to the emergency 1 / 1).

The sixteen fault runs above (Bring-up, in the scratch copy): all failed as listed.

Beside them, on the final environment (Bring-up, one run): the thirteen tests of the file (seeds 1
and 2 of the random test) with the same results as above, and the existing tests
``top_reset_bringup``, ``top_apb_bringup``, ``top_onoff_bringup``, ``top_wake_bringup``,
``top_random_bringup_s1``, ``top_sec_map_bringup``, ``top_sec_irq_bringup`` and
``top_sec_random_bringup_s1``, all passed (the models check every cycle in every test). ``make
lint`` and ``make elab`` passed on the final state.

Composition tests (``dbg_sleep``, ``dbg_cluster``, ``dbg_fault``), through the test runner on the
RTL: both configurations, all six passed. Run times and lengths (Phone / Bring-up): dbg_sleep 46 s,
4,305 cycles / 3 s, 3,869 cycles; dbg_cluster 44 s, 4,140 cycles / 2 s, 3,761 cycles; dbg_fault
21 s, 3,073 cycles / 3 s, 2,774 cycles. Figures: a request on a child asleep in an all-OFF row,
parent first: acknowledge 125 / 96 cycles after the request pin rose (its parent alone: 65 / 49);
the acknowledge after the fault clear's write under the request (OFF, then ON): 72 / 55 cycles.
The seven new cover points, counted by ``dv/cov_check.py``'s timer and debug check over these six
logs (its other checks need the whole suite and were not run): each reached on both
configurations (Phone / Bring-up: during sleep 2 / 2, sleep entry 1 / 1, cluster domain 2 / 2,
member 1 / 1, on FAULT 2 / 2, FAULT entered 1 / 1, FAULT cleared 1 / 1). The faults D5 to D11
(one Bring-up build of the scratch copy): every new test's run failed as listed, and the
existing test named beside each passed; the three new tests passed in the same build without a
plusarg. With the final environment (the debug
model's power check and cover points, the cluster model's want-up from the hold), every other
test of ``dv/tests/wkup``, ``dv/tests/cluster`` and ``dv/tests/sys`` on Bring-up with
``top_onoff``, ``top_dep``, ``top_random`` (seed 1), ``top_timeout`` and ``top_faultexit``: 41 of
41 passed (the composition tests among them); on Phone every other test of
``dv/tests/wkup`` with ``top_cluster_fault``, ``top_cluster_two`` and ``top_sys_partial``: 16 of
16 passed (``top_wkup_attr`` on both: it passes now, not the failure recorded above). ``make
lint`` and ``make elab`` passed.

Specification gaps met while writing them (the tests check only what the text states):

- The debug section names the request's fall and the emergency as the only causes of the
  acknowledge's fall; it does not say what the acknowledge does when a domain whose acknowledge
  is high enters FAULT (the policy unit's FAULT from IDLE, a sequencer fault reported while
  settled). Not tested.
- A domain in FAULT under a request: the section says the acknowledge stays low until software
  has cleared the fault and the domain has come up, but not in so many words that the clear
  under the request first takes the domain to OFF (its power removed while the request is high)
  before the hold brings it up; the tests take the policy unit's rule (a clear ends at OFF) and
  the hold's (then ON), and the power check excuses a domain that was in FAULT since the hold
  rose. A clear under a request with the switch still failing (FAULT again by the hold's own
  power-up, by those rules) was not tested then; ``dbg_fclr`` (A) tests it now.
- The policy unit's abort lists what makes the effective target ON during an abortable entry (a
  child's raise, the hold falling, dynamic activity or wake) without the debug hold; its
  condition is the effective target ON, which the debug hold makes so: ``dbg_cluster`` case D
  expects the cancel.
- A request held across a sleep entry keeps the entry in progress with no bound (the system
  section: the move stays in progress until the request lets it go); the text gives no
  time-out or partial outcome for it, and the test waits 1,500 cycles only.
- Whether a request on a child in FAULT keeps its parents raised (``need_on_o`` in FAULT follows
  the latched pair) is not said in the debug section; not tested then (``dbg_fclr`` (A) checks
  the parent ON at the pins now, by the sentence added since). A request on the parent of a
  domain in FAULT (``dbg_fclr`` (B)): the section gives the parent's hold and acknowledge; what
  the parent does after its request falls while its child is still in FAULT (the child's need
  for ON in FAULT) it does not give, and the test leaves it to the power model.

The debug section now states each of these (after the runs above): an acknowledged domain does not
enter FAULT (the hold keeps its target ON; only the emergency takes it down, lowering the
acknowledge first), a fault clear under the hold is served as any clear (OFF, then up by the
hold), the parents stay raised while a held domain is in FAULT, the hold is a cause of the abort
of a pending entry, and a request across a sleep entry keeps it in progress with no time-out.

With the register model predicting ranges 10 and 11 (the tests reading both ranges through it
as well), on Bring-up: the thirteen tests of ``dv/tests/wkup/tests.txt``, the security tests
(``top_sec_map``, ``top_sec_viol``, ``top_sec_lock``, ``top_sec_posted``, ``top_sec_attr``,
``top_sec_irq``, ``top_sec_random`` seeds 1 and 2, ``top_sec_pop``), ``top_reset`` and the ten
system tests of ``dv/tests/sys/tests.txt`` (which read the timestamp): all passed; then, on the
final state, every one of the 133 Bring-up top-level tests of the ``tests.txt`` files: all
passed. On Phone: the thirteen tests of ``dv/tests/wkup/tests.txt``, the nine security tests
(``top_sec_random`` seeds 1 and 2), ``top_reset``, ``top_sys_sleep`` and ``top_sys_race``: all
passed. Reads predicted by the register model per test (ranges 10 / 11, Phone):
``wkup_oneshot`` 26 / 0, ``wkup_periodic`` 6 / 0, ``wkup_carry`` 120 / 0, ``dbg_off`` 0 / 15,
``wkup_random`` 24 / 7 and 26 / 7, ``sec_map`` 184 / 156 (Bring-up 173 / 156), ``sec_random``
24 / 5 and 33 / 2 (Bring-up 27 / 8 and 37 / 7); ``dbg_off``'s acknowledge 131 cycles after the
request pin rose (Bring-up 94), as before. On the loaded machine ``top_sec_map_phone`` took 423 s
(275 us simulated, the timer's set-up adding a few hundred of its about 55,000 aon_clk cycles)
and ``top_sec_random_phone`` 73 and 72 s. A first version of ``sec_random`` with the matches
inside its power rounds failed seed 1 on Phone: the rounds then drew other values and read a
PD_STATUS during a transition, whose busy bit the power model does not predict (a known limit of
the model); the timer rounds now follow the power rounds, which run as before.

Not run: ``dv/cov_check.py`` over the whole suite and the test command. The system power-state
controller's interplay with the timer (timer matches as system wake sources) is not tested here
(the system target and sleep rows are, with the debug requests, in ``dbg_sleep``), and a timer wake pulse into a domain in dynamic mode is not modelled by the power
model (no test programs a timer mask with a dynamic-mode domain).

``dbg_fclr`` (a fault clear under the request with the switch still failing, a request on the
parent of a domain in FAULT), through the test runner: ``top_dbg_fclr_bringup`` passed (3,592
aon_clk cycles; three FAULTs of D, the FAULT-entered-under-the-hold and fault-cleared-under-the-
hold cover points 2 and 2) in the run of every Bring-up test of ``dv/tests/sys`` and
``dv/tests/wkup`` (35 of 35 passed), and ``top_dbg_fclr_phone`` passed (3,876 cycles, the same
counts) beside ``top_dbg_sleep_phone`` (passed) and ``top_dbg_fault_phone`` (passed). No fault
was planted for it.
Still not tested: a software request to a full queue of a domain under the debug hold (it stalls
the APB port like any full queue, which the random tests avoid); the timestamp's carry reached by
counting (``wkup_carry`` and the security tests force the counter and its pipeline register,
``u_wkup.lo_q``, ``hi_q`` and ``lo_p_q``, from the test bench: the force names the design's flops
and their relation, so the carry from a count that started at reset, about 2^32 cycles, is run by
no test).
