// Reference model, domain states: for every power domain the set of states (arp_dom_hyp) the
// specification allows after what has been observed, the requests written to it (command number
// and the cycle no state holds each any more), and the events that change every state at once:
// a request push, a FAULT, a refused or abandoned fault clear, the thermal manager's emergency
// OFF, the freeze at the thermal trip and a queue flush.
class arp_ref_dom_states;

  localparam longint INF = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int MAX_HYP = 64;

  arp_ref_model m;

  // Domains: every state the observations allow
  arp_dom_hyp hyp[NUM_PD][$];
  longint last_close_t[NUM_PD];  // last record close at the pins (a start comes after it)
  longint on_since[NUM_PD];  // open time of the record that took the domain ON; INF while not ON
  longint on_use_t[NUM_PD];  // close time of the last record that used ON
  int n_req[NUM_PD];  // requests written to the domain since reset
  int req_cmd[NUM_PD][$];  // command number of each request of the domain
  longint req_done_t[NUM_PD][$];  // cycle no state holds that request any more; INF before
  // Emergency OFF of the thermal manager (step 2 of its emergency sequence), per domain
  bit emg[NUM_PD];
  // Thermal trip: from the trip no transition starts and queue writes are dropped (frozen), from
  // monitor cycle trip_t on
  bit frozen;
  longint trip_t;

  function new(arp_ref_model m);
    this.m = m;
  endfunction

  function void reset();
    arp_dom_hyp h;
    for (int d = 0; d < NUM_PD; d++) begin
      hyp[d].delete();
      h = new();
      hyp[d].push_back(h);
      last_close_t[d] = m.now;
      on_since[d]     = INF;
      on_use_t[d]     = -1;
      n_req[d]        = 0;
      req_cmd[d].delete();
      req_done_t[d].delete();
      emg[d] = 1'b0;
    end
    frozen = 1'b0;
    trip_t = -1;
  endfunction

  static function bit via_on(int from_m, int to_m);
    return (from_m == 0 && to_m == 1) || (from_m == 0 && to_m == 2) || (from_m == 1 && to_m == 2);
  endfunction

  static function bit uses_on(int from_m, int to_m);
    return from_m == 3 || to_m == 3 || via_on(from_m, to_m);
  endfunction

  // ---- Requests -----------------------------------------------------------------------------
  function void push(int unsigned d, int md);
    int n;
    n = m.cmds.new_cmd(d);
    // Frozen after the thermal trip: the push is accepted and dropped (the queue never fills)
    if (frozen) return;
    // Under the system target: the queue is held empty, the push accepted and dropped
    if (m.sys.push_dropped(d)) return;
    // Dynamic mode (the last PD_CTRL write, which the design receives first): the same
    if (m.dyn.dyn_written(d)) return;
    m.cmds.cmd_dep[n] = (n_req[d] >= QDEPTH) ? n_req[d] - QDEPTH : -1;
    req_cmd[d].push_back(n);
    req_done_t[d].push_back(INF);
    n_req[d]++;
    foreach (hyp[d][j]) begin
      hyp[d][j].q.push_back(md);
      hyp[d][j].qn.push_back(n);
    end
  endfunction

  // Request index (per domain) of command number n.
  function int req_index(int unsigned d, int n);
    foreach (req_cmd[d][i]) if (req_cmd[d][i] == n) return i;
    return -1;
  endfunction

  // Earliest request still held by some state; every earlier one has left the queue.
  function void update_done(int unsigned d);
    int oldest;
    oldest = n_req[d];
    foreach (hyp[d][j]) begin
      if (hyp[d][j].qn.size() > 0) begin
        int r;
        r = req_index(d, hyp[d][j].qn[0]);
        if (r >= 0 && r < oldest) oldest = r;
      end
    end
    for (int r = 0; r < oldest; r++) begin
      if (req_done_t[d][r] == INF) begin
        req_done_t[d][r] = m.now;
        m.cmds.arr_dirty = 1'b1;
      end
    end
  endfunction

  // Number of leading requests of h that have certainly (hi <= t) or possibly (lo <= t) arrived.
  function int n_arrived_sure(arp_dom_hyp h, longint t);
    int k;
    k = 0;
    while (k < h.qn.size() && m.cmds.cmd_hi[h.qn[k]] <= t) k++;
    return k;
  endfunction

  function int n_arrived_maybe(arp_dom_hyp h, longint t);
    int k;
    k = 0;
    while (k < h.qn.size() && m.cmds.cmd_lo(h.qn[k]) <= t) k++;
    return k;
  endfunction

  // ---- State sets ---------------------------------------------------------------------------
  function void add_state(ref arp_dom_hyp out[$], input arp_dom_hyp s);
    foreach (out[i]) if (out[i].same(s)) return;
    if (out.size() >= MAX_HYP) begin
      // The model can no longer follow every allowed state: a check that cannot run fails
      m.n_hyp_drop++;
      m.n_errors++;
      if (m.n_hyp_drop == 1) $error("MODEL: more than %0d allowed states of one domain", MAX_HYP);
      return;
    end
    out.push_back(s);
    if (out.size() > m.max_hyp) m.max_hyp = out.size();
  endfunction

  function void dedupe(int unsigned d);
    arp_dom_hyp o[$];
    foreach (hyp[d][j]) add_state(o, hyp[d][j]);
    hyp[d] = o;
  endfunction

  function string hyp_text(int unsigned d);
    string s;
    s = "";
    foreach (hyp[d][j]) s = {s, $sformatf("[%s] ", hyp[d][j].sprint())};
    return s;
  endfunction

  // ---- Faults -------------------------------------------------------------------------------
  // A request of domain d ended in FAULT (seen by the test): the domain waits for a clear.
  function void enter_fault(int unsigned d, int step, int code);
    foreach (hyp[d][j]) begin
      arp_dom_hyp h;
      h = hyp[d][j];
      while (h.q.size() > 0 && h.q[0] == h.mode) begin
        h.sw_tgt = h.mode;
        h.complete(arp_dom_hyp::R_DONE);
      end
      // Every transition reports its result: one that served no request pops nothing
      if (h.q.size() == 0) h.result_event(arp_dom_hyp::R_FAULT);
      else h.complete(arp_dom_hyp::R_FAULT);
      h.fault      = 1'b1;
      h.fault_step = step;
      h.fault_code = code;
      h.sw_tgt     = 0;
      h.mode       = -1;
    end
    dedupe(d);
    update_done(d);
  endfunction

  // A software fault clear of domain d was refused because a device denied the entry that comes
  // first (a FAULT after the device exit): the domain stays in FAULT, the clear reports DENIED
  // with the deny event.
  function void fault_clear_refused(int unsigned d);
    foreach (hyp[d][j]) hyp[d][j].result_event(arp_dom_hyp::R_DENIED);
    dedupe(d);
  endfunction

  // A software fault clear of domain d was abandoned because its clocks did not report STOP
  // within the acknowledge timeout: still in FAULT, the report becomes step / code.
  function void fault_report(int unsigned d, int step, int code);
    foreach (hyp[d][j]) begin
      hyp[d][j].fault_step = step;
      hyp[d][j].fault_code = code;
    end
    dedupe(d);
  endfunction

  // ---- Emergency, freeze, flush -------------------------------------------------------------
  // The thermal manager's emergency sequence reached its OFF step with this mask (TH_EMG_MASK
  // sampled at the step's start): each masked domain's queue is emptied and later requests are
  // dropped; it goes OFF above its queue, dynamic mode and any raise, a denied attempt completing
  // DENIED and being retried (policy unit, emergency OFF). Called by the test that models the
  // thermal manager.
  function void emergency_off(logic [31:0] mask);
    for (int d = 0; d < NUM_PD; d++) begin
      if (!mask[d]) continue;
      emg[d] = 1'b1;
      foreach (hyp[d][j]) begin
        hyp[d][j].q.delete();
        hyp[d][j].qn.delete();
      end
      dedupe(d);
      update_done(d);
    end
  endfunction

  // The thermal trip froze the policy units (thermal manager, emergency sequence, after the trip;
  // policy unit, emergency OFF): called by the scoreboard two cycles after it first sees
  // thermtrip_o high, when no transition can begin any more. The queues of the domains idle at the
  // pins are flushed; a domain with a transition in progress is flushed when its record closes.
  // From now on pushes are dropped, a record opened after the cycle after the trip is an error and
  // every domain is expected to stay in the mode it settles in.
  function void freeze(longint t);
    if (frozen) return;
    frozen = 1'b1;
    trip_t = t;
    for (int d = 0; d < NUM_PD; d++) if (m.mon.rec[d] == null) freeze_domain(d);
  endfunction

  function void freeze_domain(int unsigned d);
    foreach (hyp[d][j]) begin
      hyp[d][j].q.delete();
      hyp[d][j].qn.delete();
      if (!hyp[d][j].fault && hyp[d][j].mode >= 0) hyp[d][j].sw_tgt = hyp[d][j].mode;
    end
    dedupe(d);
    update_done(d);
  endfunction

  // Drops every queued request of domain d (the design discards a dynamic-mode domain's pushes).
  function void flush_queue(int unsigned d);
    foreach (hyp[d][j]) begin
      hyp[d][j].q.delete();
      hyp[d][j].qn.delete();
    end
    dedupe(d);
    update_done(d);
  endfunction


  // ---- Queries ------------------------------------------------------------------------------
  // Own final target of a state: its last queued request, else its software target.
  static function int final_own(arp_dom_hyp h);
    if (h.fault) return -1;
    return (h.q.size() > 0) ? h.q[$] : h.sw_tgt;
  endfunction

  // Last requested mode of domain d in its first state (its own final target).
  function int last_target(int unsigned d);
    return final_own(hyp[d][0]);
  endfunction

  // Requests queued in the first state of domain d (for tests that pace their writes).
  function int queued(int unsigned d);
    int n;
    n = 0;
    foreach (hyp[d][j]) if (hyp[d][j].q.size() > n) n = hyp[d][j].q.size();
    return n;
  endfunction
endclass
