// Inrush arbiter, shared by every switch sequencer.
// Function : grants switch segments' weights against a programmable budget, several per cycle
//            and at most one per domain: the candidates are ordered (first requests before second
//            ones, latency-critical first, round robin within a class) and every candidate whose
//            weight, added to those of the candidates before it, fits the slack (budget less the
//            weights kept after this cycle's releases) is granted. When the first candidate does
//            not fit, the first one that fits alone is granted alone. Ageing: once a first
//            request has waited age_i cycles, only the oldest aged requests are candidates. A
//            weight above the budget is granted alone, when nothing is kept, with a cfg_err_o
//            pulse. Held weights are sampled at the grant.
// Latency  : request to grant pulse one aon_clk cycle (decision in the request cycle, grant flop).
// Handshake: per domain (arp_arb_req_t): req level until the grant pulse, low in the cycle after
//            it; each weight is held from its grant until a rel pulse releases it, oldest first;
//            rel and req may share a cycle. At most two grants held per domain.
// Timing   : two parallel branches meet at one compare per domain: rel -> sum of the weights kept
//            (balanced tree) -> slack; and req -> candidate lanes -> log-depth prefix sums and
//            balanced offset trees -> the candidate's sum in the order. Then the grant flops and
//            the held-weight registers. The in-use status is the tree sum of the held weights.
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
  // Order: candidates, lanes, round-robin rotation
  // ----------------------------------------------------------------------------------------------
  // The order is first requests before second ones, latency-critical before the others, and
  // within each of these four lanes the class's round-robin order: indices above the class's
  // last winner ascending, then the others ascending.
  localparam int unsigned NLANE = 4;  // lanes of the order
  localparam int unsigned LANE_W = 2;  // lane index: {second request, other class}
  localparam int unsigned PFX_W = WEIGHT_W + LVL + 1;  // sums of weights, two's complement

  logic [NUM_PD-1:0]             last_lc_q;  // last latency-critical winner (one-hot or zero)
  logic [NUM_PD-1:0]             last_nc_q;  // last winner of the other class
  logic [NUM_PD-1:0]             last_lc_d;
  logic [NUM_PD-1:0]             last_nc_d;
  logic [NUM_PD-1:0]             above_lc;  // index above the latency-critical last winner
  logic [NUM_PD-1:0]             above_nc;  // index above the other class's last winner
  logic [NUM_PD-1:0]             above;  // index above its own class's last winner
  logic [NUM_PD-1:0]             cand;  // candidates of the prefix rule
  logic [NUM_PD-1:0][LANE_W-1:0] lane;  // lane of each domain's request

  // Exclusive prefix OR: bit i is the OR of x[j] for j < i, in log2(NUM_PD) levels.
  function automatic logic [NUM_PD-1:0] prefix_or_excl(logic [NUM_PD-1:0] x);
    logic [NUM_PD-1:0] p;
    p = x << 1;
    for (int unsigned s = 1; s < NUM_PD; s = s * 2) begin
      p = p | (p << s);
    end
    return p;
  endfunction

  // Exclusive suffix OR: bit i is the OR of x[j] for j > i, in log2(NUM_PD) levels.
  function automatic logic [NUM_PD-1:0] suffix_or_excl(logic [NUM_PD-1:0] x);
    logic [NUM_PD-1:0] p;
    p = x >> 1;
    for (int unsigned s = 1; s < NUM_PD; s = s * 2) begin
      p = p | (p >> s);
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

  // Round robin, the other end: the set bit that comes last in the order from the last winner,
  // the highest at or below it, else the highest.
  function automatic logic [NUM_PD-1:0] rr_last(logic [NUM_PD-1:0] set, logic [NUM_PD-1:0] last);
    logic [NUM_PD-1:0] lo;
    logic [NUM_PD-1:0] from;
    lo   = set & ~prefix_or_excl(last);
    from = (lo != '0) ? lo : set;
    return from & ~suffix_or_excl(from);
  endfunction

  // While a first request is aged only the oldest aged ones are candidates (every one of them a
  // first request); otherwise every waiting request is.
  assign cand     = any_aged ? oldest_aged : waiting;
  assign above_lc = prefix_or_excl(last_lc_q);
  assign above_nc = prefix_or_excl(last_nc_q);

  always_comb begin
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      lane[d]  = {!first[d], !lat_crit_i[d]};
      above[d] = lat_crit_i[d] ? above_lc[d] : above_nc[d];
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Prefix rule: the sum of the weights up to each candidate in the order
  // ----------------------------------------------------------------------------------------------
  // For candidate i of lane g, with L the inclusive prefix sum of the lane's weights by index:
  //   i above the last winner:     S(i) = B(g) - P(g) + L(i)
  //   i at or below the winner:    S(i) = B(g) + A(g) + L(i)
  // B(g): the weights of the lanes before g; P(g) and A(g): those of lane g at or below the last
  // winner and above it. Both offsets are balanced trees of signed leaves, in parallel with the
  // lane prefix sums; sums wrap in PFX_W bits, and S(i) itself fits.
  logic [NLANE-1:0][NUM_PD-1:0][PFX_W-1:0] lane_w;  // candidate weights per lane, zero elsewhere
  logic [NLANE-1:0][NUM_PD-1:0][PFX_W-1:0] lane_pfx;  // inclusive prefix sums per lane
  logic [NLANE-1:0][1:0][NUM_PD-1:0][PFX_W-1:0] off_leaf;  // [g][above][j]
  logic [NLANE-1:0][1:0][PFX_W-1:0] off;  // [g][above]: the offset of lane g
  logic [NUM_PD-1:0][PFX_W-1:0] pfx_sum;  // S(i)
  logic [NUM_PD-1:0] pre_gnt;  // granted by the prefix rule
  logic pre_any;

  // Sklansky prefix sum: log2(NUM_PD) levels; at level s every element with index bit s set adds
  // the last element of the block below it, which that level does not change.
  function automatic logic [NUM_PD-1:0][PFX_W-1:0] prefix_sum(logic [NUM_PD-1:0][PFX_W-1:0] x);
    logic [NUM_PD-1:0][PFX_W-1:0] p;
    p = x;
    for (int unsigned s = 0; s < LVL; s++) begin
      for (int unsigned i = 0; i < NUM_PD; i++) begin
        if (((i >> s) & 1) == 1) begin
          p[i] = p[i] + p[((i>>s)<<s)-1];
        end
      end
    end
    return p;
  endfunction

  // Balanced sum of NUM_PD values: LVL adder levels.
  function automatic logic [PFX_W-1:0] tree_sum(logic [NUM_PD-1:0][PFX_W-1:0] x);
    logic [LVL:0][NP2-1:0][PFX_W-1:0] t;
    t = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      t[0][d] = x[d];
    end
    for (int unsigned l = 0; l < LVL; l++) begin
      for (int unsigned i = 0; i < (NP2 >> (l + 1)); i++) begin
        t[l+1][i] = t[l][2*i] + t[l][2*i+1];
      end
    end
    return t[LVL][0];
  endfunction

  always_comb begin
    for (int unsigned g = 0; g < NLANE; g++) begin
      for (int unsigned j = 0; j < NUM_PD; j++) begin
        lane_w[g][j] = (cand[j] && (lane[j] == LANE_W'(g))) ? PFX_W'(weight[j]) : '0;
      end
    end
  end

  // Offset leaves of lane g: +w for a candidate of an earlier lane; for one of lane g, -w at or
  // below the winner (the entries of L(i) that come after i) or +w above it (the entries before).
  always_comb begin
    for (int unsigned g = 0; g < NLANE; g++) begin
      for (int unsigned j = 0; j < NUM_PD; j++) begin
        off_leaf[g][1][j] = '0;
        off_leaf[g][0][j] = '0;
        if (cand[j] && (lane[j] < LANE_W'(g))) begin
          off_leaf[g][1][j] = PFX_W'(weight[j]);
          off_leaf[g][0][j] = PFX_W'(weight[j]);
        end else if (cand[j] && (lane[j] == LANE_W'(g))) begin
          off_leaf[g][1][j] = above[j] ? '0 : -PFX_W'(weight[j]);
          off_leaf[g][0][j] = above[j] ? PFX_W'(weight[j]) : '0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NLANE; g++) begin
      lane_pfx[g] = prefix_sum(lane_w[g]);
      off[g][1]   = tree_sum(off_leaf[g][1]);
      off[g][0]   = tree_sum(off_leaf[g][0]);
    end
  end

  // One compare per domain: S(i) is not negative, so a negative slack grants nothing.
  always_comb begin
    for (int unsigned i = 0; i < NUM_PD; i++) begin
      pfx_sum[i] = lane_pfx[lane[i]][i] + off[lane[i]][above[i]];
      pre_gnt[i] = cand[i] && !slack[CMP_W-1] && ($signed(CMP_W'(pfx_sum[i])) <= slack);
    end
  end

  assign pre_any = (pre_gnt != '0);

  // ----------------------------------------------------------------------------------------------
  // Fallback: the first candidate that fits alone, when the first in the order does not fit
  // ----------------------------------------------------------------------------------------------
  // While a request is aged the pick is the first oldest aged one, granted only if it fits (with
  // nothing kept: a weight above the budget). Otherwise the pick is the first waiting first
  // request that fits, or, when no first request waits, the first second request that fits.
  logic              any_first;
  logic [NUM_PD-1:0] fb_cand;
  logic [NUM_PD-1:0] fb_cand_lc;
  logic [NUM_PD-1:0] fb_pick_lc;  // first latency-critical candidate
  logic [NUM_PD-1:0] fb_pick_nc;  // first candidate of the other class (none latency-critical)
  logic [NUM_PD-1:0] fb_pick;
  logic [NUM_PD-1:0] fb_gnt;
  logic [NUM_PD-1:0] over_gnt;

  assign any_first = (wait_first != '0);
  assign fb_cand = any_aged ? oldest_aged : (any_first ? (wait_first & fit) : (wait_second & fit));
  assign fb_cand_lc = fb_cand & lat_crit_i;
  assign fb_pick_lc = rr_pick(fb_cand_lc, last_lc_q);
  assign fb_pick_nc = rr_pick(fb_cand, last_nc_q);
  assign fb_pick = (fb_cand_lc != '0) ? fb_pick_lc : fb_pick_nc;
  assign fb_gnt = fb_pick & fit;

  assign gnt_d = pre_any ? pre_gnt : fb_gnt;
  assign over_gnt = gnt_d & over;

  // Each class's last winner: its granted domain that comes last in the class's order.
  logic [NUM_PD-1:0] gnt_lc;  // granted, latency-critical
  logic [NUM_PD-1:0] gnt_nc;  // granted, the other class

  assign gnt_lc    = gnt_d & lat_crit_i;
  assign gnt_nc    = gnt_d & ~lat_crit_i;
  assign last_lc_d = (gnt_lc != '0) ? rr_last(gnt_lc, last_lc_q) : last_lc_q;
  assign last_nc_d = (gnt_nc != '0) ? rr_last(gnt_nc, last_nc_q) : last_nc_q;

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  logic cfg_err_q;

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
      last_lc_q <= last_lc_d;
      last_nc_q <= last_nc_d;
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

  // Status: the weights held now, a balanced tree of the held-weight registers
  logic [  LVL:0][NP2-1:0][SUM_W-1:0] held_tree;
  logic [SUM_W:0]                     in_use_now;

  always_comb begin
    held_tree = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      held_tree[0][d] = SUM_W'(sum_w_q[d]);
    end
    for (int unsigned l = 0; l < LVL; l++) begin
      for (int unsigned i = 0; i < (NP2 >> (l + 1)); i++) begin
        held_tree[l+1][i] = held_tree[l][2*i] + held_tree[l][2*i+1];
      end
    end
  end

  assign in_use_now = (SUM_W + 1)'(held_tree[LVL][0]);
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

  // The weights granted in the decision cycle, summed apart from the prefix sums
  logic [SUM_W-1:0] gnt_sum;

  always_comb begin
    gnt_sum = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      gnt_sum = gnt_sum + (gnt_d[d] ? SUM_W'(weight[d]) : '0);
    end
  end

  // A waiting request fits alone, and no request is aged: a grant must be given
  logic fit_waits;

  assign fit_waits = !any_aged &&
                     (any_first ? ((wait_first & fit) != '0) : ((wait_second & fit) != '0));
`endif

  // Budget invariant (single expression, read by the formal flow)
  `ARP_ASSERT_EXPR(
      a_in_use_le_budget,
      (in_use_now <= (SUM_W + 1)'(budget_i)) || (over_held_q != '0) || budget_fell || budget_drop_q,
      aon_clk_i, aon_rst_ni)
  // The weights granted in a cycle together fit the slack, or one grant alone with nothing kept
  `ARP_ASSERT_EXPR(a_gnt_fit, (gnt_d == '0) || (!slack[CMP_W-1] && ($signed(CMP_W'(gnt_sum))
                   <= slack)) || (in_use_zero && `ARP_ONEHOT0(gnt_d)), aon_clk_i, aon_rst_ni)
  // A weight above the budget only alone, with nothing kept
  `ARP_ASSERT_EXPR(a_over_alone, (over_gnt == '0) || (in_use_zero && `ARP_ONEHOT0(gnt_d)),
                   aon_clk_i, aon_rst_ni)
  // While a first request is aged only the oldest aged requests are granted
  `ARP_ASSERT_EXPR(a_gnt_aged, !any_aged || ((gnt_d & ~oldest_aged) == '0), aon_clk_i, aon_rst_ni)
  // No cycle without a grant while a waiting request fits alone and none is aged
  `ARP_ASSERT_EXPR(a_no_bubble, !fit_waits || (gnt_d != '0), aon_clk_i, aon_rst_ni)
  // The last winners are one-hot or zero
  `ARP_ASSERT_EXPR(a_last_onehot0, `ARP_ONEHOT0(last_lc_q) && `ARP_ONEHOT0(last_nc_q), aon_clk_i,
                   aon_rst_ni)
  // A grant goes only to a domain that requests (the request is still high in the pulse cycle)
  `ARP_ASSERT_EXPR(a_gnt_to_req, (gnt_q & ~req_v) == '0, aon_clk_i, aon_rst_ni)
  // No grant to a domain that would then hold more than two
  `ARP_ASSERT_EXPR(a_gnt_not_two, (gnt_d & ~waiting) == '0, aon_clk_i, aon_rst_ni)
  // A second request is granted only when every waiting first request is granted too
  `ARP_ASSERT_EXPR(a_second_last, ((gnt_d & wait_second) == '0) || ((wait_first & ~gnt_d) == '0),
                   aon_clk_i, aon_rst_ni)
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
