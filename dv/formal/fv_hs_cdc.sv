// Formal wrapper of the handshake CDC (arp_hs_cdc), two clocks, also run in simulation.
// Function : properties of the specification's arp_hs_cdc section (and the two transfers in
//            flight of its microarchitecture) against a model of the ports: the count of words
//            accepted on each side, and one tracked word, the one whose sequence number (mod
//            2^CNT_W) is track_i: its data is captured when accepted and compared when it is
//            presented. In the formal flow the clocks are free inputs (any ratio and phase,
//            multiclock), track_i is constant and both resets start low and are released
//            independently, once.
// Latency  : not checked here (the unit bench of the cell measures it).
// Handshake: source valid/ready, destination valid/ready.
module fv_hs_cdc #(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned DEPTH = 2   // words in flight at most: one held at each end
) (
    // Source clock domain
    input  logic                     src_clk_i,
    input  logic                     src_rst_ni,
    input  logic                     src_valid_i,
    output logic                     src_ready_o,
    input  logic [        WIDTH-1:0] src_data_i,
    // Destination clock domain
    input  logic                     dst_clk_i,
    input  logic                     dst_rst_ni,
    output logic                     dst_valid_o,
    input  logic                     dst_ready_i,
    output logic [        WIDTH-1:0] dst_data_o,
    // Sequence number of the tracked word (constant)
    input  logic [$clog2(DEPTH)+2:0] track_i
);

  `include "fv_prop.svh"

  localparam int unsigned CNT_W = $clog2(DEPTH) + 3;  // counts mod 8 x DEPTH
  typedef logic [CNT_W-1:0] cnt_t;


  // ----------------------------------------------------------------------------------------------
  // Environment. Formal: each side's reset is a flop of its own clock, low at the start and
  // released once at an edge where src_rst_ni (dst_rst_ni) is high, as a reset synchronizer
  // releases it; the tracked number is a flop that never changes, of any initial value.
  // Simulation: the bench drives both resets from one source and holds track_i.
  // ----------------------------------------------------------------------------------------------
  logic src_rst_n;
  logic dst_rst_n;
  cnt_t track;

`ifdef FORMAL
  logic src_rst_rel_q = 1'b0;
  logic dst_rst_rel_q = 1'b0;
  cnt_t track_q;

  always_ff @(posedge src_clk_i) begin
    if (src_rst_ni) src_rst_rel_q <= 1'b1;
    track_q <= track_q;
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_rst_ni) dst_rst_rel_q <= 1'b1;
  end

  assign src_rst_n = src_rst_rel_q;
  assign dst_rst_n = dst_rst_rel_q;
  assign track     = track_q;
`else
  assign src_rst_n = src_rst_ni;
  assign dst_rst_n = dst_rst_ni;
  assign track     = track_i;
`endif

  arp_hs_cdc #(
      .WIDTH    (WIDTH),
      .RESET_VAL('0)
  ) u_dut (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready_o),
      .src_data_i (src_data_i),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(dst_valid_o),
      .dst_ready_i(dst_ready_i),
      .dst_data_o (dst_data_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Model
  // ----------------------------------------------------------------------------------------------
  cnt_t             wcnt_q;  // words accepted at the source
  cnt_t             rcnt_q;  // words taken at the destination
  cnt_t             occ;  // words in flight
  logic             w_acc;
  logic             r_acc;
  logic [WIDTH-1:0] track_data_q;  // the tracked word, as written
  logic             track_seen_q;
  logic             rvalid_q;  // previous destination edge
  logic             rready_q;
  logic [WIDTH-1:0] rdata_q;

  assign occ   = wcnt_q - rcnt_q;
  assign w_acc = src_valid_i && src_ready_o;
  assign r_acc = dst_valid_o && dst_ready_i;

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) begin
      wcnt_q       <= '0;
      track_data_q <= '0;
      track_seen_q <= 1'b0;
    end else begin
      if (w_acc) wcnt_q <= wcnt_q + 1'b1;
      if (w_acc && (wcnt_q == track)) begin
        track_data_q <= src_data_i;
        track_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      rcnt_q   <= '0;
      rvalid_q <= 1'b0;
      rready_q <= 1'b0;
      rdata_q  <= '0;
    end else begin
      if (r_acc) rcnt_q <= rcnt_q + 1'b1;
      rvalid_q <= dst_valid_o;
      rready_q <= dst_ready_i;
      rdata_q  <= dst_data_o;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------------------------
  logic w_acc_q;  // a word was accepted at the previous source edge

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) w_acc_q <= 1'b0;
    else w_acc_q <= w_acc;
  end

  // At most one word held at each end: room is shown only while fewer than two are in flight
  `FV_ASSERT(p_no_overflow, !src_ready_o || (occ < cnt_t'(DEPTH)), src_clk_i, src_rst_n)
  // Ready is low from an accept until the transfer is acknowledged (at least the next edge)
  `FV_ASSERT(p_ready_low, !w_acc_q || !src_ready_o, src_clk_i, src_rst_n)
  // No word presented that was not sent, none presented twice
  `FV_ASSERT(p_no_underflow, !dst_valid_o || ((occ != '0) && (occ <= cnt_t'(DEPTH))), dst_clk_i,
             dst_rst_n)
  // In order, nothing lost or duplicated: the tracked word when its turn comes
  `FV_ASSERT(p_data_order,
             !(dst_valid_o && (rcnt_q == track)) || (track_seen_q && (dst_data_o == track_data_q)),
             dst_clk_i, dst_rst_n)
  // The presented word holds until it is taken
  `FV_ASSERT(p_head_hold, !(rvalid_q && !rready_q) || (dst_valid_o && (dst_data_o == rdata_q)),
             dst_clk_i, dst_rst_n)

  // ----------------------------------------------------------------------------------------------
  // Proof lemmas (k-induction): the request and acknowledge with their synchronizer flops form a
  // ring that changes one stage at a time (at most one change along request, its two flops,
  // acknowledge, its two flops); a word is held at the source while the request is up and not
  // yet acknowledged, and at the destination while the output is valid. They name the cell's
  // registers, are checked in every step of the model and add no assumption.
  // ----------------------------------------------------------------------------------------------
  logic [5:0] ring;  // request, its two flops, acknowledge, its two flops
  logic       pend;  // a word held at the source, not yet taken by the destination
  logic [2:0] changes;

  assign ring = {
    u_dut.src_req_q,
    u_dut.u_req_sync.meta_q,
    u_dut.u_req_sync.sync_q,
    u_dut.dst_ack_q,
    u_dut.u_ack_sync.meta_q,
    u_dut.u_ack_sync.sync_q
  };
  assign pend = u_dut.src_req_q && !u_dut.dst_ack_q;

  always_comb begin
    changes = '0;
    for (int k = 0; k < 5; k++) changes = changes + 3'(ring[k] != ring[k+1]);
  end

  `FV_LEMMA(l_ring, changes <= 3'd1, src_clk_i, src_rst_n)
  `FV_LEMMA(l_occ, occ == cnt_t'(pend) + cnt_t'(u_dut.dst_valid_q), src_clk_i, src_rst_n)
  logic data_ok;  // the tracked word, while held at either end, is the word held there
  logic hold_ok;  // a word presented and not taken is still presented; a request follows an accept

  assign data_ok = (!(pend && (cnt_t'(wcnt_q - 1'b1) == track)) ||
      (track_seen_q && (u_dut.src_data_q == track_data_q))) &&
      (!(u_dut.dst_valid_q && (rcnt_q == track)) ||
      (track_seen_q && (u_dut.dst_data_q == track_data_q)));
  assign hold_ok = (!(rvalid_q && !rready_q) ||
      (u_dut.dst_valid_q && (rdata_q == u_dut.dst_data_q))) && (!w_acc_q || u_dut.src_req_q);

  `FV_LEMMA(l_data, data_ok, src_clk_i, src_rst_n)
  `FV_LEMMA(l_hold, hold_ok, dst_clk_i, dst_rst_n)

  // ----------------------------------------------------------------------------------------------
  // Covers
  // ----------------------------------------------------------------------------------------------
  // Two words in flight: one presented, the next held at the source
  `FV_COVER(c_two_in_flight, occ == cnt_t'(DEPTH), src_clk_i, src_rst_n)
  // A tracked word after the first is taken and checked
  `FV_COVER(c_track_later, r_acc && (rcnt_q == track) && (track != '0), dst_clk_i, dst_rst_n)

endmodule
