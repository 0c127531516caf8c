// Integer clock divider of one output clock (ratio 1 to 16, changeable while running).
// Function : every flop here is on clk_i (the source mux output), rising edge. Ratio N > 1: a
//            3-bit phase counter with registered compares drives div_q, high for floor(N/2) and
//            low for ceil(N/2) source cycles. Ratio 1: div_q stays low and clk_i passes through
//            an integrated clock gate enabled by the bypass flag. clk_o = bypass clock OR div_q.
//            A new ratio is taken only at an output period boundary (the rising edge that ends a
//            low phase), so every output phase is a whole phase of the old or the new setting.
//            hold_ni (asserted only while clk_i is stopped) resets the phase state to ratio 16 at
//            the start of a low phase; power-on reset (rst_ni) starts in bypass (ratio 1) three
//            edges after its release, unless forced_i (a forced release happened before clk_i
//            ever ran) says the divider must start from the hold state instead. thr_i (droop
//            throttle) doubles the ratio last taken (at most 16), applied as any ratio change.
// Latency  : a pending ratio applies at the next period boundary: at most N old source cycles
//            after cfg_valid_i, N the ratio in use (twice the ratio taken while throttled; N + 1
//            when going to ratio 1, decided one cycle early); after a hold, 8 source cycles after
//            its release at the earliest.
// Handshake: cfg_valid_i / cfg_ready_o valid/ready; cfg_ready_o is high in the cycle that applies
//            the ratio, and applied_tgl_o flips at that edge (completion seen by aon). No ratio
//            is taken while held; the toggle keeps its value through a hold. out_low_o: the
//            divided level after this edge is low (every edge in bypass), for the output gate.
module arp_clk_div
  import arp_pkg::*;
(
    // Source mux output clock and its resets (both released synchronously to clk_i): power-on
    // reset, and the hold (power-on reset or a forced source release) of the phase state
    input  logic             clk_i,
    input  logic             rst_ni,         // also sampled by assertions (disable)
    input  logic             hold_ni,        // also sampled by assertions (disable)
    // A forced source release has happened since power-on reset (aon_clk level, synchronized
    // here; read only at the end of the power-on settling, see below)
    input  logic             forced_i,
    // Droop throttle (level on clk_i: built from synchronizer flops of clk_i)
    input  logic             thr_i,
    // New ratio minus one (valid/ready, from the configuration crossing)
    input  logic             cfg_valid_i,
    output logic             cfg_ready_o,
    input  logic [DIV_W-1:0] cfg_div_m1_i,
    // Completion: flips once per applied ratio
    output logic             applied_tgl_o,
    // The divided level is low after this edge: clk_o does not rise at it (bypass: every edge)
    output logic             out_low_o,
    // Divided clock (before the output gate)
    output logic             clk_o
);

  `include "arp_assert.svh"

  localparam int unsigned PH_W = DIV_W - 1;  // phase length minus one, 0 to 7

  if (DIV_W != 4) begin : g_chk_1
    $error("arp_clk_div: the phase counter assumes ratios 1 to 16 (DIV_W = 4)");
  end

  // ----------------------------------------------------------------------------------------------
  // Registers (all on the rising edge of clk_i). Two reset groups:
  // - phase state (hold_ni: power-on reset or a forced source release): ratio 16 at the start
  //   of a low phase. A ratio-16 phase on any source is at least as long as every phase of any
  //   setting on that source, so the first phases after a forced switch cannot be runts.
  // - bypass flag, settling shift and completion toggle (rst_ni: power-on reset only): after
  //   power-on the divider is in bypass (ratio 1, the ratio the aon side assumes), and the
  //   toggle keeps the aon side's count of applied ratios through a hold.
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned SETTLE = 3;  // power-on edges before the bypass may be in force

  logic              byp_q;  // ratio 1 flag (power-on group); the bypass in force is byp
  logic              byp_d;
  logic              byp;  // bypass in force
  logic [SETTLE-1:0] set_q;  // power-on group: shift of ones, edges since its release
  logic              settled;  // power-on settling over: the bypass may be in force
  logic              decide;  // last settling edge: the power-on bypass is kept or dropped
  logic              forced_sync;  // forced_i synchronized (valid from the second edge)
  logic              run_q;  // phase state group: at least one edge since its reset
  logic              div_q;  // divided clock level in divided mode, low in bypass
  logic              div_d;
  logic [  PH_W-1:0] cnt_q;  // source cycles left in the current phase, minus one
  logic [  PH_W-1:0] cnt_d;
  logic              tc_q;  // registered compare: cnt_q == 0 (phase ends at the next edge)
  logic              one_q;  // registered compare: cnt_q == 1
  logic [  PH_W-1:0] hm1_q;  // high phase length minus one of the ratio in use
  logic [  PH_W-1:0] lm1_q;  // low phase length minus one of the ratio in use
  logic              lm1_zero_q;  // registered compare: lm1_q == 0
  logic              tgl_q;  // completion toggle
  logic              load_ratio;  // take the new phase lengths

  // Power-on settling. The phase state may leave reset one edge after the power-on group (two
  // synchronizers on the same release), so the bypass waits SETTLE edges, with the output low
  // (div_q is low in the phase state's reset state and no change point is reached in that
  // time). At the last settling edge the power-on bypass is dropped if a forced release
  // happened before clk_i ever ran (the old source never ran since power-on reset, and the
  // forced switch brought the first edges): the divider then starts from the hold state, as
  // after any forced switch, instead of at ratio 1 on the new source. forced_sync holds the
  // value of forced_i at the first edge, which the aon side set before the new source was
  // selected. Later forced releases leave the power-on group alone: only its reset (power-on)
  // starts a settling.
  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_forced_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (forced_i),
      .q_o   (forced_sync)
  );

  assign settled = set_q[SETTLE-1];
  assign decide  = set_q[SETTLE-2] && !settled;

  // A hold clears run_q at once, so the bypass ends asynchronously, with clk_i stopped; byp_q
  // itself clears at the next edge.
  assign byp     = byp_q && settled && run_q;

  // ----------------------------------------------------------------------------------------------
  // Ratio wanted (cfg_div_m1_i is a register held stable while cfg_valid_i is high): the offered
  // ratio N, else the last one taken; throttled, its doubled form T(N) = min(2N, 16), whose
  // phases are min(N, 8) cycles each. A throttle change is applied as a ratio change (pend_thr),
  // only with the last ratio known (base_vld_q: not after a hold until a ratio is taken again)
  // and after the power-on settling.
  // ----------------------------------------------------------------------------------------------
  logic [DIV_W-1:0] base_m1_q;  // power-on group: ratio minus one last taken
  logic             base_vld_q;  // power-on group: base_m1_q is the ratio the aon side sent
  logic [DIV_W-1:0] req_m1;  // ratio minus one wanted, before the throttle
  logic             new_byp;  // ratio wanted is 1
  logic [ PH_W-1:0] new_hm1;  // high phase length minus one of the ratio wanted
  logic [ PH_W-1:0] new_lm1;  // low phase length minus one of the ratio wanted
  logic             differs;  // the ratio wanted is not the one in use
  logic             pend_thr;  // a throttle change to apply
  logic             pend;  // a ratio to apply: offered, or a throttle change

  always_comb begin
    req_m1 = cfg_valid_i ? cfg_div_m1_i : base_m1_q;
    if (thr_i) begin
      new_byp = 1'b0;
      new_hm1 = req_m1[DIV_W-1] ? '1 : req_m1[PH_W-1:0];
      new_lm1 = new_hm1;
    end else begin
      new_byp = (req_m1 == '0);
      new_lm1 = req_m1[DIV_W-1:1];
      new_hm1 = req_m1[0] ? req_m1[DIV_W-1:1] : (req_m1[DIV_W-1:1] - PH_W'(1));
    end
    differs  = byp ? !new_byp : (new_byp || (new_hm1 != hm1_q) || (new_lm1 != lm1_q));
    pend_thr = base_vld_q && settled && differs;
    pend     = cfg_valid_i || pend_thr;
  end

  // ----------------------------------------------------------------------------------------------
  // Change points
  // ----------------------------------------------------------------------------------------------
  logic boundary;  // divided mode: this edge ends a low phase (a period boundary)
  logic enter_last_low;  // divided mode: this edge starts the last low cycle of the period
  logic apply_div;  // take a new ratio N > 1 at this edge
  logic apply_byp;  // take ratio 1 at this edge (effective at the next edge, a boundary)

  // In the hold state (counter at the top of a low phase) neither change point is reached, so
  // no ratio is taken while held.
  always_comb begin
    boundary       = !byp && !div_q && tc_q;
    enter_last_low = !byp && ((div_q && tc_q && lm1_zero_q) || (!div_q && !tc_q && one_q));
    apply_div      = pend && !new_byp && (byp || boundary);
    apply_byp      = pend && new_byp && (byp || enter_last_low);
    load_ratio     = apply_div;
    cfg_ready_o    = cfg_valid_i && (apply_div || apply_byp);
  end

  // ----------------------------------------------------------------------------------------------
  // Phase counter and divided level
  // ----------------------------------------------------------------------------------------------
  always_comb begin
    // Settling: byp_q keeps its power-on value, dropped at the last edge after a forced release.
    // Once settled the bypass flag follows the bypass in force (a hold clears it).
    byp_d = settled ? byp : (byp_q && !(decide && forced_sync));
    div_d = div_q;
    cnt_d = cnt_q;
    if (byp) begin
      // Bypass: every edge is a boundary. Leaving it: one more bypass period (whose low half
      // the gate now blanks), then the next edge is a divided boundary (cnt 0, level low).
      div_d = 1'b0;
      cnt_d = '0;
      if (apply_div) byp_d = 1'b0;
    end else begin
      if (!tc_q) begin
        cnt_d = cnt_q - PH_W'(1);
      end else if (div_q) begin
        div_d = 1'b0;  // high phase ends
        cnt_d = lm1_q;
      end else begin
        div_d = 1'b1;  // low phase ends: period boundary, next period starts high
        cnt_d = apply_div ? new_hm1 : hm1_q;
      end
      // Going to ratio 1: decided at the start of the last low cycle, so the bypass gate is
      // open during that cycle's low half and its first pulse starts at the boundary edge.
      if (apply_byp) byp_d = 1'b1;
    end
  end

  // Power-on group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byp_q <= 1'b1;
      set_q <= '0;
      tgl_q <= 1'b0;
    end else begin
      byp_q <= byp_d;
      set_q <= {set_q[SETTLE-2:0], 1'b1};
      tgl_q <= tgl_q ^ cfg_ready_o;
    end
  end

  // Last ratio taken (power-on: ratio 1, the bypass) and whether it is the ratio in use: not
  // after a power-on start from the hold state or a hold (the first edge after a hold's release
  // still has run_q low), until the aon side sends the ratio again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_m1_q  <= '0;
      base_vld_q <= 1'b1;
    end else begin
      if (cfg_ready_o) base_m1_q <= cfg_div_m1_i;
      if (decide && forced_sync) base_vld_q <= 1'b0;
      else if (settled && !run_q) base_vld_q <= 1'b0;
      else if (cfg_ready_o) base_vld_q <= 1'b1;
    end
  end

  // Phase state group: reset state is ratio 16 at the start of a low phase (8 cycles left)
  always_ff @(posedge clk_i or negedge hold_ni) begin
    if (!hold_ni) begin
      run_q <= 1'b0;
      div_q <= 1'b0;
      cnt_q <= '1;
      tc_q  <= 1'b0;
      one_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      div_q <= div_d;
      cnt_q <= cnt_d;
      tc_q  <= (cnt_d == '0);
      one_q <= (cnt_d == PH_W'(1));
    end
  end

  always_ff @(posedge clk_i or negedge hold_ni) begin
    if (!hold_ni) begin
      hm1_q      <= '1;
      lm1_q      <= '1;
      lm1_zero_q <= 1'b0;
    end else if (load_ratio) begin
      hm1_q      <= new_hm1;
      lm1_q      <= new_lm1;
      lm1_zero_q <= (new_lm1 == '0);
    end
  end

  assign applied_tgl_o = tgl_q;
  assign out_low_o     = !div_d;

  // ----------------------------------------------------------------------------------------------
  // Output: bypass gate (its latch takes the enable only while clk_i is low) OR the divided
  // level. In bypass div_q is low; in divided mode the bypass gate is closed. The enable is a
  // combination of flops of clk_i, settled before the next falling edge; its one asynchronous
  // change (run_q cleared by a hold) happens while clk_i is stopped. Test enable of the bypass
  // gate is tied low: in test the ratio in use still selects the path.
  // ----------------------------------------------------------------------------------------------
  logic byp_clk;

  arp_clk_gate u_byp_gate (
      .clk_i    (clk_i),
      .en_i     (byp),
      .test_en_i(1'b0),
      .clk_o    (byp_clk)
  );

  assign clk_o = byp_clk | div_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // A ratio is taken only while offered.
  `ARP_ASSERT(a_ready_valid, !cfg_ready_o || cfg_valid_i, clk_i, rst_ni)
  // The divided level is low in bypass, so the OR never sees both paths active.
  `ARP_ASSERT(a_byp_div_low, !byp || !div_q, clk_i, rst_ni)
  // Bypass is left or entered only with the divided level low from that edge on (the bypass gate
  // passes its first or last pulse only in a low phase of div_q).
  `ARP_ASSERT(a_byp_change_low, byp != $past(byp) |-> !div_q, clk_i, rst_ni)
  // The registered compares match the counter.
  `ARP_ASSERT(a_tc_match, tc_q == (cnt_q == '0), clk_i, hold_ni)
  `ARP_ASSERT(a_one_match, one_q == (cnt_q == PH_W'(1)), clk_i, hold_ni)
  // The counter never exceeds the phase it counts.
  `ARP_ASSERT(a_cnt_range, byp || (cnt_q <= (div_q ? hm1_q : lm1_q)), clk_i, hold_ni)
  // No ratio is taken in the hold state.
  `ARP_ASSERT(a_no_apply_held, !run_q |-> !cfg_ready_o || byp, clk_i, rst_ni)
  // No ratio is taken and no bypass pulse passes while the power-on group settles.
  `ARP_ASSERT(a_settle_quiet, !settled |-> !cfg_ready_o && !byp && !div_q, clk_i, rst_ni)
  `ARP_ASSERT_KNOWN(a_div_known, {byp, div_q, cnt_q}, clk_i, rst_ni)

endmodule
