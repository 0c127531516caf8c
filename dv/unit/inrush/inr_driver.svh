// Requesters of the inrush arbiter, one protocol machine per domain, following the
// requester's rules: req level until the grant pulse, req low in the cycle after the pulse,
// each weight held for a random time, then a one-cycle rel pulse (oldest first), optionally with
// the next segment's req in the same cycle; while one grant is held, a second request (the next
// segment's grant asked for while the current one charges), so a domain may hold two; never a
// request while two are held, except in a cycle that releases one. Also changes weight registers
// (only while the domain's req is low, so the weight of a waiting request is stable), the budget
// and the class bits. In sync mode first requests come only in bursts: in a cycle in which every
// active domain is idle (nothing requested, nothing held), every active domain requests at once;
// requests with a release and second requests stay random.
class inr_driver;

  virtual inr_if vif;
  int unsigned num_pd;
  // knobs
  int unsigned req_pct = 20;  // chance per idle cycle of a new request
  int unsigned chain_pct = 50;  // chance that rel comes with the next request
  int unsigned second_pct = 10;  // chance per cycle of a second request while holding one
  int unsigned n_active = 32;  // only domains below this one make requests
  int unsigned ram_pct = 40;
  int unsigned hold_min = 1;
  int unsigned hold_max = 12;
  int unsigned wchg_pct = 5;  // chance per cycle of a weight register change
  int unsigned bchg_pct = 0;  // chance per cycle of a budget change
  int unsigned cchg_pct = 0;  // chance per cycle of a class bit change
  int unsigned w_min = 1;
  int unsigned w_max = 16;
  int unsigned ob_pct = 0;  // chance that a weight change writes a weight above budget
  int unsigned b_min = 16;
  int unsigned b_max = 64;
  bit run_en = 1;
  bit sync = 0;  // first requests only in bursts of every active domain
  int unsigned n_bursts = 0;

  bit reqp[32];  // request pending (req high)
  int unsigned nh[32];  // grants held
  int unsigned hold[32];  // cycles left before the oldest grant is released

  function new(virtual inr_if vif, int unsigned num_pd);
    this.vif    = vif;
    this.num_pd = num_pd;
    foreach (reqp[i]) begin
      reqp[i] = 0;
      nh[i]   = 0;
    end
  endfunction

  function int unsigned rand_w(int unsigned budget);
    if (inr_util::urange(0, 99) < ob_pct) return inr_util::urange(budget + 1, budget + 20);
    return inr_util::urange(w_min, w_max);
  endfunction

  task init(int unsigned budget, int unsigned age, int unsigned crit_pct);
    arp_pkg::arp_arb_req_t [31:0] r = '0;
    vif.cb.req    <= r;
    vif.cb.budget <= arp_pkg::BUDGET_W'(budget);
    vif.cb.age    <= arp_pkg::AGE_W'(age);
    for (int unsigned d = 0; d < 32; d++) begin
      vif.cb.lgc_weight[d] <= arp_pkg::WEIGHT_W'(d < num_pd ? rand_w(budget) : 0);
      vif.cb.ram_weight[d] <= arp_pkg::WEIGHT_W'(d < num_pd ? rand_w(budget) : 0);
      vif.cb.lat_crit[d]   <= (d < num_pd) && (inr_util::urange(0, 99) < crit_pct);
    end
  endtask

  // Drops every request and release (for reset).
  task quiesce();
    arp_pkg::arp_arb_req_t [31:0] r = '0;
    vif.cb.req <= r;
    foreach (reqp[i]) begin
      reqp[i] = 0;
      nh[i]   = 0;
    end
  endtask

  function bit all_idle();
    foreach (reqp[i]) if (reqp[i] || nh[i] != 0) return 0;
    return 1;
  endfunction

  task run();
    forever begin
      arp_pkg::arp_arb_req_t [31:0] r;
      bit                    [31:0] gnt;
      int unsigned                  budget;
      bit                           burst;
      @(vif.cb);
      r      = vif.cb.req;
      gnt    = vif.cb.gnt;
      budget = vif.cb.budget;
      if (!vif.cb.rst_n) begin
        quiesce();
        continue;
      end
      burst = sync && run_en;
      for (int unsigned d = 0; d < num_pd && d < n_active; d++) begin
        if (reqp[d] || nh[d] != 0) burst = 0;
      end
      if (burst) n_bursts++;
      for (int unsigned d = 0; d < num_pd; d++) begin
        bit relnow;
        bit granted;
        r[d].rel = 1'b0;
        relnow   = 1'b0;
        granted  = 1'b0;
        // the grant of the pending request (req low in the next cycle)
        if (reqp[d] && gnt[d]) begin
          reqp[d]  = 0;
          r[d].req = 1'b0;
          granted  = 1'b1;
          nh[d]++;
          if (nh[d] == 1) hold[d] = inr_util::urange(hold_min, hold_max);
        end else if (nh[d] != 0) begin
          // release of the oldest grant
          if (hold[d] > 1) begin
            hold[d]--;
          end else begin
            r[d].rel = 1'b1;
            relnow   = 1'b1;
            nh[d]--;
            if (nh[d] != 0) hold[d] = inr_util::urange(hold_min, hold_max);
          end
        end
        // a new request: first (nothing held), second (one held), or with a release
        if (!reqp[d] && run_en && !granted && d < n_active) begin
          int unsigned pct;
          if (relnow) pct = chain_pct;
          else if (nh[d] == 0) pct = sync ? (burst ? 100 : 0) : req_pct;
          else if (nh[d] == 1) pct = second_pct;
          else pct = 0;
          if (nh[d] < 2 && inr_util::urange(0, 99) < pct) begin
            r[d].req = 1'b1;
            r[d].ram = (inr_util::urange(0, 99) < ram_pct);
            reqp[d]  = 1;
          end
        end
      end
      vif.cb.req <= r;
      // register changes: weights only while the domain's req is low in the next cycle
      if (inr_util::urange(0, 99) < wchg_pct) begin
        int unsigned d = inr_util::urange(0, num_pd - 1);
        if (!r[d].req) begin
          if (inr_util::urange(0, 1) != 0)
            vif.cb.lgc_weight[d] <= arp_pkg::WEIGHT_W'(rand_w(budget));
          else vif.cb.ram_weight[d] <= arp_pkg::WEIGHT_W'(rand_w(budget));
        end
      end
      if (inr_util::urange(0, 999) < bchg_pct)
        vif.cb.budget <= arp_pkg::BUDGET_W'(inr_util::urange(b_min, b_max));
      if (inr_util::urange(0, 999) < cchg_pct) begin
        int unsigned d = inr_util::urange(0, num_pd - 1);
        vif.cb.lat_crit[d] <= ~vif.cb.lat_crit[d];
      end
    end
  endtask
endclass
