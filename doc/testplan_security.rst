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

Every test is listed in ``dv/top/tests.txt`` as ``top_<test>_phone`` and ``top_<test>_bringup``.
A test fails at once if the security range answers PSLVERR (the split is not integrated).

==========  ========================================================================================
Test        What it covers
==========  ========================================================================================
sec_map     Every register of the map, and the first unmapped word of each block, read from both
            worlds at reset (every resource secure), with every other domain ON and requests
            completing; then, with all resources secure, three random attribute settings and all
            resources non-secure: every register written from the non-secure world (values that
            would act if a secure register took them: the SYS_RST and TH_TRIG keys, a mode change,
            a dependency row) and read back from both worlds, with ERR_EN clear and set, then
            written from the secure world; the violation record and both lines after each pass.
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
            locked events), DVFS (a completed operating-point change), and the secure-only
            DEP_ERR, INRUSH_CFG and SEC_VIOL (never in the non-secure bank).
sec_random  Twelve rounds (``+ROUNDS``) of random attributes, ERR_EN, policy requests from random
            worlds and random reads and writes of the map from random worlds, with device denies
            and latencies, each followed by the settled state, status, both banks, both lines and
            the violation record. Then the safety rules across the split: a non-secure child's ON
            request raises its secure parent; a wake input routed by a secure domain's
            PD_WAKE_MASK wakes it in dynamic mode while the non-secure world cannot change the
            routing; the emergency (TH_TRIG from the secure world, after a non-secure TH_TRIG that
            is a violation with no effect) turns off the non-secure domains of TH_EMG_MASK, a
            secure domain outside it stays ON, thermtrip_o rises.
==========  ========================================================================================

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
pending where the model predicts it. The thermal sources are secure only; the thermal tests of
:doc:`testplan_pll_dvfs_thermal` read them in the secure bank.

Not covered
-----------

- The response time of a violating read or checked write (the same number of aon_clk cycles as a
  read of the same address) is not measured.
- An attribute change's effect on a line is checked cycle by cycle only in ``sec_attr`` (one
  pending bit); elsewhere the lines are compared after the commands issued have executed.
- The sources kept by the interrupt model (WAKE, PLL, DVFS, DEVCH_TO, FCLR_DONE, FCLR_FAIL,
  INRUSH_CFG) are predicted only where a test makes them fire for a known instance; in the random
  test they do not fire.

Status
------

What was run: the fourteen tests above (``top_sec_random`` with seeds 1 and 2) were built with the
security split's RTL before it reached the main line (Bring-up and Phone top-level builds, the
environment of this section) together with ``top_reset``, ``top_apb`` (both configurations),
``top_random`` seed 1, ``top_devto`` and ``top_dyn_wake`` (Bring-up), which passed. Of the
security tests, ``sec_lock`` and ``sec_attr`` passed in both configurations; ``sec_map``,
``sec_viol``, ``sec_posted`` and ``sec_irq`` failed, and ``sec_random`` had not finished. The
failures seen, each against the register section: the secure IRQ_EN stores bits 16 and 17 of
ranges that are not served; the non-secure IRQ_EN has no CLUSTER bit (bit 18), and the registers
of a cluster whose cluster domain is non-secure answer a non-secure read as a violation, while
the section gives a cluster's registers and its interrupt instance the attribute of its cluster
domain; SEC_VIOL_COUNT counts more violations than the section defines in bursts that contain
non-secure IRQ_EN writes (which are no violation); in ``sec_irq`` a scoreboard check (a clock
gated with its Q-Channel in RUN) fails during the DVFS step, not analysed. Every security test is
listed in ``dv/known_failures.txt`` with its reason; on a design without the split each fails at
its first check (the security range answers PSLVERR).

The cover points of the section are collected by every top-level test but are not yet checked by
``dv/cov_check.py``: with the security tests failing they are holes, and the check is added once
the tests pass.

Run on the main line with the split's RTL (the test command by ``.ci/run`` on a fresh clone,
both configurations, default seeds): ``sec_lock`` and ``sec_attr`` passed and are no longer
listed as known failures; ``sec_map``, ``sec_viol``, ``sec_posted``, ``sec_irq`` and
``sec_random`` (seeds 1 and 2) failed and stay listed, each with the reason its log gave on the
earlier run (the cluster's attribute, the violation count, the AVS and governor register
mismatches and the ``sec_irq`` scoreboard failure); the IRQ_EN bits 16 and 17 of unserved
ranges no longer apply, since the AVS and governor ranges are served. The failures of this run
were not analysed further.
