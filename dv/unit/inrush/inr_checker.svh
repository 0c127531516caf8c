// Cycle checker of the inrush arbiter against inr_model.
// Timing model (cycle n is the sample at the rising edge that ends it): a request seen in cycle
// n may be granted by gnt_o in cycle n+1 (registered pulse); the weight is the one driven in
// cycle n; the weight counts in in_use_o from the grant cycle up to and including the cycle of
// its rel pulse; the decision in cycle n already excludes the weights released in cycle n.
// Checks every cycle: at most one grant; the grant (or its absence) is one the model allows
// (fit, latency-critical class first, round robin, ageing of first requests, second requests
// only when no first request waits, no bubble); in_use_o equals the
// model; in_use <= budget except for a lone over-budget grant or after the budget was lowered;
// cfg_err_o pulses exactly with an over-budget grant; every request is granted within the
// starvation bound.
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
  longint unsigned max_wait = 0;

  bit exp_valid = 0;
  int allowed[$];
  bit [31:0] dec_elig;
  bit [31:0] dec_second;
  int unsigned dec_w[32];
  bit [31:0] dec_crit;
  int unsigned dec_budget;
  bit [31:0] dec_aged_all;  // aged under both interpretations
  bit dec_used_rel;
  longint ob_cycle = -10;
  bit ob_err_seen = 1;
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
    int g;
    int unsigned relw, avail, budget, age;
    int unsigned w                               [32];
    longint      cyc = longint'(inr_util::cycle);
    if (!vif.cb.rst_n) begin
      m.clear();
      exp_valid   = 0;
      ob_err_seen = 1;
      budget_low  = 0;
      prev_req    = '0;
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

    // one grant per cycle, and the grant the model allows
    if ($countones(gnt) > 1) inr_util::fail($sformatf("more than one grant: %s", set_str(gnt)));
    g = -1;
    for (int unsigned d = 0; d < num_pd; d++) if (gnt[d]) g = d;
    if (exp_valid) begin
      bit ok = 0;
      foreach (allowed[i]) if (allowed[i] == g) ok = 1;
      if (!ok) begin
        string a = "";
        foreach (allowed[i]) a = {a, $sformatf(" %0d", allowed[i])};
        inr_util::fail({
                       $sformatf("grant %0d (-1: none), allowed {%s } (-1: none); ", g, a),
                       $sformatf(
                           "requests %s critical %s in_use %0d budget %0d",
                           set_str(
                               dec_elig
                           ),
                           set_str(
                               dec_crit
                           ),
                           m.in_use,
                           dec_budget
                       )
                       });
      end
    end
    if (g >= 0) begin
      longint wt = cyc - 1 - req_start[g];
      if (!exp_valid || !dec_elig[g]) begin
        inr_util::fail($sformatf("grant to domain %0d that did not request", g));
      end else begin
        n_grants++;
        if (dec_aged_all[g]) n_aged_grants++;
        if (dec_second[g]) n_second_grants++;
        if (dec_used_rel) n_rel_same++;
        if (last_gnt_cycle == cyc - 1) n_b2b++;
        last_gnt_cycle = cyc;
        if (wt > longint'(max_wait)) max_wait = wt;
        if (wt > longint'(starve_bound))
          inr_util::fail($sformatf(
                         "domain %0d waited %0d cycles (starvation bound %0d)", g, wt, starve_bound
                         ));
        if (dec_w[g] > dec_budget) begin
          n_ob_grants++;
          ob_cycle    = cyc;
          ob_err_seen = 0;
        end
        begin
          bit cls;
          // copied first: Verilator 5.052 passes a bit-select argument unmasked
          cls = dec_crit[g];
          m.grant(g, dec_w[g], cls);
        end
      end
    end

    // configuration error pulse: with the over-budget grant or one cycle later
    if (vif.cb.cfg_err) begin
      if (cyc - ob_cycle > 1) inr_util::fail("cfg_err_o without an over-budget grant");
      ob_err_seen = 1;
    end
    if (!ob_err_seen && cyc - ob_cycle == 1)
      inr_util::fail("over-budget grant without cfg_err_o (grant cycle or the next)");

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
    avail        = m.in_use - relw;
    elig         = '0;
    second       = '0;
    fits         = '0;
    dec_aged_all = '0;
    for (int unsigned d = 0; d < num_pd; d++) begin
      int unsigned ha;
      ha        = m.held[d] - (rel[d] ? 1 : 0);  // held after this cycle's release
      elig[d]   = reqv[d] && !gnt[d] && (ha < 2);
      second[d] = elig[d] && (ha == 1);
      if (reqv[d] && !gnt[d] && ha >= 2)
        inr_util::fail($sformatf("bench error: domain %0d asks for a third grant", d));
      fits[d]  = (w[d] <= budget) ? (avail + w[d] <= budget) : (avail == 0);
      dec_w[d] = w[d];
      if (elig[d] && !second[d] && m.waitc[d] >= age + 1) dec_aged_all[d] = 1;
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
      $display("[cycle %0d] gnt %0d in_use %0d/%0d budget %0d age %0d |%s", cyc, g, m.in_use,
               vif.cb.in_use, budget, age, t);
    end
    allowed.delete();
    for (int unsigned ia = 0; ia < 2; ia++) begin
      for (int pc = 0; pc < 2; pc++) begin
        int x = m.winner(elig, second, fits, crit, age, ia, pc[0]);
        bit dup = 0;
        foreach (allowed[i]) if (allowed[i] == x) dup = 1;
        if (!dup) allowed.push_back(x);
      end
    end
    if ((elig & fits & crit) != '0 && (elig & fits & ~crit) != '0) n_crit_over_normal++;
    dec_used_rel = (relw != 0) && ((elig & fits) != '0);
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
