Test plan: security split
=========================

Top-level tests of the secure and non-secure register split (:doc:`registers`, "Security split"):
the world of every access (PPROT[1]), the attribute of every register and field, the violation
record and its interrupt, the lock, the two interrupt banks and lines, and the hardware safety
rules that cross the split. They run on the top-level environment of the main test plan
(:doc:`testplan`: pin monitor, reference model, scoreboard, protocol assertions, clock monitors,
cycle watchdog) in both configurations, with assertions on. Expected values come from the
register section; the environment's models are written from it, not from the design.

How the environment predicts an access of either world
------------------------------------------------------

- The APB agent drives PPROT[1] from the transaction's world (0 secure, 1 non-secure) and
  PPROT[0] and PPROT[2] at random; a test may draw the world of each transfer at random.
- The register model (``arp_reg_model``) holds the attribute of every register and field as the
  register section's table gives it (public, secure only, a power domain's, a DVFS domain's or a
  PLL's, split by field, banked), the attribute registers, the lock, SEC_CTRL, the violation record
  (first word address and PWRITE since the last clear, the count saturating at 255) and the
  non-secure bank's IRQ_EN. Before an access it gives its verdict from the attributes in effect
  (accesses are predicted in APB order, the order in which they execute): a decode error of
  apb_clk (PSLVERR in either world, no violation); a violation (a non-secure access of a secure
  register reads zero and has no effect; PSLVERR only for a read or checked write with ERR_EN set;
  a posted write completes as any posted write); a split register's fields of the access's world
  (a non-secure W1C clears only its own ones, and a one in a secure field is a violation); the
  bank of an interrupt register; an attribute write ignored under the lock.
- An access that reaches its register goes to the reference model as a first-release access, with
  the other world's fields masked: the model's predictions (status, events, transitions) stay
  those of the first release, which the split does not change. A non-secure read of a split
  register compares the non-secure fields with the model and the secure ones with zero, without
  narrowing the model's allowed states by it.
- The interrupt model (``arp_sec_irq``) keeps one pending bit per source and instance: DONE,
  DENIED and FAULT of a domain are the reference model's shares of that domain, DEP_ERR its own
  bit, SEC_VIOL the register model's violations, and every other source is set by the test that
  makes it fire for a known instance. IRQ_RAW of a bank is the OR of the pending bits whose
  instance has that bank's attribute in effect (secure-only sources are always secure), a clear in
  a bank clears its own world's bits only, IRQ_STATUS is IRQ_RAW AND the bank's IRQ_EN, and each
  line is expected high while its bank's IRQ_STATUS is non-zero. Because the banks are computed
  from the attributes, a pending bit moves with its attribute and is in exactly one bank.
- Once any non-secure access or attribute has occurred, every access of the interrupt registers,
  and every access of the security range, takes this path in both worlds; before that the secure
  bank is the first release's single view and the first-release path is kept.

Tests
-----

Every test is listed as ``top_<test>_phone`` and ``top_<test>_bringup``, in ``dv/top/tests.txt``
(``sec_pop`` and ``sec_src_dvfs`` in ``dv/tests/sec/tests.txt``). A test fails at once if the
security range answers PSLVERR (the split is not integrated). Each test bounds every phase of its
stimulus with its own cycle watchdog, sized from the phase (40 aon_clk cycles per register access
plus 1000; a settled state: the wait's own timeout plus 2000; the PLL bring-up: 200 status polls
per PLL; the DVFS, fault and thermal-trip waits: their poll limits; a wait for a unit's event: the
cycles its stimulus gives, twice a window or three sample periods with their timeouts, plus
margin), which ends a hang with "WATCHDOG: <test>: no progress within the bound of the phase
waiting for <what>".

==========  ========================================================================================
Test        What it covers
==========  ========================================================================================
sec_map     Every register of the map, and the first unmapped word of each block, read from both
            worlds at reset (every resource secure); then, with every other domain ON and requests
            completing, after each attribute setting (all resources secure, three random settings,
            all non-secure) and each ERR_EN value, a random sample of each range of the map
            (global, per-domain, per-clock, per-reset domain, PLL, DVFS, thermal, security, AVS,
            governor, energy budget, cluster, energy counters): one word of each access class the
            range holds (RW, RO, W1C, CMD, CHECKED and an unmapped word), each from any of the
            range's blocks, and more of its words at random up to five, drawn again for each
            ERR_EN value and for the secure writes; each sample read from both worlds, written from
            the non-secure world (values that would act if a secure register took them: the
            SYS_RST and TH_TRIG keys, a mode change, a dependency row) and read back from both
            worlds; then another sample written from the secure world; the violation record and
            both lines after each pass. The whole map is read once (at reset); the samples keep the
            run time proportionate (Phone ran past the run script's 900 s wall-clock limit with the
            whole map in every pass, and still with a quarter of every block).
sec_viol    Each kind of violation, with ERR_EN clear and set: reads of secure-only registers and
            of a secure domain's, DVFS domain's and PLL's registers, posted writes of each, the
            SYS_RST and TH_TRIG keys and a policy request from the non-secure world (no effect),
            checked PD_DEP writes (PSLVERR only with ERR_EN, the table unchanged), W1C writes with
            ones in secure fields of PD_DONE and PLL_EVT (the non-secure ones still cleared), ones
            in secure-only source bits of IRQ_RAW; non-secure decode errors are no violations;
            300 back-to-back violating posted writes (no wait state, the count saturates at 255);
            the first violation's address and PWRITE after a clear; SEC_VIOL on the secure line
            only, not cleared by the non-secure world.
sec_lock    Attributes change while unlocked; SEC_LOCK written zero stays clear; once set, every
            attribute write is ignored from the next command on (no PSLVERR, no violation), seen
            by back-to-back accesses of both worlds; writing zero does not clear it; SEC_CTRL still
            changes; non-secure writes of the lock and attributes are violations; a power-on reset
            clears the lock and the attributes.
sec_posted  Bursts of 96 back-to-back posted writes from the non-secure world, and mixed with
            secure ones, with ERR_EN clear and set: policy requests (at most a queue depth per
            domain) to non-secure domains (taken) and to secure ones (ignored), configuration of
            both, secure-only registers, the attribute registers, split W1C writes, both banks'
            IRQ_RAW and IRQ_EN; every write completes with no wait state and no PSLVERR; the taken
            requests run and the ignored ones do not (the model checks every transition).
sec_attr    Requests queued and a transition in flight while the domain's attribute changes back
            and forth: every request completes, DONE pending in the bank of the attribute in
            effect. One pending bit enabled in both banks moved by 40 back-to-back attribute
            writes: in every aon_clk cycle exactly one line is high (never both, never none); a
            clear from the other bank leaves it, from its own bank removes it; a bit moved into a
            bank with its enable clear drives no line.
sec_irq     Every source made to fire for a known instance and read in both banks, then moved by
            its instance's attribute to the other bank and line and read again: DONE, DENIED,
            WAKE, DEVCH_TO, FAULT, FCLR_FAIL and FCLR_DONE of one domain, PLL (the bring-up's
            locked events), DVFS (a completed operating-point change), CLUSTER (a cluster's
            configuration error, on the line of its cluster domain), and the secure-only DEP_ERR,
            INRUSH_CFG and SEC_VIOL (never in the non-secure bank). Its DVFS step leaves the clocks
            of DVFS domain 0 at the operating point's ratio (the DVFS controller owns it from its
            first divider command), which the clock checks follow.
sec_random  Twelve rounds (``+ROUNDS``) of random attributes, ERR_EN, policy requests from random
            worlds and random reads and writes of the map from random worlds, with device denies
            and latencies, each followed by the settled state, status, both banks, both lines and
            the violation record. Then the safety rules across the split: a non-secure child's ON
            request raises its secure parent; a wake input routed by a secure domain's
            PD_WAKE_MASK wakes it in dynamic mode while the non-secure world cannot change the
            routing; the emergency (TH_TRIG from the secure world, after a non-secure TH_TRIG that
            is a violation with no effect) turns off the non-secure domains of TH_EMG_MASK, a
            secure domain outside it stays ON, thermtrip_o rises.
sec_pop     SEC_VIOL_POP, the record's read and clear: 40 rounds of non-secure violating posted
            writes right before a secure pop (back to back with it, so they execute in the aon_clk
            cycles just before the read's), an optional non-secure pop (itself a violation, which
            clears nothing), violations right after the pop (the first commands once the read has
            completed: the APB is held by the read, so none can execute in the cycle right after
            it); ERR_EN changed every eight rounds; each pop, SEC_VIOL_INFO and SEC_VIOL_COUNT
            checked against the register model, and the popped counts adding up to the violations
            issued; 300 violations saturate the count at 255 and one pop clears it; SEC_VIOL stays
            pending. Fails at once if the register is not mapped.
==========  ========================================================================================

The interrupt sources of the thermal manager and of the DVFS domains' units are made to fire by
``sec_src_dvfs`` (first row below), those of the system state controller, the wake-up timer and
the debug requests by ``sec_src_sys`` (``top_sec_src_sys_phone`` and ``top_sec_src_sys_bringup``,
in ``dv/tests/sec/tests.txt``; second row), on the
same environment and with the same phase watchdog (a move of one domain: 10,000 cycles; a
comparator match: 300 cycles past its value; a debug power-up: 4,000 cycles). Both banks' IRQ_EN
hold SYS, WKUP and DBG only, so each line is the OR of these three sources' pending bits of its
bank, and the test makes only one of them pending at each check.

============  ======================================================================================
Test          What it covers
============  ======================================================================================
sec_src_dvfs  THERM_WARN, THERM_HOT, THERM_CRIT, SENSOR_FAIL, AVS, GOV and ENERGY, each made to fire
              for a known instance by the event its unit's section gives, with every IRQ_EN bit set
              in both banks; each time the unit's event register is read against the bits that
              event sets (and the unit's status where it is cheap), then the event register is
              cleared (the pending bit stays), both banks' IRQ_RAW and IRQ_STATUS are compared with
              the interrupt model and the source's bit with the table's rule (the bank of the
              instance's attribute, the secure bank only for a secure-only source), both lines at
              the pins; then a clear from the other world (nothing cleared; a non-secure one in a
              secure-only bit is a violation) and one from the owning world (cleared), each read
              again. Two rounds: DVFS domain 0 secure, then DVFS domain 1 (Bring-up: domain 0
              again, its attribute flipped) non-secure, the other DVFS domains of the opposite
              attribute, every write to the domain's units from its owning world. AVS: the loop
              enabled with no monitor taking part (STOPPED, event none). GOV: every window a down
              decision (thresholds 0x1FF) with minimum and maximum point 1, so the first window
              requests point 1 from 0 (event request, GOV_STATUS last point 1) and no later one
              does; the DVFS steps to 1 and back fire DVFS. ENERGY: budget 0, a group of one
              domain in OFF with an OFF weight of 1, windows of 2^8 cycles: the first window is
              over the budget and lowers the throttle cap (R = 0, event LOWERED only; the throttle
              disabled before the second window's decision). Thermal, with every resource
              non-secure: sensor 0 (one sample per average, the reset thresholds) above warm
              (warm enter), above hot (hot enter, no warm event), the last sensor not answering
              within the sample timeout (failed, TH_STATUS failed bit; then a late answer and a
              disable clear the flag with no event), sensor 0 above critical (critical, then the
              emergency with TH_EMG_MASK zero and every DVFS domain at point 0: started, DVFS at
              lowest, masked domains OFF and the trip, ``thermtrip_o`` high, TH_STATUS critical
              sensor 0, neither by timeout nor by TH_TRIG); a power-on reset ends the trip.
sec_src_sys   SYS (source 20, secure only), WKUP (21, comparator j by SEC_WKUP_NS bit j) and DBG
              (22, power domain d by its attribute), each made to fire for a known instance, then
              IRQ_RAW and IRQ_STATUS of both banks read (each read compared with the interrupt
              model, and the source's bit with the rule for its instance: the bank of its attribute,
              SYS in the secure bank only) and both lines compared at the pins. SYS: a software move
              of one secure domain to ON (MOVE_DONE; a non-secure SYS_CMD before it is a violation
              with no effect); SYS_EVT read from both worlds; a non-secure clear of bit 20 is a
              violation (SEC_VIOL_COUNT one more) and clears nothing, the secure clear removes it;
              SYS_EVT stays set until its own clear (a non-secure one is a violation with no
              effect). WKUP: comparator 0 secure, programmed by the secure world with a value in the
              past, comparator 1 non-secure, programmed by the non-secure world 200 cycles ahead, no
              domain in either mask; WK_EVT_j read from both worlds; a non-secure clear with only
              comparator 0 pending clears nothing (no violation: the source is not secure only);
              both pending, one in each bank, both lines high; the secure clear takes comparator 0
              only. DBG: a debug power request on a secure domain and on a non-secure one (the
              request's sticky event); DBG_EVT read from both worlds (the split fields); the same
              clears; a non-secure DBG_EVT write with ones in both domains' fields is a violation
              and still clears the non-secure field. For WKUP (comparator 1) and DBG (the non-secure
              domain): the pending bit, alone among the enabled sources, moved by 16 back-to-back
              writes of its attribute bit, with IRQ_RAW of both banks read every four writes: in
              every aon_clk cycle exactly one line is high, the one of the attribute in effect in
              that cycle as the design holds it (never both, never none, and the test fails unless
              it saw every change); then the bit moved once more each way, a clear from the bank
              that does not hold it leaving it and one from its own bank removing it. The debug
              requests released, both domains back at OFF; one DBG event pulse per request (the
              debug model).
============  ======================================================================================

Cover points
------------

The environment's covergroups collect, in every top-level test of both configurations: each access
class (RW, RO, W1C, CMD, CHECKED) and each resource class (public, secure only, a secure resource's
register, a non-secure resource's register, split, banked) by each world; each violation kind
(read with and without PSLVERR, posted write, checked write with and without PSLVERR, a one in a
secure field of a split register, a one in a secure-only source bit of IRQ_RAW); each interrupt
source on each line it can reach: every source of the release on ``irq_s_o``, and every source
that is not secure only on ``irq_ns_o``. An access counts when it is predicted (decode errors do not
count); a source counts on a line when a read of that bank's IRQ_RAW or IRQ_STATUS shows it
pending where the model predicts it. The thermal sources are secure only; ``sec_src_dvfs`` reads
them in both banks (the thermal tests of :doc:`testplan_pll_dvfs_thermal` read them in the secure
bank through their own path, which does not sample these points).

``dv/cov_check.py`` checks these points over the passing top-level tests of both configurations,
from each test's COVERAGE lines, and fails naming every hole: every access class and every
resource class by each world, every violation kind, and the sources DONE, DENIED, FAULT, WAKE,
PLL, DVFS, DEVCH_TO, FCLR_DONE, FCLR_FAIL and CLUSTER on both lines and DEP_ERR, INRUSH_CFG and
SEC_VIOL on ``irq_s_o``, THERM_WARN, THERM_HOT, THERM_CRIT and SENSOR_FAIL on ``irq_s_o`` and AVS,
GOV and ENERGY on both lines (``sec_src_dvfs``). SYS, WKUP and DBG are not among them (below).

``sec_src_sys`` reaches SYS on ``irq_s_o`` and WKUP and DBG on both lines, and
``dv/cov_check.py`` checks these five points too. SYS on ``irq_ns_o`` is no point: the source is
secure only, and the test checks that it never shows in the non-secure bank.

Not covered
-----------

- The response time of a violating read or checked write (the same number of aon_clk cycles as a
  read of the same address) is not measured.
- An attribute change's effect on a line is checked cycle by cycle only in ``sec_attr`` (one
  pending bit); elsewhere the lines are compared after the commands issued have executed.
- The sources kept by the interrupt model (WAKE, PLL, DVFS, THERM_WARN, THERM_HOT, THERM_CRIT,
  SENSOR_FAIL, DEVCH_TO, FCLR_DONE, FCLR_FAIL, INRUSH_CFG, AVS, GOV, ENERGY) are predicted only
  where a test makes them fire for known instances (the PLL bring-up of the default setup: every
  PLL's locked event; the wake of ``sec_random``: every domain whose PD_WAKE_MASK routes the
  input; the events of ``sec_src_dvfs``); in the random test's rounds they do not fire, and the
  emergency of ``sec_random`` (by TH_TRIG) is not followed by a read of the banks.
- ``sec_src_dvfs`` makes one event of each source: not AVS's limit, timeout and bound, a governor
  request by an up decision, ENERGY's FLOOR and RAISED, the warm and hot leave events, nor the
  emergency started by TH_TRIG (each sets the same pending bit, by the interrupt table); two
  instances of one of these sources are never pending at once, and on Phone DVFS domains 2 and 3
  make no event.
- The interrupt model sets SEC_VIOL's pending bit at the violation; the register block sets it in
  the cycle after the violation's execute cycle (microarchitecture, security range), so a read of
  IRQ_RAW executing right behind a violating posted write reads it clear. ``sec_src_dvfs`` puts a
  read between the two (its first Bring-up run, without it, failed on that bit); no test compares
  that cycle.
- After the attribute settings ``sec_map`` reaches each access class of each range in every
  draw, but not every register: each register is read from both worlds at reset only, with every
  resource secure.
- The thermal sources, AVS, GOV and ENERGY also fire in their units' own tests, and SYS, WKUP
  and DBG in the system state, timer and debug tests, which read them through their own
  models without sampling these points (they make WKUP and DBG unknown to the interrupt
  model); only ``sec_src_dvfs`` and ``sec_src_sys`` count them on the lines.
- SYS, WKUP and DBG in the banks: ``sec_src_sys`` makes them fire in the security banks (the item
  above holds for them in the system state, timer and debug tests). Not covered there: SYS from
  an event other than MOVE_DONE (WAKE_DONE, PARTIAL, CMD_ERR); comparators past the first two on
  Phone, periodic matches and a comparator with a wake mask; the DBG event of an
  acknowledge's fall to the emergency; an event in the same cycle as its bit's clear; the moves
  of a pending bit by its attribute are checked cycle by cycle for one comparator and one domain,
  against the attribute register as the design holds it.
- SEC_VIOL_POP: a violation executing in the aon_clk cycle right after the pop's cannot be made
  from the APB (the read holds the bus until its response); the boundary after the read is
  exercised by the first commands after it.

Status
------

Earlier runs (before this landing): ``sec_lock`` and ``sec_attr`` passed in both configurations;
the other twelve security tests failed and were listed known failures.

Analysed and decided by the register section on this landing (each decision in its commit):

- ``sec_irq``'s scoreboard failure (a clock gated with its Q-Channel in RUN): the check was wrong.
  After the test's DVFS step the DVFS controller drives the ratio of its domain's clocks (point
  0: ratio 16 on Phone, 4 on Bring-up), which the specification's clock controller section
  states; the run window was set from CLK_CFG only (ratio 1). A probe in a scratch copy showed
  the clocks toggling at a steady 64 ns (Phone) from domain 0's power-up; no clock was gated
  under a device with work. The environment now widens the window on a DVFS request. Run:
  ``top_sec_irq_bringup`` with the fix and the main line's RTL: no scoreboard error (11 before),
  only the CLUSTER bank mismatches below left.
- The RTL was wrong in the rest: the cluster registers and the CLUSTER source now take the
  cluster domain's attribute (the non-secure IRQ_EN bit 18, the bank mismatches of IRQ_RAW and
  IRQ_STATUS in ``sec_irq``); the AVS and governor ranges their DVFS domain's (the register
  mismatches after non-secure writes); a non-secure W1C write of a split register is a violation
  only for a one in a field of a secure resource (SEC_VIOL_COUNT's excess: ones in bits past
  NUM_PD of PD_DONE, which belong to no resource; the IRQ_EN writes were not involved). Run on
  Bring-up, on a scratch copy with this RTL and the environment fix: ``sec_map``, ``sec_viol``,
  ``sec_posted`` and ``sec_irq`` pass (with a probe, the 179 violations of ``sec_posted`` the
  same in the RTL and the model); they are no longer listed. ``sec_random`` seed 1 failed only
  on an INRUSH_STATUS read under traffic (the reference model predicted a settled zero for the
  weight in use), since changed in the model.
- Faults caught: the main line's RTL is the planted fault of these fixes; on it ``sec_map``,
  ``sec_viol``, ``sec_posted``, ``sec_irq`` and ``sec_random`` fail (Bring-up, the runs above).
  ``sec_pop`` fails on the main line's RTL at its first access (SEC_VIOL_POP is not mapped), and
  is listed as a known failure until the register is in the RTL; no fault inside SEC_VIOL_POP
  could be planted yet.

Not run yet on this landing (a full build of both top-level benches took over an hour on the
shared machine): the Phone runs of every security test, ``sec_random`` with the model change,
``sec_lock``, ``sec_attr``, ``sec_pop`` and the sampled ``sec_map`` on this branch's own build,
and the coverage check over a full test run. The Phone security tests and ``sec_random`` stay
listed in ``dv/known_failures.txt`` until they have passed. ``dv/cov_check.py`` now checks the
cover points above; run on the coverage data of the four Bring-up tests that passed, it found no
security hole.

Analysed and decided by the register section after this landing, each on the environment's
side (no RTL change):

- ``sec_pop``'s IRQ_RAW bit 6 (PLL) in the secure bank: the default setup's PLL bring-up sets
  every PLL's locked event (PLL_EVT, source PLL); the interrupt model now marks those events
  after the bring-up in every security test.
- ``sec_random`` seed 2 on Bring-up, WAKE in the non-secure bank: the wake input's rise is an
  event of every domain whose PD_WAKE_MASK routes it (PD_WAKE, "an enabled wake input of domain
  d rose"), and the random rounds had left random masks in other domains, among them a
  non-secure one; the test now marks each such domain.
- ``sec_random`` seed 2 on Phone, RST_CFG [16] of reset domain 1 read set: the read executed
  inside PD1's MEM_RET to ON transition, after its reset release (a trace of the run); the
  reference model predicted the released bit from the settled mode. RST_CFG [16] and the
  domain's RST_STATUS bits are now compared only while the domain has no open transition and
  no queued request.
- ``sec_map`` on Phone: a timed run showed about 150 s for the whole map at reset and about 60 s
  for each draw of a quarter of every block (482 words); it now draws a sample of each range
  (66 words), and the Phone run takes 286 s (48,777 aon_clk cycles).

Run with these changes: every security test passes on both configurations (``sec_map``,
``sec_viol``, ``sec_lock``, ``sec_posted``, ``sec_attr``, ``sec_irq``, ``sec_pop`` and
``sec_random`` seeds 1 and 2; nine runs each). The three mismatches were in the environment,
so no fault was planted in the RTL for them; ``sec_map``'s checks are those it had (its sample
per pass is smaller), and ``sec_pop`` and ``sec_random`` seed 2 failed on the environment
before the fixes. Not run: the coverage check over a full test run (``sec_map`` alone reaches
every access class and resource class by each world and every violation kind on both
configurations).

``sec_src_dvfs`` (added after those runs), run on the main line's RTL with no RTL change: passes
on both configurations, Bring-up in 2 s (4,109 aon_clk cycles, 386 APB transfers), Phone in 31 s
(4,297 cycles, 455 transfers). Each run reaches every pair the coverage check gained: THERM_WARN,
THERM_HOT, THERM_CRIT and SENSOR_FAIL on ``irq_s_o``, AVS, GOV and ENERGY on both lines (the
check's security part, run on the two logs alone, names none of them). Its first Bring-up run
failed on the test's side twice: the governor's down run needed four windows (GOV_HYST's reset
value), which the test now sets to one, and the SEC_VIOL timing under "Not covered".

Faults planted in a scratch copy of the RTL, one at a time, each caught by ``sec_src_dvfs``:

- ENERGY dropped from the DVFS domains' resource class of the interrupt sources (the package's
  ``arp_irq_res``; ENERGY then counts as secure only): Bring-up fails with 12 errors (ENERGY of
  the non-secure DVFS domain 0 read in the secure bank and absent from the non-secure one, on
  ``irq_s_o`` instead of ``irq_ns_o``), Phone with 8 (ENERGY of the non-secure DVFS domain 1
  absent from the non-secure bank, ``irq_ns_o`` low).
- THERM_HOT's pending bit set by the thermal range's failed event in place of its hot event (the
  global register file's source table): Bring-up fails with 18 errors (THERM_HOT not pending after
  the hot enter, then pending after the sensor failure). Not run on Phone.

Also run on this branch: ``sec_irq``, ``sec_attr`` and ``sec_pop`` on Bring-up (pass). Not run:
the coverage check over a full test run, and the other security tests.

``sec_src_sys``, added after these runs, each case written from the register section's interrupt
rules and the system power-state controller, wake-up timer and debug request sections (no RTL
change). Run on this branch three times, the last on the final version: ``top_sec_src_sys_bringup``
passed each time (2,557 aon_clk cycles, 1 to 2 s) and ``top_sec_src_sys_phone`` too (2,877 cycles,
19 to 27 s); in each, SYS was read pending in the secure bank 4 times, WKUP 9 times in the secure
and 11 in the non-secure bank, DBG 8 and 10 times, and each moved pending bit followed its attribute
through 16 changes with no wrong cycle. ``dv/cov_check.py``, run on this branch's logs of these two
tests only, showed the five new points reached (the other points' holes there are those of the tests
not run). ``make lint`` and ``make elab``: clean (the test's last two changes were format-checked
again). Faults planted one at a time in a scratch copy of the register block's interrupt sources and
attributes (never in the product), each run with ``top_sec_src_sys_bringup``:

- every WKUP pending bit in the bank and line of the other attribute than its comparator's: the
  test fails (55 errors: comparator 0's bit in the non-secure bank and on ``irq_ns_o``, and
  removed by a non-secure clear);
- DBG ignoring the domain's attribute (every DBG pending bit secure): the test fails (35 errors:
  the non-secure domain's bit missing from the non-secure bank and line and removed by the
  secure clear, so no line high in any cycle of the attribute writes);
- the lines loaded from the attributes in effect instead of their next values (so a line follows
  an attribute change one cycle late): the test fails (16 of 98 watched cycles with the wrong
  line for each moved bit, one per change; the interrupt block's own line assertions fire too),
  which only the cycle-by-cycle watch sees: every read matches;
- the SYS event not setting its pending bit: the test fails (12 errors, from the first read after
  the move).

The faults were run on the test's first version, whose line watch allowed one written attribute
change unseen (it now requires every one) and whose summary line did not give the count of
wrong cycles; the checks that caught them are unchanged.

Not run: the full test command and the coverage check over a full run.

With the register block's read hold, ``sec_random`` seed 1 on Bring-up failed on a non-secure
CLK_STATUS read of clock 2, 0 where the model had 0x3 (gate open, QREQn high): PD2, ON, had an ON to
FULL_RET transition open at the pins from cycle 1,529 (a non-secure PD_REQ of the round), and the
read, issued at cycle 1,553 right behind a RST_CFG write and held five cycles after it (register
section, "Access classes"), sampled after the transition's clock stop (QREQn of clock 2 low from
cycle 1,554). The reference model predicted the gate and QREQn from the domain's settled mode; it
now compares those two bits only while the domain has no open transition and no queued request, as
for RST_CFG [16] (the source, the ratio and the rule on [2] are compared as before). Run with the
change on Bring-up: ``sec_random`` seeds 1 and 2 pass (7,714 and 7,758 cycles), and so do
``sec_map``, ``sec_viol``, ``sec_lock``, ``sec_posted``, ``sec_attr``, ``sec_irq``, ``sec_pop``,
``sec_src_dvfs`` and ``sec_src_sys``. On Phone: ``top_sec_random_phone_s1`` passed (10,947 cycles,
267 transitions checked), although listed in ``dv/known_failures.txt`` for the model's gap on
PD_STATUS busy, which this change does not touch (not run on Phone before the change; whether the
read hold's timing took the failing read off a transition's start was not looked into); it stays
listed until the gap is analysed. ``top_sec_random_phone_s2`` passed too.
