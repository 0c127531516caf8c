// Reset synchronizer with release acknowledge.
// Function : rst_no asserts asynchronously with arst_ni and releases STAGES rising edges of clk_i
//            after arst_ni rises (asynchronous assertion, synchronous release). In test
//            (test_en_i) rst_no follows arst_ni directly, so the reset is controllable from the
//            pin. rel_ack_o reports the release in ack_clk_i: rst_no through two flops, reset by
//            ack_rst_ni and also cleared asynchronously while arst_ni is low, so it never shows a
//            stale release.
// Latency  : rst_no rises STAGES to STAGES + 1 edges of clk_i after arst_ni rises; rel_ack_o
//            rises two to three edges of ack_clk_i after rst_no; both fall with arst_ni at once.
// Handshake: none (levels).
// Hazards  : the acknowledge flops leave reset asynchronously to ack_clk_i when arst_ni rises,
//            but their input (rst_no) is still low then, equal to their reset value, so the
//            release cannot make them metastable.
module arp_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    // Target clock, asynchronous reset request and synchronized reset
    input  logic clk_i,
    input  logic arst_ni,     // also sampled by assertions
    input  logic test_en_i,
    output logic rst_no,
    // Release acknowledge in the requester's clock
    input  logic ack_clk_i,
    input  logic ack_rst_ni,
    output logic rel_ack_o
);

  `include "arp_assert.svh"

  if (STAGES < 2) begin : g_chk_stages
    $error("arp_rst_sync: STAGES must be at least 2");
  end

  logic [STAGES-1:0] stage_q;  // release shift chain, stage 0 may go metastable on release
  logic              ack_rst_n;  // ack_rst_ni AND arst_ni (also sampled by assertions)

  always_ff @(posedge clk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  // Test bypass: a plain mux in front of the reset tree.
  assign rst_no    = test_en_i ? arst_ni : stage_q[STAGES-1];

  // Either reset clears the acknowledge; any glitch of this AND coincides with a real reset.
  assign ack_rst_n = ack_rst_ni & arst_ni;

  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_ack_sync (
      .clk_i (ack_clk_i),
      .rst_ni(ack_rst_n),
      .d_i   (rst_no),
      .q_o   (rel_ack_o)
  );

  // The reset output is low from the first clock edge that sees the request low (sampled one
  // edge later, so that a simulation starting in reset without a falling edge is not flagged).
  `ARP_ASSERT(a_rst_follows_req, !arst_ni |=> test_en_i || !rst_no, clk_i, 1'b1)
  // A reported release is a current one.
  `ARP_ASSERT_EXPR(a_ack_not_stale, !rel_ack_o || rst_no, ack_clk_i, ack_rst_n)
  `ARP_ASSERT_KNOWN(a_rst_known, rst_no, clk_i, arst_ni)

endmodule
