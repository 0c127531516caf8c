// Cycle checker of the inrush arbiter against inr_model.
// Timing model (cycle n is the sample at the rising edge that ends it): a request seen in cycle
// n may be granted by gnt_o in cycle n+1 (registered pulse); the weight is the one driven in
// cycle n; the weight counts in in_use_o from the grant cycle up to and including the cycle of
// its rel pulse; the decision in cycle n already excludes the weights released in cycle n.
// Checks every cycle: the grant vector is the one the model gives (prefix of the ordered
// candidates within the slack, the fallback's single grant, ageing of first requests, latency-
// critical class first, round robin, no bubble); grants only to waiting requests, at most one
// per domain, their weights together within the slack except a lone grant with nothing kept;
// in_use_o equals the model; in_use <= budget except for a lone over-budget grant or after the
// budget was lowered; cfg_err_o pulses exactly in the grant cycle of a weight above the budget;
// every request is granted within the starvation bound.
class inr_checker;
  virtual inr_if vif;
  inr_model m;
  int unsigned num_pd;
  // starvation bound: the largest ageing threshold seen so far plus starve_extra (set by the
  // test: every other domain's aged request first, each once the holders have released)
  int unsigned starve_bound = 1000;
  int unsigned starve_extra = 1000;
  int unsigned max_age = 0;

  // statistics
  int unsigned n_grants = 0;
  int unsigned n_aged_grants = 0;
  int unsigned n_second_grants = 0;  // grants to a domain already holding one
  int unsigned n_crit_over_normal = 0;  // grants to a critical request while a normal one fit
  int unsigned n_ob_grants = 0;
  int unsigned n_held_wchg = 0;  // weight register changes while the weight was held
  int unsigned n_b2b = 0;  // grants in consecutive cycles
  int unsigned n_rel_same = 0;  // grants that used a weight released in the same cycle
  int unsigned n_multi = 0;  // cycles with two grants or more
  int unsigned max_per_cycle = 0;  // most grants in one cycle
  int unsigned n_cut = 0;  // cycles with two grants or more and a waiting request left over
  int unsigned n_fallback = 0;  // grants by the fallback (the first of the order did not fit)
  int unsigned n_fb_skip = 0;  // fallback grants to a candidate after the first of the order
  int unsigned n_aged_multi = 0;  // cycles with two aged grants or more
  int unsigned n_cls_both = 0;  // cycles with grants of both classes
  int unsigned n_crit_cut = 0;  // cycles granting a critical request and leaving a normal one
  int unsigned n_rel_multi = 0;  // cycles with two grants or more that fit only by a release
  int unsigned n_sec_with_first = 0;  // second-request grants in a cycle with a first's grant
  longint unsigned max_wait = 0;

  bit exp_valid = 0;
  bit [31:0] allowed[$];
  bit allowed_fb[$];
  bit [31:0] allowed_aged[$];
  bit [31:0] dec_elig;
  bit [31:0] dec_second;
  int unsigned dec_w[32];
  bit [31:0] dec_crit;
  int unsigned dec_budget;
  int unsigned dec_kept;  // weight kept after the decision cycle's releases
  int unsigned dec_in_use;  // in use before those releases
  bit dec_used_rel;
  bit budget_low = 0;
  int unsigned prev_budget = 0;
  longint req_start[32];
  bit [31:0] prev_req = '0;
  longint last_gnt_cycle = -10;
  int unsigned prev_w[32];

  bit trace;

  function new(virtual inr_if vif, inr_model m, int unsigned num_pd);
    trace       = $test$plusargs("trace");
    this.vif    = vif;
    this.m      = m;
    this.num_pd = num_pd;
  endfunction

  task run();
    forever begin
      @(vif.cb);
      inr_util::cycle++;
      step();
    end
  endtask

  function string set_str(bit [31:0] s);
    string r = "{";
    for (int unsigned d = 0; d < num_pd; d++) if (s[d]) r = {r, $sformatf(" %0d", d)};
    return {r, " }"};
  endfunction

  function void step();
    bit [31:0] gnt, rel, elig, second, fits, crit, reqv;
    int unsigned ng;
    int unsigned relw, avail, budget, age;
    int unsigned w                               [32];
    longint      cyc = longint'(inr_util::cycle);
    bit          ob_now;
    if (!vif.cb.rst_n) begin
      m.clear();
      exp_valid  = 0;
      budget_low = 0;
      prev_req   = '0;
      if (vif.cb.gnt != '0) inr_util::fail("gnt_o high in reset");
      if (vif.cb.cfg_err) inr_util::fail("cfg_err_o high in reset");
      return;
    end
    budget = vif.cb.budget;
    age    = vif.cb.age;
    if (age > max_age) max_age = age;
    starve_bound = max_age + starve_extra;
    gnt          = vif.cb.gnt;
    if (num_pd < 32) gnt &= (32'd1 << num_pd) - 1;
    ng     = $countones(gnt);
    ob_now = 1'b0;

    // the grants of the decision of the previous cycle
    if (ng != 0 && (!exp_valid || (gnt & ~dec_elig) != '0)) begin
      inr_util::fail($sformatf(
                     "grant to %s, not waiting in the decision cycle",
                     set_str(
                         exp_valid ? (gnt & ~dec_elig) : gnt
                     )
                     ));
    end
    if (exp_valid) begin
      bit                 ok = 0;
      bit                 fb = 0;
      bit          [31:0] ag = '0;
      int unsigned        sw = 0;
      foreach (allowed[i]) begin
        if (allowed[i] == gnt) begin
          ok = 1;
          fb = allowed_fb[i];
          ag = allowed_aged[i];
        end
      end
      // the weights granted together fit the slack, unless one grant with nothing kept
      for (int unsigned d = 0; d < num_pd; d++) if (gnt[d]) sw += dec_w[d];
      if (ng != 0 && int'(sw) > int'(dec_budget) - int'(dec_kept) && !(ng == 1 && dec_kept == 0))
        inr_util::fail($sformatf(
                       "grants %s of weight %0d above the slack %0d (budget %0d, kept %0d)",
                       set_str(
                           gnt
                       ),
                       sw,
                       int'(dec_budget) - int'(dec_kept),
                       dec_budget,
                       dec_kept
                       ));
      if (!ok) begin
        string a = "";
        foreach (allowed[i]) a = {a, " ", set_str(allowed[i])};
        inr_util::fail({
                       $sformatf("grants %s, the model gives%s; ", set_str(gnt), a),
                       $sformatf(
                           "requests %s second %s critical %s kept %0d budget %0d",
                           set_str(
                               dec_elig
                           ),
                           set_str(
                               dec_second
                           ),
                           set_str(
                               dec_crit
                           ),
                           dec_kept,
                           dec_budget
                       )
                       });
      end
      if (ng != 0 && (gnt & dec_elig) == gnt) begin
        bit [31:0] left;
        left = dec_elig & ~gnt;
        n_grants += ng;
        if (ng > 1) n_multi++;
        if (ng > max_per_cycle) max_per_cycle = ng;
        if (ng > 1 && left != '0) n_cut++;
        if (ng == 1 && fb) begin
          // the first of the order did not fit the slack: the fallback gave it (nothing kept, a
          // weight above the budget) or a later candidate that fits alone
          n_fallback++;
          for (int unsigned d = 0; d < num_pd; d++) begin
            if (gnt[d] && dec_w[d] <= dec_budget) n_fb_skip++;
          end
        end
        if ($countones(gnt & ag) > 1) n_aged_multi++;
        if ((gnt & dec_crit) != '0 && (gnt & ~dec_crit) != '0) n_cls_both++;
        if ((gnt & dec_crit) != '0 && (left & ~dec_crit) != '0) n_crit_cut++;
        if (ng > 1 && int'(sw) > int'(dec_budget) - int'(dec_in_use)) n_rel_multi++;
        if ((gnt & dec_second) != '0 && (gnt & ~dec_second) != '0) n_sec_with_first++;
        if (dec_used_rel) n_rel_same++;
        if (last_gnt_cycle == cyc - 1) n_b2b++;
        last_gnt_cycle = cyc;
        for (int unsigned d = 0; d < num_pd; d++) begin
          longint wt;
          if (!gnt[d]) continue;
          wt = cyc - 1 - req_start[d];
          if (ag[d]) n_aged_grants++;
          if (dec_second[d]) n_second_grants++;
          if (wt > longint'(max_wait)) max_wait = wt;
          if (wt > longint'(starve_bound))
            inr_util::fail(
                $sformatf("domain %0d waited %0d cycles (starvation bound %0d)", d, wt, starve_bound
                ));
          if (dec_w[d] > dec_budget) begin
            n_ob_grants++;
            ob_now = 1'b1;
          end
        end
        m.grant_all(gnt, dec_w, dec_crit);
      end
    end

    // configuration error pulse: exactly in the grant cycle of a weight above the budget
    if (vif.cb.cfg_err && !ob_now) inr_util::fail("cfg_err_o without an over-budget grant");
    if (!vif.cb.cfg_err && ob_now) inr_util::fail("over-budget grant without cfg_err_o");

    // in-use sum and the budget invariant
    if (budget < prev_budget && m.in_use > budget) budget_low = 1;
    if (m.in_use <= budget) budget_low = 0;
    prev_budget = budget;
    if (vif.cb.in_use != m.in_use)
      inr_util::fail($sformatf("in_use_o %0d, model %0d", vif.cb.in_use, m.in_use));
    if (vif.cb.in_use > budget && !budget_low) begin
      int unsigned nh = 0;
      bit          lone_ob = 0;
      for (int unsigned d = 0; d < num_pd; d++) begin
        nh += m.held[d];
        foreach (m.hw[d][k]) if (m.hw[d][k] > budget) lone_ob = 1;
      end
      if (!(lone_ob && nh == 1))
        inr_util::fail($sformatf("in_use_o %0d above budget %0d", vif.cb.in_use, budget));
    end

    // decision of this cycle
    rel  = '0;
    reqv = '0;
    crit = '0;
    relw = 0;
    for (int unsigned d = 0; d < num_pd; d++) begin
      rel[d]  = vif.cb.req[d].rel;
      reqv[d] = vif.cb.req[d].req;
      crit[d] = vif.cb.lat_crit[d];
      w[d]    = vif.cb.req[d].ram ? vif.cb.ram_weight[d] : vif.cb.lgc_weight[d];
      if (rel[d]) begin
        if (m.held[d] == 0)
          inr_util::fail($sformatf("bench error: rel of domain %0d without grant", d));
        relw += m.oldest_w(d);
      end
      if (m.held[d] != 0 && ({vif.cb.lgc_weight[d], vif.cb.ram_weight[d]} != prev_w[d]))
        n_held_wchg++;
      prev_w[d] = {vif.cb.lgc_weight[d], vif.cb.ram_weight[d]};
      if (reqv[d] && (!prev_req[d] || rel[d])) req_start[d] = cyc;
    end
    avail  = m.in_use - relw;
    elig   = '0;
    second = '0;
    fits   = '0;
    for (int unsigned d = 0; d < num_pd; d++) begin
      int unsigned ha;
      ha        = m.held[d] - (rel[d] ? 1 : 0);  // held after this cycle's release
      elig[d]   = reqv[d] && !gnt[d] && (ha < 2);
      second[d] = elig[d] && (ha == 1);
      if (reqv[d] && !gnt[d] && ha >= 2)
        inr_util::fail($sformatf("bench error: domain %0d asks for a third grant", d));
      fits[d]  = (w[d] <= budget) ? (avail + w[d] <= budget) : (avail == 0);
      dec_w[d] = w[d];
    end
    if (trace) begin
      string t = "";
      for (int unsigned d = 0; d < num_pd; d++)
      t = {
        t,
        $sformatf(
            " %0d:%0s%0s%0s%0s w%0d a%0d",
            d,
            reqv[d] ? "R" : "-",
            rel[d] ? "L" : "-",
            (m.held[d] == 2) ? "2" : ((m.held[d] == 1) ? "H" : "-"),
            fits[d] ? "F" : "-",
            w[d],
            m.waitc[d]
        )
      };
      $display("[cycle %0d] gnt %s in_use %0d/%0d budget %0d age %0d |%s", cyc, set_str(gnt),
               m.in_use, vif.cb.in_use, budget, age, t);
    end
    allowed.delete();
    allowed_fb.delete();
    allowed_aged.delete();
    for (int unsigned ia = 0; ia < 2; ia++) begin
      bit [31:0] x;
      bit        dup = 0;
      x = m.decide(elig, second, w, crit, budget, avail, age, ia);
      foreach (allowed[i]) if (allowed[i] == x) dup = 1;
      if (!dup) begin
        allowed.push_back(x);
        allowed_fb.push_back(m.fallback);
        allowed_aged.push_back(m.aged_set(elig, second, age, ia));
      end
    end
    if ((elig & fits & crit) != '0 && (elig & fits & ~crit) != '0) n_crit_over_normal++;
    dec_used_rel = (relw != 0) && ((elig & fits) != '0);
    dec_kept     = avail;
    dec_in_use   = m.in_use;
    dec_elig     = elig;
    dec_second   = second;
    dec_crit     = crit;
    dec_budget   = budget;
    exp_valid    = 1;

    // releases and waiting times
    for (int unsigned d = 0; d < num_pd; d++) begin
      if (rel[d]) m.release_w(d);
      if (elig[d]) m.waitc[d]++;
      else if (!reqv[d]) m.waitc[d] = 0;
    end
    prev_req = reqv;
  endfunction
endclass
