Debug power requests (arp_dbg)
==============================

This section specifies the debug power requests of the release after the next: per power domain,
a request from the debugger's power controller that keeps the domain powered and an acknowledge
that tells it the domain is usable. Everything runs in aon_clk and is reset by the block's
power-on reset only. Types are in ``arp_pkg``, addresses in ``arp_reg_pkg``. One module,
``arp_dbg`` (the synchronizers, the acknowledges, status and events, and the range's register
file), and an input of each policy unit, ``dbg_hold_i``.

Ports
-----

``dbg_pwrup_req_i[d]`` (input, asynchronous) and ``dbg_pwrup_ack_o[d]`` (output, an aon_clk
flop), one pair per power domain. Four-phase: the request rises, the acknowledge rises once the
domain is ON; the request stays high while the debugger needs the domain and falls when it no
longer does; the acknowledge falls after the request has fallen. The acknowledge also falls while
the request is high when the thermal emergency takes the domain (the emergency wins); it does not
rise again until the request has fallen and risen again. Tie an unused request low.

Behaviour
---------

Per domain d, with ``req_s[d]`` the request after the two-flop synchronizer (``arp_sync2``):

- Hold: ``dbg_hold_i`` of the domain's policy unit is ``req_s[d]``. While it is high the domain's
  effective target is ON, below the emergency OFF and above everything else (the dependency raise,
  the system target, the cluster hold, the queue and dynamic mode: see "System target of a policy
  unit" in :doc:`units_sys_state` for the whole order). So software requests, dynamic-mode
  decisions, a cluster going idle and a system sleep row do not remove the domain's power while the
  request is high; the domain's need for ON raises its parents through the dependency matrix, as
  any ON target does. The clock controller's idle auto-gating is not affected: the domain's clocks
  may still be gated while idle, and are opened by the usual Q-Channel exit on activity.
- Acknowledge: rises in the cycle after ``req_s[d]`` is high and the domain's status shows ON,
  settled (no transition in progress, no FAULT), which the policy unit reports only once the
  domain's clocks run (the sequencer's hardware mode reads ON) and its devices have exited; falls
  in the cycle after ``req_s[d]`` is low, or after the emergency requests the domain OFF. After an
  emergency fall it rises again only for a new request (``req_s[d]`` low, then high).
- Event: a sticky bit per domain (DBG_EVT bit d) set in the cycle after the request's
  synchronized rise or the acknowledge's fall by the emergency; a pulse of interrupt source 22
  (DBG), instance d, following PD d's attribute.

A domain in FAULT keeps its FAULT: the hold does not clear it, and the acknowledge stays low until
software has cleared the fault and the domain has come up. A fault clear under the hold is served
as any clear (the devices quiesced, then OFF: the policy unit's rule); the hold then brings the
domain up from OFF like any ON target. While in FAULT under the hold the domain's effective target
is ON, so its parents stay raised through the dependency matrix, as for any ON target.

An acknowledged domain does not enter FAULT: the hold keeps its effective target at ON, so it
starts no transition of its own or of a system move, cluster hold or dynamic decision; the only
transition that can take it down is the emergency's, which lowers the acknowledge first. A held
domain's pending entry (a cluster hold's or dynamic mode's abortable entry) sees its effective
target ON and is aborted as for any member wanting up (the policy unit's abort rule: the debug
hold is one of the causes of an ON target). A request held across a system sleep entry keeps the
entry in progress for as long as it is high (the system state section: the domain is not
reached); no time-out applies, and software that must bound the entry withdraws the sleep request.

Timing: from the request's edge, two to three cycles in the synchronizer, then the policy unit
starts its transition as for any target change (a domain in OFF starts its sequence in the cycle
after ``dbg_hold_i`` rises). The acknowledge follows the settled ON by one cycle.

Registers (range 11, 0x4C00)
----------------------------

Split, field d belonging to PD d (a non-secure access sees and changes only the fields of
non-secure domains; :doc:`registers`, "Security split"). Any other offset is UNMAPPED.

=======  ===========  =====  =====  ======================================================
Offset   Name         Class  Reset  Fields
=======  ===========  =====  =====  ======================================================
0x000    DBG_REQ      RO     0      bit d: synchronized request of domain d
0x004    DBG_ACK      RO     0      bit d: acknowledge of domain d
0x008    DBG_EVT      W1C    0      bit d: the request of domain d rose, or its
                                    acknowledge fell to the emergency
=======  ===========  =====  =====  ======================================================

Bits past NUM_PD read zero.

Verification
------------

The unit has no bench of its own: its tests are top-level tests through the real policy units,
sequencers and register block, with a reference model of the hold, the acknowledge and the
events, in the wake-up timer and debug test plan (:doc:`testplan_wkup_dbg`), with what is not
covered yet.
