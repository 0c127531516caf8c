// Reference model, dependency raise: bounds on whether the dependency matrix raised a domain in a
// window of cycles. A raise is certain while a child has been ON since before the window (and the
// edge held all the time); possible while a child may have needed ON (ON or in a transition at the
// pins, recently out of one that used ON, or with a request, software target or dynamic-mode own
// target that uses ON, or itself possibly raised) through an edge that may have been in force.
// A debug hold (arp_ref_dbg) counts as a raise of its own domain and as a need for ON.
class arp_ref_dep_raise;

  arp_ref_model m;

  function new(arp_ref_model m);
    this.m = m;
  endfunction

  // Domains that may have needed ON at some time since t0: their own state, or a raise of
  // their own by a child that may have.
  function void need_on_maybe(longint t0, output bit need[NUM_PD]);
    bit         changed;
    logic [3:0] outs;
    bit         on_p;
    bit         off_p;
    for (int c = 0; c < NUM_PD; c++) begin
      need[c] = (m.mon.rec[c] != null || m.mon.settled[c] == 3);
      // A debug hold is a need for ON of its own
      if (m.dbg.hold_maybe(c, t0)) need[c] = 1'b1;
      // need_on lasts until the design completes a transition that used ON
      if (m.doms.on_use_t[c] >= 0 && m.doms.on_use_t[c] + m.timing.lag(c) >= t0) need[c] = 1'b1;
      // Dynamic mode: an own target the domain may have had since t0
      m.dyn.window(c, t0, m.now, outs, on_p, off_p);
      if (!on_p) outs = 4'b0000;
      foreach (m.doms.hyp[c][j]) begin
        arp_dom_hyp h;
        h = m.doms.hyp[c][j];
        if (h.mode < 0) continue;
        if (arp_ref_dom_states::uses_on(h.mode, h.sw_tgt)) need[c] = 1'b1;
        foreach (h.q[i]) if (arp_ref_dom_states::uses_on(h.mode, h.q[i])) need[c] = 1'b1;
        for (int v = 0; v < 4; v++) begin
          if (outs[v] && arp_ref_dom_states::uses_on(h.mode, v)) need[c] = 1'b1;
        end
      end
    end
    do begin
      changed = 1'b0;
      for (int c = 0; c < NUM_PD; c++) begin
        if (need[c]) continue;
        for (int g = 0; g < NUM_PD; g++) begin
          if (need[g] && m.deps.edge_maybe(g, c, t0)) begin
            need[c] = 1'b1;
            changed = 1'b1;
            break;
          end
        end
      end
    end while (changed);
  endfunction

  // Domain d may have been raised at some time since t0, given need_on_maybe().
  function bit raise_maybe(int unsigned d, longint t0, const ref bit need[NUM_PD]);
    // The debug hold raises the domain itself (above the dependency raise, with the same target)
    if (m.dbg.hold_maybe(d, t0)) return 1'b1;
    for (int c = 0; c < NUM_PD; c++) if (need[c] && m.deps.edge_maybe(c, d, t0)) return 1'b1;
    return 1'b0;
  endfunction

  function bit raise_sure(int unsigned d, longint t0);
    if (m.dbg.hold_sure(d, t0)) return 1'b1;
    for (int c = 0; c < NUM_PD; c++) begin
      if (m.deps.edge_sure(
              c, d, t0
          ) && m.doms.on_since[c] + 2 <= t0 &&
              (m.mon.settled[c] == 3 || (m.mon.rec[c] != null && m.mon.rec[c].from_mode == 3)))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A child of d is ON at the pins (d is held ON).
  function bit raised_at_pins(int unsigned d);
    for (int c = 0; c < NUM_PD; c++) if (m.deps.parents[c][d] && m.mon.settled[c] == 3) return 1'b1;
    return 1'b0;
  endfunction

  // The raise of d (PD_STATUS [13]: some child's need_on) as a read predicted now samples it: 1 or
  // 0 when certain, -1 when not known. A child settled ON needs ON; a child that is not may still
  // need ON (a target that uses ON before its transition opens, such as a member waiting for its
  // cluster domain; a transition that uses ON, unless it has ended in a FAULT the pins do not
  // show), so the bit is then known only when no child may need ON.
  function int raise_read(int unsigned d);
    bit need[NUM_PD];
    if (raised_at_pins(d)) return 1;
    need_on_maybe(m.now - 2, need);
    return raise_maybe(d, m.now - 2, need) ? -1 : 0;
  endfunction

  // Domain d may end up held ON by a child: a request below ON in its queue may then wait for
  // good, and a further request to its full queue would stall the register port until a later
  // write (which can never come) lets it through.
  function bit may_be_held_on(int unsigned d);
    bit need[NUM_PD];
    // A child may end ON even with a lower request queued: a deny keeps it ON (or brings a pair
    // through ON back to ON), so every child that may need ON now or later counts
    need_on_maybe(m.now, need);
    if (m.dbg.hold_maybe(d, m.now)) return 1'b1;
    for (int c = 0; c < NUM_PD; c++) if (m.deps.parents[c][d] && need[c]) return 1'b1;
    return 1'b0;
  endfunction
endclass
