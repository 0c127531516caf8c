// Requesters of the inrush arbiter, one protocol machine per domain, following the
// requester's rules: req level until the grant pulse, req low in the cycle after the pulse,
// the weight held for a random time, then a one-cycle rel pulse, optionally with the next
// segment's req in the same cycle. Also changes weight registers (only while the domain's req
// is low, so the weight of a waiting request is stable), the budget and the class bits.
class inr_driver;
  typedef enum {
    S_IDLE,
    S_REQ,
    S_HOLD
  } st_e;

  virtual inr_if vif;
  int unsigned   num_pd;
  // knobs
  int unsigned   req_pct        = 20;  // chance per idle cycle of a new request
  int unsigned   chain_pct      = 50;  // chance that rel comes with the next request
  int unsigned   ram_pct        = 40;
  int unsigned   hold_min       = 1;
  int unsigned   hold_max       = 12;
  int unsigned   wchg_pct       = 5;  // chance per cycle of a weight register change
  int unsigned   bchg_pct       = 0;  // chance per cycle of a budget change
  int unsigned   cchg_pct       = 0;  // chance per cycle of a class bit change
  int unsigned   w_min          = 1;
  int unsigned   w_max          = 16;
  int unsigned   ob_pct         = 0;  // chance that a weight change writes a weight above budget
  int unsigned   b_min          = 16;
  int unsigned   b_max          = 64;
  bit            run_en         = 1;

  st_e           st       [32];
  int unsigned   hold     [32];

  function new(virtual inr_if vif, int unsigned num_pd);
    this.vif    = vif;
    this.num_pd = num_pd;
    foreach (st[i]) st[i] = S_IDLE;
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
    foreach (st[i]) st[i] = S_IDLE;
  endtask

  function bit all_idle();
    foreach (st[i]) if (st[i] != S_IDLE) return 0;
    return 1;
  endfunction

  task run();
    forever begin
      arp_pkg::arp_arb_req_t [31:0] r;
      bit                    [31:0] gnt;
      int unsigned                  budget;
      @(vif.cb);
      r      = vif.cb.req;
      gnt    = vif.cb.gnt;
      budget = vif.cb.budget;
      if (!vif.cb.rst_n) begin
        quiesce();
        continue;
      end
      for (int unsigned d = 0; d < num_pd; d++) begin
        r[d].rel = 1'b0;
        unique case (st[d])
          S_IDLE: begin
            if (run_en && inr_util::urange(0, 99) < req_pct) begin
              r[d].req = 1'b1;
              r[d].ram = (inr_util::urange(0, 99) < ram_pct);
              st[d]    = S_REQ;
            end
          end
          S_REQ: begin
            if (gnt[d]) begin
              r[d].req = 1'b0;
              hold[d]  = inr_util::urange(hold_min, hold_max);
              st[d]    = S_HOLD;
            end
          end
          S_HOLD: begin
            if (hold[d] > 1) begin
              hold[d]--;
            end else begin
              r[d].rel = 1'b1;
              if (run_en && inr_util::urange(0, 99) < chain_pct) begin
                r[d].req = 1'b1;
                r[d].ram = (inr_util::urange(0, 99) < ram_pct);
                st[d]    = S_REQ;
              end else begin
                st[d] = S_IDLE;
              end
            end
          end
          default: ;
        endcase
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
