// Multi-bit clock domain crossing under a four-phase handshake.
// Function : src_valid_i && src_ready_o loads src_data_i into a source holding register and
//            raises the request; the destination synchronizes the request, loads the held data
//            into its own register (dst_data_o) when that register is free, raises dst_valid_o
//            and acknowledges; the source drops the request on the synchronized acknowledge and
//            is ready again once the acknowledge has fallen. The held data is stable from the
//            request's rise until the acknowledge returns, so it crosses without a synchronizer.
// Latency  : dst_valid_o rises three to four dst_clk_i edges after the accepting source edge.
//            src_ready_o returns about 6 destination plus 5 source cycles after the accept.
// Handshake: source valid/ready (src_valid_i may fall before ready; nothing is taken then);
//            destination valid/ready: dst_valid_o and dst_data_o hold until dst_ready_i. One
//            transfer in flight plus one waiting in the destination register: no data is lost,
//            duplicated or reordered.
// Reset    : both ends are reset together (from one source through their own synchronizers).
module arp_hs_cdc #(
    parameter int unsigned             WIDTH     = 8,
    parameter logic        [WIDTH-1:0] RESET_VAL = '0
) (
    // Source clock domain
    input  logic             src_clk_i,
    input  logic             src_rst_ni,   // also sampled by assertions
    input  logic             src_valid_i,
    output logic             src_ready_o,
    input  logic [WIDTH-1:0] src_data_i,
    // Destination clock domain
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,   // also sampled by assertions
    output logic             dst_valid_o,
    input  logic             dst_ready_i,
    output logic [WIDTH-1:0] dst_data_o
);

  `include "arp_assert.svh"

  if (WIDTH < 1) begin : g_chk_width
    $error("arp_hs_cdc: WIDTH must be at least 1");
  end

  // Source domain
  logic             src_req_q;  // request level towards the destination
  logic             src_req_d;
  logic [WIDTH-1:0] src_data_q;  // holding register, stable while the request is pending
  logic             src_ack;  // destination acknowledge, synchronized
  logic             src_accept;  // a transfer is taken this cycle

  // Destination domain
  logic             dst_req;  // source request, synchronized
  logic             dst_ack_q;  // acknowledge level towards the source
  logic             dst_ack_d;
  logic             dst_valid_q;
  logic             dst_valid_d;
  logic [WIDTH-1:0] dst_data_q;
  logic             dst_load;  // the held data is copied into the destination register

  // ----------------------------------------------------------------------------------------------
  // Source
  // ----------------------------------------------------------------------------------------------
  // Ready only when the previous four-phase cycle has completed (request and acknowledge low).
  assign src_ready_o = ~src_req_q & ~src_ack;
  assign src_accept  = src_valid_i & src_ready_o;

  always_comb begin
    src_req_d = src_req_q;
    if (src_accept) begin
      src_req_d = 1'b1;
    end else if (src_ack) begin
      src_req_d = 1'b0;
    end
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else begin
      src_req_q <= src_req_d;
    end
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_data_q <= RESET_VAL;
    end else if (src_accept) begin
      src_data_q <= src_data_i;
    end
  end

  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack)
  );

  // ----------------------------------------------------------------------------------------------
  // Destination
  // ----------------------------------------------------------------------------------------------
  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req)
  );

  // Load a new request (not yet acknowledged) when the output register is free or being read.
  assign dst_load = dst_req & ~dst_ack_q & (~dst_valid_q | dst_ready_i);

  always_comb begin
    dst_ack_d = dst_ack_q;
    if (dst_load) begin
      dst_ack_d = 1'b1;
    end else if (!dst_req) begin
      dst_ack_d = 1'b0;
    end
  end

  always_comb begin
    dst_valid_d = dst_valid_q;
    if (dst_load) begin
      dst_valid_d = 1'b1;
    end else if (dst_ready_i) begin
      dst_valid_d = 1'b0;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q   <= 1'b0;
      dst_valid_q <= 1'b0;
    end else begin
      dst_ack_q   <= dst_ack_d;
      dst_valid_q <= dst_valid_d;
    end
  end

  // The held data has been stable for at least two destination edges when dst_load is high.
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_data_q <= RESET_VAL;
    end else if (dst_load) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // Held data is stable while a transfer is pending.
  `ARP_ASSERT(a_src_data_stable, !src_ready_o |=> $stable(src_data_q), src_clk_i, src_rst_ni)
  // No new transfer is taken while one is pending.
  `ARP_ASSERT_EXPR(a_src_one_pending, !(src_accept && (src_req_q || src_ack)), src_clk_i,
                   src_rst_ni)
  // The destination output holds until it is taken.
  `ARP_ASSERT(a_dst_hold, dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(dst_data_o),
              dst_clk_i, dst_rst_ni)
  // The destination loads only a request it has not acknowledged.
  `ARP_ASSERT_EXPR(a_dst_load_new, !dst_load || (dst_req && !dst_ack_q), dst_clk_i, dst_rst_ni)
  `ARP_ASSERT_KNOWN(a_src_valid_known, src_valid_i, src_clk_i, src_rst_ni)
  `ARP_ASSERT(a_dst_ready_known, dst_valid_o |-> !$isunknown(dst_ready_i), dst_clk_i, dst_rst_ni)
  `ARP_ASSERT(a_src_data_known, src_accept |-> !$isunknown(src_data_i), src_clk_i, src_rst_ni)

endmodule
