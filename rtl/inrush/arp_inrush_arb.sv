// Inrush arbiter, shared by every switch sequencer.
// Function : grants one switch segment's weight at a time against a programmable budget. A request
//            is granted when the weights held, less those released in the same cycle, plus its own
//            weight fit the budget. A domain holds up to two grants; its request while it holds
//            one (a second request) is a candidate only when no first request waits. Latency-
//            critical requests first, round robin within a class. Ageing: once a first request
//            has waited age_i cycles, only the oldest aged request may be granted, when its
//            weight fits. A weight above the budget is granted alone, when nothing is held, with
//            a cfg_err_o pulse. Held weights are sampled at the grant.
// Latency  : request to grant pulse one aon_clk cycle (decision in the request cycle, grant flop);
//            a grant can be given in every cycle, including the cycle of a release.
// Handshake: per domain (arp_arb_req_t): req level until the grant pulse, low in the cycle after
//            it; each weight is held from its grant until a rel pulse releases it, oldest first;
//            rel and req may share a cycle. At most two grants held per domain.
// Timing   : the decision path is rel -> sum of the weights kept (balanced adder tree) -> budget
//            slack -> one compare per domain -> class and round-robin pick (log-depth prefix OR)
//            -> grant flop and granted-weight mux. The in-use sum is not stored: it is the tree
//            sum of the held weights, so it cannot drift from the grants held.
module arp_inrush_arb
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD = 3
) (
    // Clock and reset
    input  logic                                      aon_clk_i,
    input  logic                                      aon_rst_ni,    // also sampled by assertions
    // Sequencers: requests, releases and grant pulses, one per power domain
    input  arp_arb_req_t [  NUM_PD-1:0]               req_i,
    output logic         [  NUM_PD-1:0]               gnt_o,
    // Configuration: weights per domain and kind, latency-critical class, budget, age threshold
    input  logic         [  NUM_PD-1:0][WEIGHT_W-1:0] lgc_weight_i,
    input  logic         [  NUM_PD-1:0][WEIGHT_W-1:0] ram_weight_i,
    input  logic         [  NUM_PD-1:0]               lat_crit_i,
    input  logic         [BUDGET_W-1:0]               budget_i,
    input  logic         [   AGE_W-1:0]               age_i,
    // Status: weight in use, and a pulse when a weight above the budget is granted
    output logic         [BUDGET_W-1:0]               in_use_o,
    output logic                                      cfg_err_o
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Parameters
  // ----------------------------------------------------------------------------------------------
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_inrush_arb: NUM_PD out of range");
  end

  localparam int unsigned LVL = (NUM_PD > 1) ? $clog2(NUM_PD) : 1;  // adder tree levels
  localparam int unsigned NP2 = 1 << LVL;  // tree leaves
  localparam int unsigned DOM_W = WEIGHT_W + 1;  // sum of the two weights one domain may hold
  localparam int unsigned SUM_W = DOM_W + LVL;  // exact sum over NUM_PD domains
  localparam int unsigned CMP_W = ((SUM_W > BUDGET_W) ? SUM_W : BUDGET_W) + 1;  // signed slack
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // ----------------------------------------------------------------------------------------------
  // Requests
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0]               req_v;  // waiting for a grant (level)
  logic [NUM_PD-1:0]               rel_v;  // release pulse
  logic [NUM_PD-1:0][WEIGHT_W-1:0] weight;  // weight of the request, by kind

  // Grants held per domain: none, one, or two (the older one's segment charging, the newer one
  // given early for the next segment).
  typedef enum logic [1:0] {
    H_NONE = 2'd0,
    H_ONE  = 2'd1,
    H_TWO  = 2'd2
  } held_e;

  held_e [NUM_PD-1:0]               held_q;  // grants held
  held_e [NUM_PD-1:0]               held_d;
  logic  [NUM_PD-1:0][   DOM_W-1:0] sum_w_q;  // sum of the weights held
  logic  [NUM_PD-1:0][   DOM_W-1:0] sum_w_d;
  logic  [NUM_PD-1:0][WEIGHT_W-1:0] rem_w_q;  // weight still held once the older grant is released
  logic  [NUM_PD-1:0][WEIGHT_W-1:0] rem_w_d;
  logic  [NUM_PD-1:0]               gnt_q;  // grant pulse
  logic  [NUM_PD-1:0]               gnt_d;

  held_e [NUM_PD-1:0]               held_after;  // grants held after this cycle's release
  logic  [NUM_PD-1:0][   DOM_W-1:0] kept_w;  // weight held after this cycle's release
  logic  [NUM_PD-1:0]               holding;  // holds a grant (before this cycle's release)
  logic  [NUM_PD-1:0]               waiting;  // requesting, not in its grant pulse, room for one
  logic  [NUM_PD-1:0]               first;  // holds nothing after this cycle's release
  logic  [NUM_PD-1:0]               wait_first;  // waiting first requests
  logic  [NUM_PD-1:0]               wait_second;  // waiting second requests

  always_comb begin
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      req_v[d]  = req_i[d].req;
      rel_v[d]  = req_i[d].rel;
      weight[d] = req_i[d].ram ? ram_weight_i[d] : lgc_weight_i[d];
    end
  end

  // A release frees the older grant. In the cycle of its grant pulse a domain still requests,
  // but that request is the one just granted: it is not waiting. A domain holding two waits
  // only in a cycle that releases one.
  always_comb begin
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      holding[d] = (held_q[d] != H_NONE);
      unique case (held_q[d])
        H_TWO:   held_after[d] = rel_v[d] ? H_ONE : H_TWO;
        H_ONE:   held_after[d] = rel_v[d] ? H_NONE : H_ONE;
        default: held_after[d] = H_NONE;
      endcase
      kept_w[d]  = rel_v[d] ? DOM_W'(rem_w_q[d]) : sum_w_q[d];
      first[d]   = (held_after[d] == H_NONE);
      waiting[d] = req_v[d] && !gnt_q[d] && (held_after[d] != H_TWO);
    end
  end

  assign wait_first  = waiting & first;
  assign wait_second = waiting & ~first;

  // ----------------------------------------------------------------------------------------------
  // Weight kept in use and budget fit
  // ----------------------------------------------------------------------------------------------
  logic        [     LVL:0][NP2-1:0][SUM_W-1:0] tree;
  logic        [ SUM_W-1:0]                     in_use_eff;  // in use, less this cycle's releases
  logic signed [ CMP_W-1:0]                     slack;  // budget - in_use_eff
  logic                                         in_use_zero;
  logic        [NUM_PD-1:0]                     fit;  // weight fits in this cycle
  logic        [NUM_PD-1:0]                     over;  // weight above the budget

  // Balanced tree: LVL adder levels, so the path grows with log2(NUM_PD), not NUM_PD.
  always_comb begin
    tree = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      tree[0][d] = SUM_W'(kept_w[d]);
    end
    for (int unsigned l = 0; l < LVL; l++) begin
      for (int unsigned i = 0; i < (NP2 >> (l + 1)); i++) begin
        tree[l+1][i] = tree[l][2*i] + tree[l][2*i+1];
      end
    end
  end

  assign in_use_eff  = tree[LVL][0];
  assign slack       = $signed(CMP_W'(budget_i)) - $signed(CMP_W'(in_use_eff));
  assign in_use_zero = (in_use_eff == '0);

  // With nothing kept in use every weight may be granted: one within the budget fits anyway,
  // one above it is the lone grant with a configuration error.
  always_comb begin
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      fit[d]  = in_use_zero || (!slack[CMP_W-1] && ($signed(CMP_W'(weight[d])) <= slack));
      over[d] = (BUDGET_W'(weight[d]) > budget_i);
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Ageing: per request a count of the cycles waited, and the arrival order
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0][ AGE_W-1:0] age_cnt_q;
  logic [NUM_PD-1:0][ AGE_W-1:0] age_cnt_d;
  logic [NUM_PD-1:0]             waiting_q;  // waiting in the previous cycle
  logic [NUM_PD-1:0]             arrive;  // a new request starts waiting
  logic [NUM_PD-1:0][NUM_PD-1:0] older_q;  // [i][j]: i waits since before j arrived
  logic [NUM_PD-1:0][NUM_PD-1:0] older_d;
  logic [NUM_PD-1:0]             aged;
  logic [NUM_PD-1:0]             oldest_aged;
  logic                          any_aged;

  assign arrive = waiting & ~waiting_q;

  // The count restarts with every request: between two segments' requests the domain spends at
  // least its grant-pulse cycle not waiting.
  always_comb begin
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      if (!waiting[d]) begin
        age_cnt_d[d] = '0;
      end else if (age_cnt_q[d] != AGE_MAX) begin
        age_cnt_d[d] = age_cnt_q[d] + 1'b1;
      end else begin
        age_cnt_d[d] = age_cnt_q[d];
      end
      aged[d] = wait_first[d] && (age_cnt_q[d] >= age_i);
    end
  end

  // Arrival order. When j arrives, every request already waiting is older than j and j is older
  // than none; requests arriving in the same cycle are tied (neither older). Entries of a request
  // that is not waiting are stale and are rewritten at its next arrival.
  always_comb begin
    older_d = older_q;
    for (int unsigned i = 0; i < NUM_PD; i++) begin
      for (int unsigned j = 0; j < NUM_PD; j++) begin
        if (arrive[j]) begin
          older_d[i][j] = waiting[i] && !arrive[i];
        end else if (arrive[i]) begin
          older_d[i][j] = 1'b0;
        end
      end
    end
  end

  // Oldest aged: aged, and no other aged request is older. Ages grow with waiting time, so the
  // oldest waiting request is aged as soon as any is. The order of this cycle (older_d) is used,
  // not the registered one: a request arriving now has stale entries in older_q, and with an age
  // threshold of zero it is aged in its arrival cycle.
  logic [NUM_PD-1:0][NUM_PD-1:0] older_col;  // [i][j]: j is older than i

  always_comb begin
    for (int unsigned i = 0; i < NUM_PD; i++) begin
      for (int unsigned j = 0; j < NUM_PD; j++) begin
        older_col[i][j] = older_d[j][i];
      end
      oldest_aged[i] = aged[i] && ((aged & older_col[i]) == '0);
    end
  end

  assign any_aged = |aged;

  // ----------------------------------------------------------------------------------------------
  // Selection: candidates, class, round robin
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0] last_lc_q;  // last latency-critical winner (one-hot or zero)
  logic [NUM_PD-1:0] last_nc_q;  // last winner of the other class
  logic [NUM_PD-1:0] cand;
  logic [NUM_PD-1:0] cand_lc;
  logic              use_lc;
  logic [NUM_PD-1:0] pick;
  logic [NUM_PD-1:0] over_gnt;

  // Exclusive prefix OR: bit i is the OR of x[j] for j < i, in log2(NUM_PD) levels.
  function automatic logic [NUM_PD-1:0] prefix_or_excl(logic [NUM_PD-1:0] x);
    logic [NUM_PD-1:0] p;
    p = x << 1;
    for (int unsigned s = 1; s < NUM_PD; s = s * 2) begin
      p = p | (p << s);
    end
    return p;
  endfunction

  // Round robin: the first set bit above the last winner, else the first set bit.
  function automatic logic [NUM_PD-1:0] rr_pick(logic [NUM_PD-1:0] set, logic [NUM_PD-1:0] last);
    logic [NUM_PD-1:0] hi;
    logic [NUM_PD-1:0] from;
    hi   = set & prefix_or_excl(last);
    from = (hi != '0) ? hi : set;
    return from & ~prefix_or_excl(from);
  endfunction

  // While a request is aged, the oldest aged request (ties by class, then round robin) is the
  // only candidate, whether or not it fits: it blocks every other grant until it fits. Otherwise
  // the candidates are the waiting first requests whose weight fits, or, when no first request
  // waits at all, the second requests that fit: an early grant never takes budget or a grant
  // cycle that another domain's segment asks for.
  logic any_first;

  assign any_first = (wait_first != '0);
  assign cand = any_aged ? oldest_aged : (any_first ? (wait_first & fit) : (wait_second & fit));
  assign cand_lc = cand & lat_crit_i;
  assign use_lc = (cand_lc != '0);
  assign pick = use_lc ? rr_pick(cand_lc, last_lc_q) : rr_pick(cand, last_nc_q);
  assign gnt_d = pick & fit;

  assign over_gnt = gnt_d & over;

  // Weight of the grant given this cycle (gnt_d is one-hot or zero)
  logic [WEIGHT_W-1:0] gnt_w_d;
  logic [WEIGHT_W-1:0] gnt_w_q;

  always_comb begin
    gnt_w_d = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      gnt_w_d = gnt_w_d | (gnt_d[d] ? weight[d] : '0);
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  logic [SUM_W-1:0] in_use_eff_q;
  logic             cfg_err_q;

  // Control state
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      held_q    <= {NUM_PD{H_NONE}};
      gnt_q     <= '0;
      waiting_q <= '0;
      age_cnt_q <= '0;
      older_q   <= '0;
      last_lc_q <= '0;
      last_nc_q <= '0;
      cfg_err_q <= 1'b0;
    end else begin
      held_q    <= held_d;
      gnt_q     <= gnt_d;
      waiting_q <= waiting;
      age_cnt_q <= age_cnt_d;
      older_q   <= older_d;
      if ((gnt_d & lat_crit_i) != '0) begin
        last_lc_q <= gnt_d;
      end
      if ((gnt_d & ~lat_crit_i) != '0) begin
        last_nc_q <= gnt_d;
      end
      cfg_err_q <= (over_gnt != '0);
    end
  end

  // Held grants and weights: a grant adds its weight, a release removes the older one's.
  always_comb begin
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      held_d[d]  = held_after[d];
      sum_w_d[d] = kept_w[d];
      rem_w_d[d] = rel_v[d] ? '0 : rem_w_q[d];
      if (gnt_d[d]) begin
        if (held_after[d] == H_NONE) begin
          held_d[d]  = H_ONE;
          sum_w_d[d] = DOM_W'(weight[d]);
          rem_w_d[d] = '0;
        end else begin
          held_d[d]  = H_TWO;
          sum_w_d[d] = kept_w[d] + DOM_W'(weight[d]);
          rem_w_d[d] = weight[d];
        end
      end
    end
  end

  // Datapath: the held weights of each domain, loaded at a grant or a release
  for (genvar d = 0; d < NUM_PD; d++) begin : g_held_w
    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        sum_w_q[d] <= '0;
        rem_w_q[d] <= '0;
      end else if (gnt_d[d] || rel_v[d]) begin
        sum_w_q[d] <= sum_w_d[d];
        rem_w_q[d] <= rem_w_d[d];
      end
    end
  end

  // Status: in use now = kept after the last cycle's releases + the last cycle's grant
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      in_use_eff_q <= '0;
      gnt_w_q      <= '0;
    end else begin
      in_use_eff_q <= in_use_eff;
      gnt_w_q      <= gnt_w_d;
    end
  end

  logic [SUM_W:0] in_use_now;

  assign in_use_now = (SUM_W + 1)'(in_use_eff_q) + (SUM_W + 1)'(gnt_w_q);
  assign in_use_o   = BUDGET_W'(in_use_now);
  assign gnt_o      = gnt_q;
  assign cfg_err_o  = cfg_err_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
`ifdef ARP_CHECKERS
  // Exceptions to the budget invariant: a lone grant above the budget is held, or software has
  // lowered the budget below the weights already held (no grant is given until they fit). The
  // flag of a grant above the budget follows that grant (older or newer of the domain's two), so
  // a release of the other grant does not clear it.
  logic [  NUM_PD-1:0] over_old_q;  // the domain's older (or only) grant was above the budget
  logic [  NUM_PD-1:0] over_new_q;  // the domain's newer grant was above the budget
  logic [  NUM_PD-1:0] over_old_d;
  logic [  NUM_PD-1:0] over_new_d;
  logic [  NUM_PD-1:0] over_held_q;
  logic [BUDGET_W-1:0] budget_prev_q;
  logic                budget_drop_q;
  logic                budget_fell;

  assign budget_fell = (budget_i < budget_prev_q);
  assign over_held_q = over_old_q | over_new_q;

  always_comb begin
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      over_old_d[d] = rel_v[d] ? over_new_q[d] : over_old_q[d];
      over_new_d[d] = rel_v[d] ? 1'b0 : over_new_q[d];
      if (gnt_d[d]) begin
        if (held_after[d] == H_NONE) begin
          over_old_d[d] = over_gnt[d];
        end else begin
          over_new_d[d] = over_gnt[d];
        end
      end
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      over_old_q    <= '0;
      over_new_q    <= '0;
      budget_prev_q <= '0;
      budget_drop_q <= 1'b0;
    end else begin
      over_old_q    <= over_old_d;
      over_new_q    <= over_new_d;
      budget_prev_q <= budget_i;
      budget_drop_q <= budget_fell || (budget_drop_q && (in_use_now > (SUM_W + 1)'(budget_i)));
    end
  end
`endif

  // Budget invariant (single expression, read by the formal flow)
  `ARP_ASSERT_EXPR(
      a_in_use_le_budget,
      (in_use_now <= (SUM_W + 1)'(budget_i)) || (over_held_q != '0) || budget_fell || budget_drop_q,
      aon_clk_i, aon_rst_ni)
  // At most one grant per cycle
  `ARP_ASSERT_EXPR(a_gnt_onehot0, `ARP_ONEHOT0(gnt_q), aon_clk_i, aon_rst_ni)
  // A grant goes only to a domain that requests (the request is still high in the pulse cycle)
  `ARP_ASSERT_EXPR(a_gnt_to_req, (gnt_q & ~req_v) == '0, aon_clk_i, aon_rst_ni)
  // No grant to a domain that would then hold more than two
  `ARP_ASSERT_EXPR(a_gnt_not_two, (gnt_d & ~waiting) == '0, aon_clk_i, aon_rst_ni)
  // A second request is granted only when no first request waits
  `ARP_ASSERT_EXPR(a_second_last, ((gnt_d & wait_second) == '0) || !any_first, aon_clk_i,
                   aon_rst_ni)
  // The in-use sum fits its status field
  if (SUM_W + 1 > BUDGET_W) begin : g_width_assert
    `ARP_ASSERT_EXPR(a_in_use_width, (in_use_now >> BUDGET_W) == '0, aon_clk_i, aon_rst_ni)
  end
  // Requester protocol: release only a held weight
  `ARP_ASSERT_EXPR(a_rel_held, (rel_v & ~holding) == '0, aon_clk_i, aon_rst_ni)

  for (genvar d = 0; d < NUM_PD; d++) begin : g_req_asserts
    // Requester protocol: the request stays until the grant and falls in the cycle after it
    `ARP_ASSERT(a_req_until_gnt, waiting[d] |=> req_v[d], aon_clk_i, aon_rst_ni)
    `ARP_ASSERT(a_req_drops, gnt_q[d] |=> !req_v[d], aon_clk_i, aon_rst_ni)
    // Requester protocol: a domain holding two requests only in a cycle that releases one
    `ARP_ASSERT_EXPR(a_req_two, !(req_v[d] && !gnt_q[d] && held_q[d] == H_TWO) || rel_v[d],
                     aon_clk_i, aon_rst_ni)
    `ARP_ASSERT_EXPR(a_held_enc, held_q[d] != 2'd3, aon_clk_i, aon_rst_ni)
    // Kind of a waiting request stable until the grant
    `ARP_ASSERT(a_kind_stable, waiting[d] && !gnt_d[d] |=> $stable(req_i[d].ram), aon_clk_i,
                aon_rst_ni)
  end

  `ARP_ASSERT_KNOWN(a_gnt_known, gnt_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_in_use_known, in_use_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_cfg_err_known, cfg_err_o, aon_clk_i, aon_rst_ni)

endmodule
