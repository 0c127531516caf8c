// Two-flop synchronizer.
// Function : brings an asynchronous level into clk_i. Each bit has its own two flops, reset to
//            RESET_VAL; bits are independent, so a multi-bit value may cross only while a
//            handshake holds it stable (or when it is Gray coded).
// Latency  : q_o follows d_i two to three rising edges of clk_i after d_i changes (two when the
//            first flop resolves at once, three when it resolves late).
// Handshake: none.
// Timing   : the path into the first flop is asynchronous (false path / max delay in the SDC);
//            the two flops sit next to each other with nothing between them.
module arp_sync2 #(
    parameter int unsigned             WIDTH     = 1,
    parameter logic        [WIDTH-1:0] RESET_VAL = '0
) (
    // Destination clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Asynchronous input and synchronized output
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  `include "arp_assert.svh"

  if (WIDTH < 1) begin : g_chk_width
    $error("arp_sync2: WIDTH must be at least 1");
  end

  logic [WIDTH-1:0] meta_q;  // first synchronizer flop: may go metastable
  logic [WIDTH-1:0] sync_q;  // second synchronizer flop: resolved value

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= RESET_VAL;
      sync_q <= RESET_VAL;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

  `ARP_ASSERT_KNOWN(a_q_known, q_o, clk_i, rst_ni)

endmodule
