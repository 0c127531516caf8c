// Formal wrapper of the asynchronous FIFO (arp_async_fifo), two clocks, also run in simulation.
// Function : properties of the specification's arp_async_fifo section against a model of the
//            ports: the count of words accepted on each side (occupancy = written - read), and
//            one tracked word, the one whose sequence number (mod 2^CNT_W) is track_i: its data is
//            captured when written and compared when it is the head. In the formal flow the
//            clocks are free inputs (any ratio and phase, multiclock), track_i is constant and
//            both resets start low and are released independently, once.
// Latency  : a word written is visible (rvalid_o) by the second read edge after the write; room
//            freed by a read is visible (wready_o) by the second write edge after the read.
// Handshake: write valid/ready, read valid/ready, first-word fall-through.
module fv_async_fifo #(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned DEPTH = 4
) (
    // Write clock domain
    input  logic                     wclk_i,
    input  logic                     wrst_ni,
    input  logic                     wvalid_i,
    output logic                     wready_o,
    input  logic [        WIDTH-1:0] wdata_i,
    // Read clock domain
    input  logic                     rclk_i,
    input  logic                     rrst_ni,
    output logic                     rvalid_o,
    input  logic                     rready_i,
    output logic [        WIDTH-1:0] rdata_o,
    // Sequence number of the tracked word (constant)
    input  logic [$clog2(DEPTH)+2:0] track_i
);

  `include "fv_prop.svh"

  localparam int unsigned CNT_W = $clog2(DEPTH) + 3;  // counts mod 8 x DEPTH
  typedef logic [CNT_W-1:0] cnt_t;


  // ----------------------------------------------------------------------------------------------
  // Environment. Formal: each side's reset is a flop of its own clock, low at the start and
  // released once at an edge where wrst_ni (rrst_ni) is high, as a reset synchronizer releases
  // it; the tracked number is a flop that never changes, of any initial value. Simulation: the
  // bench drives both resets from one source and holds track_i.
  // ----------------------------------------------------------------------------------------------
  logic wrst_n;
  logic rrst_n;
  cnt_t track;

`ifdef FORMAL
  logic wrst_rel_q = 1'b0;
  logic rrst_rel_q = 1'b0;
  cnt_t track_q;

  always_ff @(posedge wclk_i) begin
    if (wrst_ni) wrst_rel_q <= 1'b1;
    track_q <= track_q;
  end

  always_ff @(posedge rclk_i) begin
    if (rrst_ni) rrst_rel_q <= 1'b1;
  end

  assign wrst_n = wrst_rel_q;
  assign rrst_n = rrst_rel_q;
  assign track  = track_q;
`else
  assign wrst_n = wrst_ni;
  assign rrst_n = rrst_ni;
  assign track  = track_i;
`endif

  arp_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wclk_i  (wclk_i),
      .wrst_ni (wrst_n),
      .wvalid_i(wvalid_i),
      .wready_o(wready_o),
      .wdata_i (wdata_i),
      .rclk_i  (rclk_i),
      .rrst_ni (rrst_n),
      .rvalid_o(rvalid_o),
      .rready_i(rready_i),
      .rdata_o (rdata_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Model
  // ----------------------------------------------------------------------------------------------
  cnt_t             wcnt_q;  // words accepted on the write side
  cnt_t             rcnt_q;  // words taken on the read side
  cnt_t             occ;  // words in the FIFO
  logic             w_acc;
  logic             r_acc;
  logic [WIDTH-1:0] track_data_q;  // the tracked word, as written
  logic             track_seen_q;
  logic             rvalid_q;  // previous read edge
  logic             rready_q;
  logic [WIDTH-1:0] rdata_q;
  logic [      1:0] r_lag_q;  // read edges in a row with a word in the FIFO and rvalid_o low
  logic [      1:0] w_lag_q;  // write edges in a row with room in the FIFO and wready_o low
  logic             r_lag;
  logic             w_lag;

  assign occ   = wcnt_q - rcnt_q;
  assign w_acc = wvalid_i && wready_o;
  assign r_acc = rvalid_o && rready_i;
  assign r_lag = (occ != '0) && !rvalid_o;
  assign w_lag = (occ < cnt_t'(DEPTH)) && !wready_o;

  always_ff @(posedge wclk_i or negedge wrst_n) begin
    if (!wrst_n) begin
      wcnt_q       <= '0;
      track_data_q <= '0;
      track_seen_q <= 1'b0;
      w_lag_q      <= '0;
    end else begin
      if (w_acc) wcnt_q <= wcnt_q + 1'b1;
      if (w_acc && (wcnt_q == track)) begin
        track_data_q <= wdata_i;
        track_seen_q <= 1'b1;
      end
      w_lag_q <= w_lag ? ((w_lag_q == 2'd3) ? w_lag_q : w_lag_q + 1'b1) : 2'd0;
    end
  end

  always_ff @(posedge rclk_i or negedge rrst_n) begin
    if (!rrst_n) begin
      rcnt_q   <= '0;
      rvalid_q <= 1'b0;
      rready_q <= 1'b0;
      rdata_q  <= '0;
      r_lag_q  <= '0;
    end else begin
      if (r_acc) rcnt_q <= rcnt_q + 1'b1;
      rvalid_q <= rvalid_o;
      rready_q <= rready_i;
      rdata_q  <= rdata_o;
      r_lag_q  <= r_lag ? ((r_lag_q == 2'd3) ? r_lag_q : r_lag_q + 1'b1) : 2'd0;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------------------------
  // No overflow: room is shown only while fewer than DEPTH words are in
  `FV_ASSERT(p_no_overflow, !wready_o || (occ < cnt_t'(DEPTH)), wclk_i, wrst_n)
  // No underflow: a word is shown only while one is in
  `FV_ASSERT(p_no_underflow, !rvalid_o || ((occ != '0) && (occ <= cnt_t'(DEPTH))), rclk_i, rrst_n)
  // In order, nothing lost or duplicated: the head is the tracked word when its turn comes
  `FV_ASSERT(p_data_order,
             !(rvalid_o && (rcnt_q == track)) || (track_seen_q && (rdata_o == track_data_q)),
             rclk_i, rrst_n)
  // The head holds until it is taken
  `FV_ASSERT(p_head_hold, !(rvalid_q && !rready_q) || (rvalid_o && (rdata_o == rdata_q)), rclk_i,
             rrst_n)
  // Status views are late by at most two edges of the observing clock
  `FV_ASSERT(p_rvalid_lag, !(r_lag && (r_lag_q >= 2'd2)), rclk_i, rrst_n)
  `FV_ASSERT(p_wready_lag, !(w_lag && (w_lag_q >= 2'd2)), wclk_i, wrst_n)

  // ----------------------------------------------------------------------------------------------
  // Proof lemmas (k-induction): the model's counts equal the FIFO's pointers, and each
  // synchronized pointer lies between the other side's pointer and its own; they name the
  // FIFO's registers, are checked in every step of the model and add no assumption
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t g2b(ptr_t g);
    ptr_t b;
    b[PTR_W-1] = g[PTR_W-1];
    for (int k = PTR_W - 2; k >= 0; k--) b[k] = b[k+1] ^ g[k];
    return b;
  endfunction

  ptr_t wbin;  // write pointer
  ptr_t rbin;  // read pointer
  ptr_t r_wm;  // write pointer in the read domain: first and second synchronizer flop
  ptr_t r_ws;
  ptr_t w_rm;  // read pointer in the write domain
  ptr_t w_rs;
  ptr_t used;  // wbin - rbin

  assign wbin = u_dut.wbin_q;
  assign rbin = u_dut.rbin_q;
  assign r_wm = g2b(u_dut.u_wgray_sync.meta_q);
  assign r_ws = g2b(u_dut.u_wgray_sync.sync_q);
  assign w_rm = g2b(u_dut.u_rgray_sync.meta_q);
  assign w_rs = g2b(u_dut.u_rgray_sync.sync_q);
  assign used = wbin - rbin;

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic ptr_ok;  // counts equal the pointers, Gray copies match
  logic views_ok;  // rbin <= read-side views of wbin <= wbin, and the same for the write side
  logic track_ok;  // the tracked word, while in the FIFO, is in its entry
  logic hold_ok;  // a head not taken is still shown and unchanged
  logic lag_ok;  // a late view has already moved into the synchronizer

  assign ptr_ok = (ptr_t'(wcnt_q) == wbin) && (ptr_t'(rcnt_q) == rbin) &&
      (occ <= cnt_t'(DEPTH)) && (u_dut.wgray_q == (wbin ^ (wbin >> 1))) &&
      (u_dut.rgray_q == (rbin ^ (rbin >> 1)));
  assign views_ok = (ptr_t'(r_ws - rbin) <= ptr_t'(r_wm - rbin)) &&
      (ptr_t'(r_wm - rbin) <= used) && (used <= ptr_t'(wbin - w_rm)) &&
      (ptr_t'(wbin - w_rm) <= ptr_t'(wbin - w_rs)) && (ptr_t'(wbin - w_rs) <= ptr_t'(DEPTH));
  assign track_ok = !(cnt_t'(track - rcnt_q) < occ) ||
      (track_seen_q && (u_dut.mem_q[track[ADDR_W-1:0]] == track_data_q));
  assign hold_ok = !(rvalid_q && !rready_q) ||
      ((r_ws != rbin) && (rdata_q == u_dut.mem_q[rbin[ADDR_W-1:0]]));
  assign lag_ok = (!(r_lag_q >= 2'd1) || (r_wm != rbin)) &&
      (!(r_lag_q >= 2'd2) || (r_ws != rbin)) &&
      (!(w_lag_q >= 2'd1) || (ptr_t'(wbin - w_rm) < ptr_t'(DEPTH))) &&
      (!(w_lag_q >= 2'd2) || (ptr_t'(wbin - w_rs) < ptr_t'(DEPTH)));

  `FV_LEMMA(l_ptr, ptr_ok, wclk_i, wrst_n)
  `FV_LEMMA(l_views, views_ok, wclk_i, wrst_n)
  `FV_LEMMA(l_track, track_ok, wclk_i, wrst_n)
  `FV_LEMMA(l_hold, hold_ok, rclk_i, rrst_n)
  `FV_LEMMA(l_lag, lag_ok, wclk_i, wrst_n)

  // ----------------------------------------------------------------------------------------------
  // Covers
  // ----------------------------------------------------------------------------------------------
  // Full with DEPTH words in
  `FV_COVER(c_full, !wready_o && (occ == cnt_t'(DEPTH)), wclk_i, wrst_n)
  // A tracked word past the first pointer wrap is read and checked
  `FV_COVER(c_track_wrap, r_acc && (rcnt_q == track) && (track >= cnt_t'(DEPTH)), rclk_i, rrst_n)
  // The read view is late by the full two edges
  `FV_COVER(c_rvalid_lag2, r_lag && (r_lag_q == 2'd1), rclk_i, rrst_n)
  `FV_COVER(c_wready_lag2, w_lag && (w_lag_q == 2'd1), wclk_i, wrst_n)

endmodule
