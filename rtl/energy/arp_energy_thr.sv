// Budget throttle of one DVFS domain.
// Function : while enabled, windows of 2^w aon_clk cycles follow one another (w, clamped to 4 ..
//            24, sampled at each window's first cycle). The energy of the budget group over a
//            window (the present weights of the group's domains, summed over the window's cycles)
//            is compared with budget * 2^w and release * 2^w: above the budget the throttle cap
//            becomes one point below the lower of the cap and the requested index, never below
//            the floor (event lowered, or at_floor when that does not lower it);
//            below the release level for the programmed number of consecutive windows it rises
//            one point (event raised). Disabled: cap NUM_OPP - 1, release count 0, no window.
// Latency  : the group sum is registered after its first two adder levels and at its output,
//            so the sum of a window's last cycle U reaches the window energy adder in U + 2; the
//            window energy (sts_o.last) is loaded at the end of U + 2, the decision is made in
//            U + 3 (evt_o valid in that cycle) and the cap, release count and flags show from
//            U + 4.
// Handshake: evt_o bits are valid in the decision cycle only (the register file records them).
module arp_energy_thr
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD  = 3,
    parameter int unsigned NUM_OPP = 4
) (
    // Always-on clock and reset
    input  logic                                      aon_clk_i,
    input  logic                                      aon_rst_ni,
    // Present weights of every power domain
    input  logic            [NUM_PD-1:0][EN_PW_W-1:0] pw_i,
    // DVFS controller's requested index, before any cap (a flop of the controller)
    input  logic            [ OPP_W-1:0]              req_opp_i,
    // Configuration, status and decision events
    input  arp_en_bud_cfg_t                           cfg_i,
    output arp_en_bud_sts_t                           sts_o,
    output arp_en_bud_evt_t                           evt_o
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_energy_thr: NUM_PD out of range");
  end
  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_chk_num_opp
    $error("arp_energy_thr: NUM_OPP out of range");
  end

  localparam int unsigned GRP = 4;  // domains per partial sum
  localparam int unsigned NUM_PART = (NUM_PD + GRP - 1) / GRP;
  localparam int unsigned PART_W = EN_PW_W + 2;  // sum of four present weights
  localparam int unsigned REM_W = EN_WIN_MAX;  // cycles left in a window
  localparam logic [OPP_W-1:0] TOP_OPP = OPP_W'(NUM_OPP - 1);

  // ----------------------------------------------------------------------------------------------
  // Window position (on the cycles of the present weights)
  // ----------------------------------------------------------------------------------------------
  logic                en;
  logic [EN_WIN_W-1:0] w_eff;  // clamped window exponent of the register
  logic                run_q;  // a window is in progress (this cycle is not its first)
  logic [   REM_W-1:0] rem_q;  // cycles of the window after this one (when run_q)
  logic [   REM_W-1:0] rem;
  logic                first;  // first cycle of a window
  logic                last;  // last cycle of a window
  logic [EN_WIN_W-1:0] w_win_q;  // exponent of the window in progress

  assign en = cfg_i.en;

  always_comb begin : p_w_eff
    if (32'(cfg_i.win) < EN_WIN_MIN) w_eff = EN_WIN_W'(EN_WIN_MIN);
    else if (32'(cfg_i.win) > EN_WIN_MAX) w_eff = EN_WIN_W'(EN_WIN_MAX);
    else w_eff = cfg_i.win;
  end

  assign first = en && !run_q;
  assign rem   = first ? REM_W'((1 << w_eff) - 1) : rem_q;
  assign last  = en && (rem == '0);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      run_q <= 1'b0;
      rem_q <= '0;
    end else begin
      run_q <= en && !last;
      rem_q <= (en && !last) ? rem - 1'b1 : '0;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      w_win_q <= EN_WIN_W'(EN_WIN_MIN);
    end else if (first) begin
      w_win_q <= w_eff;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Group sum: masked present weights, partial sums of four domains, then the total
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned NUM_LVL = (NUM_PART <= 1) ? 0 : $clog2(NUM_PART);  // total adder levels
  localparam int unsigned NUM_LEAF = 1 << NUM_LVL;

  logic [NUM_PART-1:0][PART_W-1:0] part_d;
  logic [NUM_PART-1:0][PART_W-1:0] part_q;
  logic [NUM_LVL:0][NUM_LEAF-1:0][EN_SUM_W-1:0] tree;  // balanced adder tree of the total
  logic [EN_SUM_W-1:0] sum_d;
  logic [EN_SUM_W-1:0] sum_q;
  logic f1_q;  // first / last flags with the partial sums
  logic l1_q;
  logic [EN_WIN_W-1:0] w1_q;
  logic f2_q;  // ... and with the total
  logic l2_q;
  logic [EN_WIN_W-1:0] w2_q;

  // Partial sum g: the domains 4g .. 4g + 3 that exist and are in the group, as two adder levels.
  for (genvar g = 0; g < NUM_PART; g++) begin : g_part
    logic [GRP-1:0][PART_W-1:0] m;  // masked present weights

    for (genvar j = 0; j < GRP; j++) begin : g_mask
      if (GRP * g + j < NUM_PD) begin : g_pd
        assign m[j] = cfg_i.group[GRP*g+j] ? PART_W'(pw_i[GRP*g+j]) : '0;
      end else begin : g_none
        assign m[j] = '0;
      end
    end

    assign part_d[g] = (m[0] + m[1]) + (m[2] + m[3]);
  end

  // Total of the registered partial sums.
  for (genvar i = 0; i < NUM_LEAF; i++) begin : g_leaf
    if (i < NUM_PART) begin : g_part
      assign tree[0][i] = EN_SUM_W'(part_q[i]);
    end else begin : g_none
      assign tree[0][i] = '0;
    end
  end

  for (genvar l = 0; l < NUM_LVL; l++) begin : g_lvl
    for (genvar i = 0; i < NUM_LEAF; i++) begin : g_node
      if (i < (NUM_LEAF >> (l + 1))) begin : g_add
        assign tree[l+1][i] = tree[l][2*i] + tree[l][2*i+1];
      end else begin : g_none
        assign tree[l+1][i] = '0;
      end
    end
  end

  assign sum_d = tree[NUM_LVL][0];

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      part_q <= '0;
      sum_q  <= '0;
    end else if (en) begin
      part_q <= part_d;
      sum_q  <= sum_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      f1_q <= 1'b0;
      l1_q <= 1'b0;
      f2_q <= 1'b0;
      l2_q <= 1'b0;
    end else begin
      f1_q <= first;
      l1_q <= last;
      f2_q <= en && f1_q;
      l2_q <= en && l1_q;
    end
  end

  // The exponent travels with the last flag (the next window may start in the following cycle).
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      w1_q <= EN_WIN_W'(EN_WIN_MIN);
      w2_q <= EN_WIN_W'(EN_WIN_MIN);
    end else begin
      if (last) w1_q <= w_win_q;
      if (l1_q) w2_q <= w1_q;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Window energy and the last window's energy
  // ----------------------------------------------------------------------------------------------
  logic [ EN_WE_W-1:0] acc_q;
  logic [ EN_WE_W-1:0] acc_d;
  logic [ EN_WE_W-1:0] last_q;
  logic                dec_q;  // a decision is due in this cycle
  logic [EN_WIN_W-1:0] w3_q;

  assign acc_d = (f2_q ? '0 : acc_q) + EN_WE_W'(sum_q);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      acc_q <= '0;
    end else if (en) begin
      acc_q <= acc_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      last_q <= '0;
      w3_q   <= EN_WIN_W'(EN_WIN_MIN);
    end else if (en && l2_q) begin
      last_q <= acc_d;
      w3_q   <= w2_q;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      dec_q <= 1'b0;
    end else begin
      dec_q <= en && l2_q;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Decision
  // ----------------------------------------------------------------------------------------------
  logic                 dec;  // the decision is made in this cycle
  logic [    OPP_W-1:0] floor_eff;
  logic [EN_NREL_W-1:0] nrel_eff;
  logic [ EN_CMP_W-1:0] bud_sh;
  logic [ EN_CMP_W-1:0] rel_sh;
  logic                 over;
  logic                 under;
  logic                 rise;  // under for the programmed number of windows
  logic [    OPP_W-1:0] cap_q;
  logic [    OPP_W-1:0] cap_d;
  logic [    OPP_W-1:0] cap_x;  // decided cap before the floor
  logic [    OPP_W-1:0] cap_lo;  // min(cap, requested index): the base of a lowering
  logic [    OPP_W-1:0] cap_new;
  logic [EN_NREL_W-1:0] rcnt_q;
  logic [EN_NREL_W-1:0] rcnt_d;
  logic [EN_NREL_W-1:0] rcnt_new;
  logic                 over_q;
  logic                 under_q;

  assign dec       = en && dec_q;
  assign floor_eff = (32'(cfg_i.floor_opp) >= NUM_OPP) ? TOP_OPP : cfg_i.floor_opp;
  assign nrel_eff  = (cfg_i.nrel == '0) ? EN_NREL_W'(1) : cfg_i.nrel;
  assign bud_sh    = EN_CMP_W'(cfg_i.budget) << w3_q;
  assign rel_sh    = EN_CMP_W'(cfg_i.rel_lvl) << w3_q;
  assign over      = EN_CMP_W'(last_q) > bud_sh;
  assign under     = EN_CMP_W'(last_q) < rel_sh;
  assign rise      = !over && under && ((rcnt_q + 1'b1) >= nrel_eff);

  // A lowering starts from the point the domain runs at or asks for, so a domain over budget at
  // a low point is slowed by the first decision (from NUM_OPP - 1 it would take one window per
  // point to reach it).
  assign cap_lo    = (req_opp_i < cap_q) ? req_opp_i : cap_q;

  always_comb begin : p_decide
    cap_x    = cap_q;
    rcnt_new = '0;
    if (over) begin
      cap_x = (cap_lo == '0) ? '0 : cap_lo - 1'b1;
    end else if (rise) begin
      cap_x = (cap_q == TOP_OPP) ? TOP_OPP : cap_q + 1'b1;
    end else if (under) begin
      rcnt_new = rcnt_q + 1'b1;
    end
    cap_new = (cap_x < floor_eff) ? floor_eff : cap_x;
  end

  always_comb begin : p_state_next
    cap_d  = cap_q;
    rcnt_d = rcnt_q;
    if (!en) begin
      cap_d  = TOP_OPP;
      rcnt_d = '0;
    end else if (dec) begin
      cap_d  = cap_new;
      rcnt_d = rcnt_new;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      cap_q   <= TOP_OPP;
      rcnt_q  <= '0;
      over_q  <= 1'b0;
      under_q <= 1'b0;
    end else begin
      cap_q  <= cap_d;
      rcnt_q <= rcnt_d;
      if (dec) begin
        over_q  <= over;
        under_q <= under;
      end
    end
  end

  assign evt_o.lowered  = dec && over && (cap_new < cap_q);
  assign evt_o.at_floor = dec && over && !(cap_new < cap_q);
  assign evt_o.raised   = dec && rise && (cap_new > cap_q);

  assign sts_o.last     = last_q;
  assign sts_o.under    = under_q;
  assign sts_o.over     = over_q;
  assign sts_o.rcnt     = rcnt_q;
  assign sts_o.cap      = cap_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions and cover points
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_cap_range, 32'(cap_q) < NUM_OPP, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_cap_off, !en |=> (cap_q == TOP_OPP && rcnt_q == '0), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_cap_floor, dec |=> (cap_q >= $past(floor_eff)), aon_clk_i, aon_rst_ni)
  // Between decisions the cap holds; a decision drops it to no lower than one point below the
  // lower of the cap and the requested index, and raises it by at most one point or to the floor.
  `ARP_ASSERT(a_cap_hold, en && !dec |=> $stable(cap_q), aon_clk_i, aon_rst_ni)
`ifdef ARP_CHECKERS
  logic [OPP_W:0] cap_w;  // the cap with a bit more, so that the cap plus one fits at 16 points
  logic [OPP_W:0] lo_w;  // min(cap, requested index), as wide

  assign cap_w = {1'b0, cap_q};
  assign lo_w  = {1'b0, cap_lo};

  `ARP_ASSERT(a_cap_step, dec |=> ((cap_w + 1'b1 >= $past(lo_w)) && ((cap_w <= $past(cap_w)
                          + 1'b1) || (cap_q == $past(floor_eff)))), aon_clk_i, aon_rst_ni)
  // An over decision leaves the cap at or below the requested index unless the floor holds it.
  `ARP_ASSERT(a_cap_req, dec && over |=> (cap_w <= $past(lo_w)) || (cap_q == $past(floor_eff)),
              aon_clk_i, aon_rst_ni)
`endif
  `ARP_ASSERT_EXPR(a_evt_onehot, `ARP_ONEHOT0({evt_o.lowered, evt_o.at_floor, evt_o.raised}),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_window_len, !run_q || (32'(rem_q) < (1 << w_win_q)), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_first_not_last, !(first && last), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {sts_o, evt_o}, aon_clk_i, aon_rst_ni)

  `ARP_COVER(c_lowered, evt_o.lowered, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_at_floor, evt_o.at_floor, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_raised, evt_o.raised, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_rise_at_top, dec && rise && (cap_q == TOP_OPP), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_under_count, dec && under && !over && !rise, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_neither, dec && !over && !under, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_abandon, run_q && !en, aon_clk_i, aon_rst_ni)
  // Lowerings from the requested index: below the cap by more than one point, and at point 0.
  `ARP_COVER(c_lower_req, evt_o.lowered && ((32'(cap_q) - 32'(cap_new)) > 1), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_over_req0, dec && over && (req_opp_i == '0), aon_clk_i, aon_rst_ni)

endmodule
