// Reference model, expected settled state: whether a state of a domain is settled with the pins
// idle (every request arrived and served, or held ON by a child that is ON at the pins and
// waiting for a lower mode; the completion lag of the last transition over; the pins at the mode
// the state expects), and the expected final mode of every domain for the tests.
class arp_ref_settle;

  arp_ref_model m;

  function new(arp_ref_model m);
    this.m = m;
  endfunction

  // State h of domain d is settled with the pins idle: every request arrived and served (or,
  // held ON by a child, waiting for a lower mode), and the pins show the mode it expects.
  function bit hyp_settled(int unsigned d, arp_dom_hyp h);
    int f;
    bit rz;
    if (h.fault) return 1'b1;
    foreach (h.qn[i]) if (m.cmds.cmd_hi[h.qn[i]] > m.now) return 1'b0;
    // The design completes a transition after its last step's delay, which follows the close of
    // its record at the pins
    if (m.now < m.doms.last_close_t[d] + m.timing.lag(d)) return 1'b0;
    rz = m.dep_raise.raised_at_pins(d);
    f  = arp_ref_dom_states::final_own(h);
    // A debug hold keeps the domain ON, as a raise does; not settled while the hold may change
    if (m.dbg.hold_now(d) && !m.doms.emg[d]) rz = 1'b1;
    if (m.now - m.dbg.hold_rise_t[d] < 4 || m.now - m.dbg.hold_fall_t[d] < 4) return 1'b0;
    // Dynamic mode: the own target once nothing but a change at the pins can move it
    if (m.dyn.settled_target(d) != -2) begin
      f = m.dyn.settled_target(d);
      if (f < 0) return 1'b0;
    end
    // A cluster hold lowers the own target to the idle mode; not settled while it may change
    begin
      int hn;
      hn = m.clu.hold_now(d);
      if (hn == -2) return 1'b0;
      if (hn >= 0 && f > hn) f = hn;
    end
    // A system target replaces the own target and the hold (below the raise); not settled while
    // it may change
    begin
      int sn;
      sn = m.sys.tgt_now(d);
      if (sn == -2) return 1'b0;
      if (sn >= 0) f = sn;
    end
    if (m.doms.emg[d]) f = 0;
    if (m.mon.rec[d] != null) return 1'b0;
    // Frozen after the thermal trip: the domain stays in the mode it is in
    if (m.doms.frozen) return h.q.size() == 0 && h.mode == m.mon.settled[d];
    if (h.q.size() == 0) return m.mon.settled[d] == (rz ? 3 : f) && h.mode == m.mon.settled[d];
    return rz && h.mode == 3 && m.mon.settled[d] == 3 && h.q[0] != 3;
  endfunction

  // Expected settled mode of every domain (the first state's own target, raised by the children
  // that end ON), for tests that want to know where the domains go.
  function void final_modes(output int fm[NUM_PD]);
    bit changed;
    for (int d = 0; d < NUM_PD; d++) begin
      fm[d] = arp_ref_dom_states::final_own(m.doms.hyp[d][0]);
      if (m.dyn.settled_target(d) != -2) fm[d] = m.dyn.settled_target(d);
      if (m.clu.hold_now(d) >= 0 && fm[d] > m.clu.hold_now(d)) fm[d] = m.clu.hold_now(d);
      if (m.sys.tgt_now(d) >= 0) fm[d] = m.sys.tgt_now(d);
      if (m.dbg.hold_now(d) && !m.doms.emg[d]) fm[d] = 3;
    end
    do begin
      changed = 1'b0;
      for (int c = 0; c < NUM_PD; c++) begin
        if (fm[c] != 3) continue;
        for (int p = 0; p < NUM_PD; p++) begin
          if (m.deps.parents[c][p] && fm[p] != 3 && fm[p] >= 0) begin
            fm[p]   = 3;
            changed = 1'b1;
          end
        end
      end
    end while (changed);
  endfunction

  // Every domain has a state that is settled at the pins.
  function bit queues_empty();
    for (int d = 0; d < NUM_PD; d++) begin
      bit ok;
      ok = 1'b0;
      foreach (m.doms.hyp[d][j]) if (hyp_settled(d, m.doms.hyp[d][j])) ok = 1'b1;
      if (!ok) return 1'b0;
    end
    return 1'b1;
  endfunction
endclass
