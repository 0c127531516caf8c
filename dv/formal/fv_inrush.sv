// Formal wrapper of the inrush arbiter (arp_inrush_arb), also run in simulation.
// Function : the requester rules of the specification's inrush arbiter section are environment
//            rules (FV_ASSUME); the arbiter's rules are properties (FV_ASSERT) against a model
//            built from the ports only: per domain the weights held (oldest first, each sampled
//            in the cycle its grant was decided), the wait of the current request and the
//            arrival order of the requests, per class the last winner, and the grants of each
//            cycle by the specification's rule (several per cycle, at most one per domain: the
//            prefix of the ordered candidates within the slack, else the fallback's one grant).
// Latency  : a grant decided in cycle t is the pulse of cycle t + 1; every rule on a grant is
//            checked in the pulse cycle against the model's registered view of cycle t.
// Handshake: per domain req (level until the grant pulse, low in the cycle after it), ram (kind,
//            stable while waiting), rel (pulse, releases the oldest weight held).
module fv_inrush
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD = 3,
    // 0: every property an assertion; 1 to 9: the part of the proof that is asserted (see below)
    parameter int unsigned PART   = 0
) (
    // Clock and reset
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Requesters
    input  arp_arb_req_t [  NUM_PD-1:0]               req_i,
    output logic         [  NUM_PD-1:0]               gnt_o,
    // Configuration
    input  logic         [  NUM_PD-1:0][WEIGHT_W-1:0] lgc_weight_i,
    input  logic         [  NUM_PD-1:0][WEIGHT_W-1:0] ram_weight_i,
    input  logic         [  NUM_PD-1:0]               lat_crit_i,
    input  logic         [BUDGET_W-1:0]               budget_i,
    input  logic         [   AGE_W-1:0]               age_i,
    // Status
    output logic         [BUDGET_W-1:0]               in_use_o,
    output logic                                      cfg_err_o
);

  `include "fv_prop.svh"

  // Parts of the proof. With PART 0 every property below is an assertion (simulation, the 1- and
  // 2-domain proofs, the covers). With PART p (1 to 9, one prove task each at 3 domains) only the
  // properties of part p are assertions; those of the earlier parts are assumed in every cycle and
  // those of the later parts in the cycles before the current one only, and the unit's own
  // assertions are proved in part 9 alone (the prove tasks of parts 1 to 8 remove them). Each part
  // is proved unbounded, and together they prove every property: in a first cycle in which some
  // property fails, every property held before, so the earliest part with a property failing in
  // that cycle fails its own proof.
`ifdef FORMAL
  `define FV_INRUSH_PAST(name, expr, clk, rst_n) \
    logic name``_held_q; \
    always_ff @(posedge clk) name``_held_q <= !(rst_n) || (expr); \
    name: assume property (@(posedge clk) name``_held_q);
`else
  `define FV_INRUSH_PAST(name, expr, clk, rst_n)
`endif
  `define FV_INRUSH_PROP(part, name, expr, clk, rst_n) \
    if (PART == 0 || PART == (part)) begin : name``_p \
      `FV_ASSERT(name, expr, clk, rst_n) \
    end else if (PART > (part)) begin : name``_p \
      `FV_ASSUME(name, expr, clk, rst_n) \
    end else begin : name``_p \
      `FV_INRUSH_PAST(name, expr, clk, rst_n) \
    end

  localparam int unsigned IDX_W = (NUM_PD > 1) ? $clog2(NUM_PD) : 1;
  localparam int unsigned SUM_W = BUDGET_W + 2;  // model sums: two weights per domain, 32 domains
  localparam logic [AGE_W-1:0] WAIT_MAX = '1;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [IDX_W-1:0] idx_t;

  arp_inrush_arb #(
      .NUM_PD(NUM_PD)
  ) u_dut (
      .aon_clk_i   (clk_i),
      .aon_rst_ni  (rst_ni),
      .req_i       (req_i),
      .gnt_o       (gnt_o),
      .lgc_weight_i(lgc_weight_i),
      .ram_weight_i(ram_weight_i),
      .lat_crit_i  (lat_crit_i),
      .budget_i    (budget_i),
      .age_i       (age_i),
      .in_use_o    (in_use_o),
      .cfg_err_o   (cfg_err_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Model: weights held per domain
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0]               req;
  logic [NUM_PD-1:0]               ram;
  logic [NUM_PD-1:0]               rel;
  logic [NUM_PD-1:0][WEIGHT_W-1:0] weight;  // weight of the current request, by kind

  // Stored list: grants held before this cycle's pulse, less the releases of earlier cycles
  logic [NUM_PD-1:0][         1:0] st_n_q;
  logic [NUM_PD-1:0][WEIGHT_W-1:0] st_w0_q;  // oldest
  logic [NUM_PD-1:0][WEIGHT_W-1:0] st_w1_q;
  logic [NUM_PD-1:0]               st_o0_q;  // granted above the budget
  logic [NUM_PD-1:0]               st_o1_q;
  // Decision cycle view (registered): weight and over-budget flag of each request
  logic [NUM_PD-1:0][WEIGHT_W-1:0] dec_w_q;
  logic [NUM_PD-1:0]               dec_over_q;

  // Held now: the stored list plus this cycle's grant pulse
  logic [NUM_PD-1:0][         2:0] hn;
  logic [NUM_PD-1:0][WEIGHT_W-1:0] h_w0;
  logic [NUM_PD-1:0][WEIGHT_W-1:0] h_w1;
  logic [NUM_PD-1:0]               h_o0;
  logic [NUM_PD-1:0]               h_o1;
  // Kept: held now, less this cycle's release (of the oldest)
  logic [NUM_PD-1:0][         2:0] kn;
  logic [NUM_PD-1:0][WEIGHT_W-1:0] k_w0;
  logic [NUM_PD-1:0]               k_o0;
  sum_t                            held_sum;  // in use now
  sum_t                            over_sum;  // weights held that were granted above the budget
  sum_t                            kept_sum;  // in use after this cycle's releases
  logic                            over_held;  // a weight granted above the budget is held

  always_comb begin
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      req[d]    = req_i[d].req;
      ram[d]    = req_i[d].ram;
      rel[d]    = req_i[d].rel;
      weight[d] = ram[d] ? ram_weight_i[d] : lgc_weight_i[d];
    end
  end

  always_comb begin
    held_sum  = '0;
    over_sum  = '0;
    kept_sum  = '0;
    over_held = 1'b0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      hn[d]   = 3'(st_n_q[d]) + 3'(gnt_o[d]);
      h_w0[d] = (st_n_q[d] != 2'd0) ? st_w0_q[d] : dec_w_q[d];
      h_o0[d] = (st_n_q[d] != 2'd0) ? st_o0_q[d] : dec_over_q[d];
      h_w1[d] = (st_n_q[d] == 2'd2) ? st_w1_q[d] : ((st_n_q[d] == 2'd1) ? dec_w_q[d] : '0);
      h_o1[d] = (st_n_q[d] == 2'd2) ? st_o1_q[d] : ((st_n_q[d] == 2'd1) ? dec_over_q[d] : 1'b0);
      if (hn[d] == 3'd0) begin
        h_w0[d] = '0;
        h_o0[d] = 1'b0;
      end
      if (hn[d] < 3'd2) begin
        h_w1[d] = '0;
        h_o1[d] = 1'b0;
      end
      kn[d]     = (rel[d] && hn[d] != 3'd0) ? hn[d] - 3'd1 : hn[d];
      k_w0[d]   = rel[d] ? h_w1[d] : h_w0[d];
      k_o0[d]   = rel[d] ? h_o1[d] : h_o0[d];
      held_sum  = held_sum + sum_t'(h_w0[d]) + sum_t'(h_w1[d]);
      over_sum  = over_sum + (h_o0[d] ? sum_t'(h_w0[d]) : '0) + (h_o1[d] ? sum_t'(h_w1[d]) : '0);
      kept_sum  = kept_sum + sum_t'(k_w0[d]) + (rel[d] ? sum_t'(0) : sum_t'(h_w1[d]));
      over_held = over_held || h_o0[d] || h_o1[d];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_n_q     <= '0;
      st_w0_q    <= '0;
      st_w1_q    <= '0;
      st_o0_q    <= '0;
      st_o1_q    <= '0;
      dec_w_q    <= '0;
      dec_over_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NUM_PD; d++) begin
        st_n_q[d]  <= (kn[d] > 3'd2) ? 2'd2 : 2'(kn[d]);
        st_w0_q[d] <= k_w0[d];
        st_o0_q[d] <= k_o0[d];
        st_w1_q[d] <= rel[d] ? '0 : h_w1[d];
        st_o1_q[d] <= rel[d] ? 1'b0 : h_o1[d];
      end
      dec_w_q <= weight;
      for (int unsigned d = 0; d < NUM_PD; d++) begin
        dec_over_q[d] <= (BUDGET_W'(weight[d]) > budget_i);
      end
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Model: waiting requests, kinds, fit, wait time and arrival order
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0]             waiting;  // req high, not in its grant pulse cycle
  logic [NUM_PD-1:0]             first;  // waiting, nothing kept after this cycle's release
  logic [NUM_PD-1:0]             second;  // waiting, one grant kept
  logic [NUM_PD-1:0]             fits;  // kept + weight within the budget, or nothing kept
  logic [NUM_PD-1:0]             start;  // a request starts waiting
  logic [NUM_PD-1:0][ AGE_W-1:0] wait_q;  // cycles waited before this one (saturating)
  logic [NUM_PD-1:0]             waiting_q;
  logic [NUM_PD-1:0][NUM_PD-1:0] ord_q;  // [i][j]: i started waiting before j (both waiting)
  logic [NUM_PD-1:0][NUM_PD-1:0] ord;  // the same, with this cycle's starts
  logic [NUM_PD-1:0]             aged;
  logic [NUM_PD-1:0]             oldest;  // aged, no aged request started before it
  logic                          any_first;
  logic [NUM_PD-1:0]             cand;  // candidates: the oldest aged, else every waiting one
  logic [NUM_PD-1:0]             due;  // with none aged, a grant is due if one of these waits

  always_comb begin
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      waiting[d] = req[d] && !gnt_o[d];
      first[d]   = waiting[d] && (kn[d] == 3'd0);
      second[d]  = waiting[d] && (kn[d] == 3'd1);
      fits[d]    = (kept_sum == '0) || (kept_sum + sum_t'(weight[d]) <= sum_t'(budget_i));
      start[d]   = waiting[d] && !waiting_q[d];
      aged[d]    = first[d] && (wait_q[d] >= age_i);
    end
    for (int unsigned i = 0; i < NUM_PD; i++) begin
      for (int unsigned j = 0; j < NUM_PD; j++) begin
        if (start[j]) ord[i][j] = waiting[i] && !start[i];
        else if (start[i]) ord[i][j] = 1'b0;
        else ord[i][j] = ord_q[i][j] && waiting[i] && waiting[j];
      end
    end
    for (int unsigned i = 0; i < NUM_PD; i++) begin
      oldest[i] = aged[i];
      for (int unsigned j = 0; j < NUM_PD; j++) begin
        if (aged[j] && ord[j][i]) oldest[i] = 1'b0;
      end
    end
  end

  assign any_first = (first != '0);
  assign cand      = (aged != '0) ? oldest : (first | second);
  assign due       = any_first ? (first & fits) : (second & fits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q    <= '0;
      waiting_q <= '0;
      ord_q     <= '0;
    end else begin
      for (int unsigned d = 0; d < NUM_PD; d++) begin
        if (!waiting[d]) wait_q[d] <= '0;
        else if (wait_q[d] != WAIT_MAX) wait_q[d] <= wait_q[d] + 1'b1;
      end
      waiting_q <= waiting;
      ord_q     <= ord;
    end
  end

  // Decision cycle view, registered for the checks in the pulse cycle
  logic [NUM_PD-1:0] wait_dq;
  logic [NUM_PD-1:0] req_dq;
  logic [NUM_PD-1:0] ram_dq;
  logic [NUM_PD-1:0] gnt_dq;
  logic [NUM_PD-1:0] second_dq;
  logic              any_first_dq;
  logic [NUM_PD-1:0] fits_dq;
  logic [NUM_PD-1:0] aged_dq;
  logic [NUM_PD-1:0] oldest_dq;
  logic [NUM_PD-1:0] first_dq;
  logic [NUM_PD-1:0] cand_dq;
  logic [NUM_PD-1:0] due_dq;
  logic [NUM_PD-1:0] lc_dq;
  logic [ AGE_W-1:0] age_dq;
  sum_t              kept_dq;  // weight kept after the decision cycle's releases
  sum_t              budget_dq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_dq      <= '0;
      req_dq       <= '0;
      ram_dq       <= '0;
      gnt_dq       <= '0;
      second_dq    <= '0;
      any_first_dq <= 1'b0;
      fits_dq      <= '0;
      aged_dq      <= '0;
      oldest_dq    <= '0;
      first_dq     <= '0;
      cand_dq      <= '0;
      due_dq       <= '0;
      lc_dq        <= '0;
      age_dq       <= '0;
      kept_dq      <= '0;
      budget_dq    <= '0;
    end else begin
      wait_dq      <= waiting;
      req_dq       <= req;
      ram_dq       <= ram;
      gnt_dq       <= gnt_o;
      second_dq    <= second;
      any_first_dq <= any_first;
      fits_dq      <= fits;
      aged_dq      <= aged;
      oldest_dq    <= oldest;
      first_dq     <= first;
      cand_dq      <= cand;
      due_dq       <= due;
      lc_dq        <= lat_crit_i;
      age_dq       <= age_i;
      kept_dq      <= kept_sum;
      budget_dq    <= sum_t'(budget_i);
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Model: last winner per class, round-robin order
  // ----------------------------------------------------------------------------------------------
  logic [       1:0] last_v_q;  // [1]: latency-critical class, [0]: the other
  idx_t [       1:0] last_q;
  logic [NUM_PD-1:0] rr_ok;  // granting d respects round robin within its group
  idx_t [       1:0] last_eff;  // last winner, NUM_PD - 1 before the first (order from index 0)

  // Distance after the last winner in round-robin order (the last winner itself is farthest)
  function automatic idx_t rr_dist(idx_t x, idx_t last);
    return (x > last) ? idx_t'(x - last - 1'b1) : idx_t'(x + idx_t'(NUM_PD) - last - 1'b1);
  endfunction

  // The order of the decision cycle's candidates, checked in the pulse cycle (last_q is then the
  // last winner in force at the decision): group (first before second, latency-critical before
  // the others), then the class's round-robin distance
  logic [NUM_PD-1:0][       1:0] grp;  // order group: {second, not latency-critical}
  idx_t [NUM_PD-1:0]             rrd;  // round-robin distance in its class
  logic [NUM_PD-1:0][NUM_PD-1:0] ahead;  // [i][d]: candidate i comes before candidate d
  sum_t [NUM_PD-1:0]             psum;  // S(d): weights of the candidates up to d in the order
  logic [NUM_PD-1:0]             pre;  // prefix rule: S(d) within the slack
  logic [NUM_PD-1:0]             fb_pool;  // fallback: the candidates it may grant
  logic [NUM_PD-1:0]             fb;  // fallback: the first of its pool in the order
  logic [NUM_PD-1:0]             exp_gnt;  // the grants of the specification's rule
  logic [NUM_PD-1:0]             head;  // the first candidate of the order

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      last_eff[c] = last_v_q[c] ? last_q[c] : idx_t'(NUM_PD - 1);
    end
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      grp[d] = {second_dq[d], !lc_dq[d]};
      rrd[d] = rr_dist(idx_t'(d), last_eff[lc_dq[d]]);
    end
    for (int unsigned i = 0; i < NUM_PD; i++) begin
      for (int unsigned d = 0; d < NUM_PD; d++) begin
        ahead[i][d] = (i != d) && cand_dq[i] &&
            ((grp[i] < grp[d]) || ((grp[i] == grp[d]) && (rrd[i] < rrd[d])));
      end
    end
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      psum[d] = sum_t'(dec_w_q[d]);
      for (int unsigned i = 0; i < NUM_PD; i++) begin
        if (ahead[i][d]) psum[d] = psum[d] + sum_t'(dec_w_q[i]);
      end
      pre[d]  = cand_dq[d] && (kept_dq + psum[d] <= budget_dq);
      head[d] = cand_dq[d];
      for (int unsigned i = 0; i < NUM_PD; i++) begin
        if (ahead[i][d]) head[d] = 1'b0;
      end
    end
    if (aged_dq != '0) fb_pool = head & fits_dq;
    else if (any_first_dq) fb_pool = cand_dq & first_dq & fits_dq;
    else fb_pool = cand_dq & second_dq & fits_dq;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      fb[d] = fb_pool[d];
      for (int unsigned i = 0; i < NUM_PD; i++) begin
        if (fb_pool[i] && ahead[i][d]) fb[d] = 1'b0;
      end
    end
    exp_gnt = (pre != '0) ? pre : fb;
  end

  always_comb begin
    for (int unsigned j = 0; j < NUM_PD; j++) begin
      rr_ok[j] = 1'b1;
      for (int unsigned i = 0; i < NUM_PD; i++) begin
        if (i != j && cand_dq[i] && fits_dq[i] && !gnt_o[i] && (grp[i] == grp[j]) &&
            (rrd[i] < rrd[j])) begin
          rr_ok[j] = 1'b0;
        end
      end
    end
  end

  // New last winner of each class: its granted domain latest in the class's order
  logic [1:0][NUM_PD-1:0] win;  // one-hot per class
  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      for (int unsigned j = 0; j < NUM_PD; j++) begin
        win[c][j] = gnt_o[j] && (lc_dq[j] == c[0]);
        for (int unsigned i = 0; i < NUM_PD; i++) begin
          if (gnt_o[i] && (lc_dq[i] == c[0]) && (rrd[i] > rrd[j])) win[c][j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_v_q <= '0;
      last_q   <= '0;
    end else begin
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned j = 0; j < NUM_PD; j++) begin
          if (win[c][j]) begin
            last_v_q[c] <= 1'b1;
            last_q[c]   <= idx_t'(j);
          end
        end
      end
    end
  end

  // Weights granted in this cycle, and of every candidate of the decision cycle
  sum_t              gnt_sum;
  sum_t              wait_sum;
  logic              lone_gnt;  // one grant at most, with nothing kept at its decision
  logic [NUM_PD-1:0] lc_left;  // latency-critical first candidates that fit, not granted

  assign lone_gnt = ((gnt_o & (gnt_o - 1'b1)) == '0) && (kept_dq == '0);
  assign lc_left  = cand_dq & lc_dq & first_dq & fits_dq & ~gnt_o;
  always_comb begin
    gnt_sum  = '0;
    wait_sum = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      if (gnt_o[d]) gnt_sum = gnt_sum + sum_t'(dec_w_q[d]);
      if (cand_dq[d]) wait_sum = wait_sum + sum_t'(dec_w_q[d]);
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Model: budget lowered below the weights held
  // ----------------------------------------------------------------------------------------------
  logic [BUDGET_W-1:0] budget_q;
  logic                budget_fell;
  logic                lowered;  // the budget fell, and the weights held have not fit it since
  logic                lowered_q;

  assign budget_fell = (budget_i < budget_q);
  assign lowered     = budget_fell || (lowered_q && (held_sum > sum_t'(budget_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q  <= '0;
      lowered_q <= 1'b0;
    end else begin
      budget_q  <= budget_i;
      lowered_q <= lowered;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Environment: requester rules of the specification
  // ----------------------------------------------------------------------------------------------
  `FV_RESET_FIRST(clk_i, rst_ni)
  for (genvar d = 0; d < NUM_PD; d++) begin : g_env
    // req stays high until the grant pulse and falls in the cycle after it
    `FV_ASSUME(m_req_hold, !wait_dq[d] || req[d], clk_i, rst_ni)
    `FV_ASSUME(m_req_drop, !gnt_dq[d] || !req[d], clk_i, rst_ni)
    // the kind of a waiting request does not change until its grant
    `FV_ASSUME(m_kind_stable, !(wait_dq[d] && req[d]) || (ram[d] == ram_dq[d]), clk_i, rst_ni)
    // a release only of a weight held
    `FV_ASSUME(m_rel_held, !rel[d] || (hn[d] != 3'd0), clk_i, rst_ni)
    // a request while two are held only in a cycle that releases one
    `FV_ASSUME(m_req_two, !(waiting[d] && hn[d] >= 3'd2) || rel[d], clk_i, rst_ni)
  end

  // ----------------------------------------------------------------------------------------------
  // Properties of the arbiter
  // ----------------------------------------------------------------------------------------------
  // The grants of each cycle are those of the specification's rule: the prefix of the ordered
  // candidates whose weights together fit the slack, else the fallback's one grant
  `FV_INRUSH_PROP(3, p_rule_prefix, (pre == '0) || (gnt_o == pre), clk_i, rst_ni)
  `FV_INRUSH_PROP(3, p_rule_fallback, (pre != '0) || (gnt_o == fb), clk_i, rst_ni)
  // A grant only to a request that was waiting in the decision cycle, and at most one per domain
  // and request (no pulse in two cycles in a row: the request is not waiting in its pulse cycle)
  `FV_INRUSH_PROP(1, p_grant_waiting, (gnt_o & ~wait_dq) == '0, clk_i, rst_ni)
  `FV_INRUSH_PROP(1, p_one_per_domain, (gnt_o & gnt_dq) == '0, clk_i, rst_ni)
  // The weights granted in a cycle fit the slack together, except one grant with nothing kept
  `FV_INRUSH_PROP(4, p_sum_fits, (gnt_o == '0) || (kept_dq + gnt_sum <= budget_dq) || lone_gnt,
                  clk_i, rst_ni)
  // At most two grants held per domain
  for (genvar d = 0; d < NUM_PD; d++) begin : g_held
    `FV_INRUSH_PROP(1, p_held_two, hn[d] <= 3'd2, clk_i, rst_ni)
  end
  // The weights held fit the status field (a lemma of p_in_use)
  `FV_INRUSH_PROP(5, l_held_max, (held_sum >> BUDGET_W) == '0, clk_i, rst_ni)
  // in_use_o is the sum of the weights held, each as sampled at its grant
  `FV_INRUSH_PROP(6, p_in_use, (sum_t'(in_use_o) == held_sum), clk_i, rst_ni)
  // A grant only when the weights kept plus its own fit the budget, or when nothing is kept
  `FV_INRUSH_PROP(4, p_grant_fits, (gnt_o & ~fits_dq) == '0, clk_i, rst_ni)
  // The configuration error pulses exactly with the grant of a weight above the budget
  `FV_INRUSH_PROP(1, p_cfg_err, cfg_err_o == ((gnt_o & dec_over_q) != '0), clk_i, rst_ni)
  // The weights held are those kept after the previous cycle's releases and this cycle's grants
  // (a lemma of p_budget)
  `FV_INRUSH_PROP(7, l_held_eq, held_sum == kept_dq + gnt_sum, clk_i, rst_ni)
  // Budget invariant, with the specification's two exceptions: a weight above the budget held
  // alone (every other weight held is zero), or the budget lowered below the weights held
  `FV_INRUSH_PROP(
      8, p_budget,
      (held_sum <= sum_t'(budget_i)) || (over_held && (held_sum == over_sum)) || lowered, clk_i,
      rst_ni)
  // A second request is granted only when every waiting first request is granted too
  `FV_INRUSH_PROP(4, p_second_last, ((gnt_o & second_dq) == '0) || ((first_dq & ~gnt_o) == '0),
                  clk_i, rst_ni)
  // While a first request is aged, only an oldest aged request may be granted
  `FV_INRUSH_PROP(4, p_aged_only, (aged_dq == '0) || ((gnt_o & ~oldest_dq) == '0), clk_i, rst_ni)
  // The oldest aged requests all fit: one of them is granted (the first of their order fits)
  `FV_INRUSH_PROP(4, p_aged_granted,
                  (aged_dq == '0) || ((oldest_dq & ~fits_dq) != '0) || (gnt_o != '0), clk_i, rst_ni)
  // No bubble: with no aged request, a waiting first request that fits (or, with none
  // waiting, a second request that fits) is served in the next cycle (by some grant)
  `FV_INRUSH_PROP(4, p_no_bubble, (aged_dq != '0) || (due_dq == '0) || (gnt_o != '0), clk_i, rst_ni)
  // With none aged and the weights of every waiting request within the slack, all are granted
  `FV_INRUSH_PROP(4, p_all_fit,
                  (aged_dq != '0) || (kept_dq + wait_sum > budget_dq) || (gnt_o == cand_dq), clk_i,
                  rst_ni)
  // A grant goes to a candidate
  `FV_INRUSH_PROP(4, p_grant_cand, (gnt_o & ~cand_dq) == '0, clk_i, rst_ni)
  // Latency-critical first: a normal first request granted only with every latency-critical
  // first candidate that fits granted too
  `FV_INRUSH_PROP(4, p_lat_crit, ((gnt_o & ~lc_dq & first_dq) == '0) || (lc_left == '0), clk_i,
                  rst_ni)
  // Round robin within an order group: no candidate nearer after the class's last winner that
  // fits is left while a farther one is granted
  `FV_INRUSH_PROP(4, p_round_robin, (gnt_o & ~rr_ok) == '0, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Proof lemmas: the model's state equals the arbiter's registers (they make the properties
  // inductive; proved like every property, they add no assumption)
  // ----------------------------------------------------------------------------------------------
  for (genvar d = 0; d < NUM_PD; d++) begin : g_lemma
    logic older_ok;
    always_comb begin
      older_ok = !ord_q[d][d];
      for (int unsigned j = 0; j < NUM_PD; j++) begin
        if (waiting_q[d] && waiting_q[j] && (u_dut.older_q[d][j] != ord_q[d][j])) begin
          older_ok = 1'b0;
        end
      end
    end
    `FV_INRUSH_PROP(1, l_held, (u_dut.held_q[d] == 2'(hn[d])) && (st_n_q[d] != 2'd3), clk_i, rst_ni)
    `FV_INRUSH_PROP(1, l_sum_w,
                    u_dut.sum_w_q[d] == (WEIGHT_W + 1)'(h_w0[d]) + (WEIGHT_W + 1)'(h_w1[d]), clk_i,
                    rst_ni)
    `FV_INRUSH_PROP(1, l_rem_w, u_dut.rem_w_q[d] == ((hn[d] == 3'd2) ? h_w1[d] : '0), clk_i, rst_ni)
    `FV_INRUSH_PROP(1, l_wait,
                    (u_dut.age_cnt_q[d] == wait_q[d]) && (u_dut.waiting_q[d] == waiting_q[d]) &&
               (waiting_q[d] == (wait_q[d] != '0)),
                    clk_i, rst_ni)
    // the arbiter's exception flags: one per grant held (older or only, newer), set for a grant
    // above the budget (the budget assertion's lone-grant exception)
    `FV_INRUSH_PROP(1, l_over, (u_dut.over_old_q[d] == h_o0[d]) && (u_dut.over_new_q[d] == h_o1[d]),
                    clk_i, rst_ni)
    `FV_INRUSH_PROP(1, l_empty,
                    ((st_n_q[d] != 2'd0) || (st_w0_q[d] == '0 && !st_o0_q[d])) &&
               ((st_n_q[d] == 2'd2) || (st_w1_q[d] == '0 && !st_o1_q[d])),
                    clk_i, rst_ni)
    `FV_INRUSH_PROP(1, l_older, older_ok, clk_i, rst_ni)
    // arrival order: a strict order of the waiting requests, consistent with their wait times
    for (genvar j = 0; j < NUM_PD; j++) begin : g_pair
      `FV_INRUSH_PROP(1, l_ord_wait,
                      (!ord_q[d][j] || (waiting_q[d] && waiting_q[j] && ((wait_q[d] > wait_q[j]) ||
                  (wait_q[d] == WAIT_MAX && wait_q[j] == WAIT_MAX)))) &&
                 (!(waiting_q[d] && waiting_q[j] && (wait_q[d] > wait_q[j])) || ord_q[d][j]) &&
                 !(ord_q[d][j] && ord_q[j][d]),
                      clk_i, rst_ni)
      for (genvar k = 0; k < NUM_PD; k++) begin : g_tri
        `FV_INRUSH_PROP(1, l_ord_trans, !(ord_q[d][j] && ord_q[j][k]) || ord_q[d][k], clk_i, rst_ni)
      end
    end
  end

  // The arbiter notes a winner in its decision cycle, the model in the pulse cycle
  logic [1:0][NUM_PD-1:0] last_now;  // last winner per class, this cycle's pulse included

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      last_now[c] = last_v_q[c] ? (NUM_PD'(1) << last_q[c]) : '0;
      if (win[c] != '0) last_now[c] = win[c];
    end
  end

  logic last_ok;
  assign last_ok = (!last_v_q[1] || (32'(last_q[1]) < NUM_PD)) &&
      (!last_v_q[0] || (32'(last_q[0]) < NUM_PD));

  `FV_INRUSH_PROP(1, l_last,
                  (u_dut.last_lc_q == last_now[1]) && (u_dut.last_nc_q == last_now[0]) && last_ok,
                  clk_i, rst_ni)
  `FV_INRUSH_PROP(1, l_budget,
                  (u_dut.budget_prev_q == budget_q) && (u_dut.budget_drop_q == lowered_q), clk_i,
                  rst_ni)

  // The sums S(d) of the order of this cycle's candidates (the last winners in force for this
  // decision: this cycle's pulse included), equal to the arbiter's sum up to each candidate
  idx_t [       1:0]      last_idx_now;  // last winner, NUM_PD - 1 before the first
  logic [NUM_PD-1:0][1:0] grp_now;
  idx_t [NUM_PD-1:0]      rrd_now;
  sum_t [NUM_PD-1:0]      psum_now;

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      last_idx_now[c] = last_eff[c];
      for (int unsigned j = 0; j < NUM_PD; j++) begin
        if (win[c][j]) last_idx_now[c] = idx_t'(j);
      end
    end
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      grp_now[d] = {second[d], !lat_crit_i[d]};
      rrd_now[d] = rr_dist(idx_t'(d), last_idx_now[lat_crit_i[d]]);
    end
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      psum_now[d] = sum_t'(weight[d]);
      for (int unsigned i = 0; i < NUM_PD; i++) begin
        if ((i != d) && cand[i] && ((grp_now[i] < grp_now[d]) ||
            ((grp_now[i] == grp_now[d]) && (rrd_now[i] < rrd_now[d])))) begin
          psum_now[d] = psum_now[d] + sum_t'(weight[i]);
        end
      end
    end
  end

  for (genvar d = 0; d < NUM_PD; d++) begin : g_pfx
    `FV_INRUSH_PROP(
        2, l_pfx,
        (u_dut.cand[d] == cand[d]) && (!cand[d] || (sum_t'(u_dut.pfx_sum[d]) == psum_now[d])),
        clk_i, rst_ni)
  end

  // ----------------------------------------------------------------------------------------------
  // Covers: the proof is not vacuous
  // ----------------------------------------------------------------------------------------------
  logic two_held;
  always_comb begin
    two_held = 1'b0;
    for (int unsigned d = 0; d < NUM_PD; d++) two_held = two_held || (hn[d] == 3'd2);
  end

  `FV_COVER(c_two_held, two_held, clk_i, rst_ni)
  `FV_COVER(c_second_granted, (gnt_o & second_dq) != '0, clk_i, rst_ni)
  `FV_COVER(c_over_budget, cfg_err_o, clk_i, rst_ni)
  `FV_COVER(c_aged_granted, (aged_dq != '0) && (age_dq != '0) && ((gnt_o & oldest_dq) != '0),
            clk_i, rst_ni)
  `FV_COVER(c_aged_blocks, (aged_dq != '0) && (gnt_o == '0) && ((first_dq & fits_dq) != '0), clk_i,
            rst_ni)
  `FV_COVER(c_lat_crit_wins,
            ((gnt_o & lc_dq) != '0) && ((cand_dq & ~lc_dq & fits_dq & ~gnt_o) != '0), clk_i, rst_ni)
  `FV_COVER(c_rr_passes_last, (gnt_o != '0) && (cand_dq & (cand_dq - 1'b1)) != '0, clk_i, rst_ni)
  `FV_COVER(c_budget_lowered, lowered && (held_sum > sum_t'(budget_i)), clk_i, rst_ni)
  `FV_COVER(c_two_grants, (gnt_o & (gnt_o - 1'b1)) != '0, clk_i, rst_ni)
  `FV_COVER(c_all_granted, gnt_o == '1, clk_i, rst_ni)
  `FV_COVER(c_prefix_cut,
            (pre != '0) && ((gnt_o & (gnt_o - 1'b1)) != '0) && ((cand_dq & fits_dq & ~gnt_o) != '0),
            clk_i, rst_ni)
  `FV_COVER(c_fallback_later, (pre == '0) && (gnt_o != '0) && ((gnt_o & head) == '0), clk_i, rst_ni)
  `FV_COVER(c_second_with_first, ((gnt_o & second_dq) != '0) && ((gnt_o & first_dq) != '0), clk_i,
            rst_ni)
  `FV_COVER(c_aged_two, (aged_dq != '0) && ((gnt_o & (gnt_o - 1'b1)) != '0), clk_i, rst_ni)
  `FV_COVER(c_both_classes, ((gnt_o & lc_dq) != '0) && ((gnt_o & ~lc_dq) != '0), clk_i, rst_ni)
  `FV_COVER(c_full_budget, (held_sum == sum_t'(budget_i)) && (gnt_o != '0) && !over_held, clk_i,
            rst_ni)

endmodule
