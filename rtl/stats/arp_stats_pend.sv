// One power domain's pending counters, transition length and longest transitions (arp_stats).
// Function : thirteen pending counters, one per RAM counter (residency of each state class,
//            entries into each class, DENIED, ABORTED and FAULT results): the counts since the
//            domain's last flush issue. A flush issue (take_i) restarts them with the counts of its
//            own cycle; a clear (clr_i) sets them to zero and drops the counts of its cycle. The
//            transition length counts the busy cycles of the transition in progress in every
//            cycle; at a transition's end in a counted cycle the longest up or down value takes
//            its length if it is longer.
// Latency  : the counts of cycle t show in cycle t + 1; pend_o and the longest values are flops.
// Handshake: none.
module arp_stats_pend
  import arp_pkg::*;
  import arp_stats_pkg::*;
#(
    parameter int unsigned PEND_W = 5
) (
    // Always-on clock and reset
    input  logic                                    aon_clk_i,
    input  logic                                    aon_rst_ni,
    // Registered inputs of the domain, counted cycle, clear, flush issue of the domain
    input  arp_st_in_t                              in_i,
    input  logic                                    cnt_i,
    input  logic                                    clr_i,
    input  logic                                    take_i,
    // Pending counts (index: counter 0 to 12)
    output logic       [ST_NUM_RAM-1:0][PEND_W-1:0] pend_o,
    // Longest transitions up and down
    output logic       [ ST_LONG_W-1:0]             long_up_o,
    output logic       [ ST_LONG_W-1:0]             long_dn_o,
    // A pending counter would pass its maximum in this cycle (never: the proof's property)
    output logic                                    ovf_o
);

  `include "arp_assert.svh"

  if (PEND_W < 2 || PEND_W > 16) begin : g_chk_pend_w
    $error("arp_stats_pend: PEND_W must be 2 to 16");
  end

  localparam logic [ST_LONG_W-1:0] LONG_MAX = '1;

  // ----------------------------------------------------------------------------------------------
  // Pending counters
  // ----------------------------------------------------------------------------------------------
  logic [ST_NUM_RAM-1:0]             inc;  // counts of this cycle
  logic [ST_NUM_RAM-1:0][PEND_W-1:0] pend_q;
  logic [ST_NUM_RAM-1:0][PEND_W-1:0] pend_d;
  logic [ST_NUM_RAM-1:0]             at_max;
  logic                              cnt;  // a counted cycle whose counts are kept

  assign cnt = cnt_i && !clr_i;

  always_comb begin : p_inc
    for (int unsigned c = 0; c < ST_NUM_CLS; c++) begin
      inc[ST_I_RES+c] = cnt && (in_i.cls == arp_en_cls_e'(c));
      inc[ST_I_ENT+c] = cnt && in_i.entry && (in_i.cls == arp_en_cls_e'(c));
    end
    inc[ST_I_DENIED]  = cnt && in_i.denied;
    inc[ST_I_ABORTED] = cnt && in_i.aborted;
    inc[ST_I_FAULT]   = cnt && in_i.fault;
  end

  // A clear drops every pending count; an issue hands them to the flush: both restart the
  // counters with this cycle's counts (none in the cycle of a clear)
  always_comb begin : p_pend
    for (int unsigned i = 0; i < ST_NUM_RAM; i++) begin
      pend_d[i] = ((clr_i || take_i) ? '0 : pend_q[i]) + PEND_W'(inc[i]);
      at_max[i] = inc[i] && !(clr_i || take_i) && (pend_q[i] == '1);
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend_d;
    end
  end

  assign pend_o = pend_q;
  assign ovf_o  = |at_max;

  // ----------------------------------------------------------------------------------------------
  // Transition length and direction (every cycle), longest values (counted cycles)
  // ----------------------------------------------------------------------------------------------
  logic [ST_LONG_W-1:0] dur_q;  // busy cycles of the transition, before this cycle
  logic [ST_LONG_W-1:0] dur_d;
  logic                 up_q;  // the transition in progress (or the last one) goes up
  logic                 up_d;
  logic                 xend;  // a transition of dur_q cycles ended in the cycle before
  logic [ST_LONG_W-1:0] long_up_q;
  logic [ST_LONG_W-1:0] long_up_d;
  logic [ST_LONG_W-1:0] long_dn_q;
  logic [ST_LONG_W-1:0] long_dn_d;

  always_comb begin : p_dur
    if (!in_i.busy) dur_d = '0;
    else if (dur_q == LONG_MAX) dur_d = LONG_MAX;
    else dur_d = dur_q + 1'b1;
    // The direction is taken in the transition's first cycle
    up_d = (in_i.busy && (dur_q == '0)) ? in_i.up : up_q;
    xend = !in_i.busy && (dur_q != '0);
  end

  always_comb begin : p_long
    long_up_d = long_up_q;
    long_dn_d = long_dn_q;
    if (clr_i) begin
      long_up_d = '0;
      long_dn_d = '0;
    end else if (cnt && xend) begin
      if (up_q && (dur_q > long_up_q)) long_up_d = dur_q;
      if (!up_q && (dur_q > long_dn_q)) long_dn_d = dur_q;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      dur_q     <= '0;
      up_q      <= 1'b0;
      long_up_q <= '0;
      long_dn_q <= '0;
    end else begin
      dur_q     <= dur_d;
      up_q      <= up_d;
      long_up_q <= long_up_d;
      long_dn_q <= long_dn_d;
    end
  end

  assign long_up_o = long_up_q;
  assign long_dn_o = long_dn_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // No pending counter passes its maximum (proved for the configurations' bound, dv/formal)
  `ARP_ASSERT_EXPR(a_no_ovf, !ovf_o, aon_clk_i, aon_rst_ni)
  // The residency counts of a cycle go to one class
  `ARP_ASSERT_EXPR(a_one_class, `ARP_ONEHOT0(inc[ST_NUM_CLS-1:0]), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {pend_o, long_up_o, long_dn_o}, aon_clk_i, aon_rst_ni)

endmodule
