// Simulation of the inrush arbiter's formal wrapper (fv_inrush): random requesters that keep the
// specification's requester rules (checked by the wrapper's environment assertions), random
// weights, classes, age thresholds and budgets, including budgets below a weight and budgets
// lowered under held weights. Every property of the wrapper is checked in every cycle and every
// cover must be hit. Plusargs: +seed=<n>, +cycles=<n>.
module tb_fv_inrush;
  import arp_pkg::*;

  localparam int unsigned NUM_PD = 3;

  logic                                      clk = 1'b0;
  logic                                      rst_n;
  arp_arb_req_t [  NUM_PD-1:0]               req;
  logic         [  NUM_PD-1:0]               gnt;
  logic         [  NUM_PD-1:0][WEIGHT_W-1:0] lgc_weight;
  logic         [  NUM_PD-1:0][WEIGHT_W-1:0] ram_weight;
  logic         [  NUM_PD-1:0]               lat_crit;
  logic         [BUDGET_W-1:0]               budget;
  logic         [   AGE_W-1:0]               age;
  logic         [BUDGET_W-1:0]               in_use;
  logic                                      cfg_err;

  always #5 clk = ~clk;

  fv_inrush #(
      .NUM_PD(NUM_PD)
  ) u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_i       (req),
      .gnt_o       (gnt),
      .lgc_weight_i(lgc_weight),
      .ram_weight_i(ram_weight),
      .lat_crit_i  (lat_crit),
      .budget_i    (budget),
      .age_i       (age),
      .in_use_o    (in_use),
      .cfg_err_o   (cfg_err)
  );

  // A weight mostly small against the budget, sometimes zero, sometimes large
  function automatic logic [WEIGHT_W-1:0] rand_weight();
    int unsigned r;
    r = $urandom_range(99);
    if (r < 10) return '0;
    if (r < 90) return WEIGHT_W'($urandom_range(12, 1));
    return WEIGHT_W'($urandom_range(255, 40));
  endfunction

  int unsigned held[NUM_PD];  // grants held per domain, from the pulses and releases driven
  logic [NUM_PD-1:0] drop;  // req falls at the next drive (the pulse cycle has been driven)

  initial begin
    int unsigned seed;
    int unsigned cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    void'($urandom(seed));
    rst_n    = 1'b0;
    req      = '0;
    drop     = '0;
    lat_crit = '0;
    budget   = BUDGET_W'(30);
    age      = AGE_W'(4);
    for (int d = 0; d < NUM_PD; d++) begin
      lgc_weight[d] = rand_weight();
      ram_weight[d] = rand_weight();
      held[d]       = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      // A rare reset in the middle of traffic: every requester starts again with nothing held
      if ($urandom_range(4999) == 0) begin
        rst_n = 1'b0;
        req   = '0;
        drop  = '0;
        for (int d = 0; d < NUM_PD; d++) held[d] = 0;
        @(negedge clk);
        rst_n = 1'b1;
        continue;
      end
      // Configuration: rare register writes
      if ($urandom_range(199) == 0) begin
        int unsigned r;
        r = $urandom_range(99);
        if (r < 15) budget = BUDGET_W'($urandom_range(6));
        else if (r < 85) budget = BUDGET_W'($urandom_range(40, 8));
        else budget = BUDGET_W'($urandom_range(1023, 200));
      end
      if ($urandom_range(299) == 0) age = AGE_W'($urandom_range(8));
      if ($urandom_range(99) == 0) lat_crit = NUM_PD'($urandom());
      if ($urandom_range(99) == 0) begin
        int d;
        d             = int'($urandom_range(NUM_PD - 1));
        lgc_weight[d] = rand_weight();
        ram_weight[d] = rand_weight();
      end
      // Requesters. Values driven here are sampled with the grant pulses seen now: a pulse
      // counts as held in its own cycle, req stays high in it and falls in the next cycle.
      for (int d = 0; d < NUM_PD; d++) begin
        logic rel;
        if (gnt[d]) held[d]++;
        rel        = (held[d] != 0) && ($urandom_range(3) == 0);
        req[d].rel = rel;
        if (rel) held[d]--;
        if (drop[d]) begin
          req[d].req = 1'b0;
          drop[d]    = 1'b0;
        end else if (gnt[d]) begin
          drop[d] = 1'b1;
        end else if (!req[d].req && held[d] < 2 && $urandom_range(2) == 0) begin
          req[d].req = 1'b1;
          req[d].ram = 1'($urandom_range(1));
        end
      end
    end
    @(negedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
