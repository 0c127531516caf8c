// Pulse synchronizer (toggle, two-flop synchronizer, edge detect).
// Function : a single-cycle src_pulse_i becomes a single-cycle dst_pulse_o. The source flips a
//            toggle flop; the destination synchronizes it and detects the change; the
//            destination's registered toggle returns to the source, and src_busy_o stays high
//            until it has been seen there.
// Latency  : dst_pulse_o is high for the destination cycle that follows the second (or third)
//            rising edge of dst_clk_i after the source edge that took the pulse. src_busy_o is
//            high from the source edge that took the pulse for 3 to 4 destination plus 2 to 3
//            source cycles.
// Handshake: src_pulse_i only while src_busy_o is low (assertion); a pulse while busy is dropped.
// Reset    : both ends are reset together (from one source through their own synchronizers);
//            resetting one end alone may produce or lose one pulse.
module arp_pulse_sync (
    // Source clock domain
    input  logic src_clk_i,
    input  logic src_rst_ni,   // also sampled by assertions
    input  logic src_pulse_i,
    output logic src_busy_o,
    // Destination clock domain
    input  logic dst_clk_i,
    input  logic dst_rst_ni,   // also sampled by assertions
    output logic dst_pulse_o
);

  `include "arp_assert.svh"

  // Source domain
  logic src_tgl_q;  // flips once per accepted pulse
  logic src_tgl_d;
  logic src_ack_tgl;  // destination toggle seen back in the source domain

  // Destination domain
  logic dst_tgl_sync;  // source toggle synchronized
  logic dst_tgl_q;  // last toggle value seen (edge detect)

  // ----------------------------------------------------------------------------------------------
  // Source: toggle on a pulse taken while not busy
  // ----------------------------------------------------------------------------------------------
  always_comb begin
    src_tgl_d = src_tgl_q ^ (src_pulse_i & ~src_busy_o);
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_tgl_q <= 1'b0;
    end else begin
      src_tgl_q <= src_tgl_d;
    end
  end

  assign src_busy_o = src_tgl_q ^ src_ack_tgl;

  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_tgl_q),
      .q_o   (src_ack_tgl)
  );

  // ----------------------------------------------------------------------------------------------
  // Destination: synchronize the toggle and detect its change
  // ----------------------------------------------------------------------------------------------
  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_tgl_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_tgl_q),
      .q_o   (dst_tgl_sync)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_tgl_q <= 1'b0;
    end else begin
      dst_tgl_q <= dst_tgl_sync;
    end
  end

  assign dst_pulse_o = dst_tgl_sync ^ dst_tgl_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_no_pulse_busy, !(src_pulse_i && src_busy_o), src_clk_i, src_rst_ni)
  `ARP_ASSERT(a_dst_pulse_single, dst_pulse_o |=> !dst_pulse_o, dst_clk_i, dst_rst_ni)
  `ARP_ASSERT_KNOWN(a_src_pulse_known, src_pulse_i, src_clk_i, src_rst_ni)
  `ARP_ASSERT_KNOWN(a_dst_pulse_known, dst_pulse_o, dst_clk_i, dst_rst_ni)

endmodule
