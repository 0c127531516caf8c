// Glitch-free clock multiplexer over NUM_SRC asynchronous sources.
// Function : source i has an enable chain in its own domain: an arp_sync2 (two rising-edge
//            flops) takes the request "sel_i == i and no other source enabled", then a
//            falling-edge flop holds the enable en_o[i], so the enable changes only while source
//            i is low. Clock structure: clk_o = OR over i of (clk_i[i] AND en_o[i]), plain AND
//            and OR gates; with at most one enable on and each enable changing only in its
//            source's low phase, every AND term is a whole-phase gated clock and the OR has a
//            single active input. force_i asynchronously clears the chains of every source
//            other than sel_i (for a source that has stopped).
// Latency  : the old enable falls on the falling edge after two to three rising edges of the
//            old source; the new enable rises on the falling edge after two to three rising
//            edges of the new source once the old enable is off. After rst_ni the selected
//            source turns on after two to three rising edges plus one falling edge.
// Handshake: sel_i is held stable until en_o is one-hot at the selected source. force_i is a
//            flop output, raised only while a switch is in flight, with sel_i stable while it is
//            high. en_o[i] lives in source domain i (synchronize before use). A sel_i value at or
//            above NUM_SRC selects no source (clk_o stops low).
module arp_clk_mux #(
    parameter  int unsigned NUM_SRC = 2,
    localparam int unsigned SEL_W   = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1
) (
    // Clock sources and reset of the enable chains
    input  logic [NUM_SRC-1:0] clk_i,
    input  logic               rst_ni,
    // Source select and forced release of stopped sources
    input  logic [  SEL_W-1:0] sel_i,
    input  logic               force_i,
    // Output clock and per-source enables (en_o[i] in source domain i)
    output logic               clk_o,
    output logic [NUM_SRC-1:0] en_o
);

  `include "arp_assert.svh"

  if (NUM_SRC < 1 || NUM_SRC > 16) begin : g_chk_num_src
    $error("arp_clk_mux: NUM_SRC must be 1 to 16");
  end

  logic [NUM_SRC-1:0] sel_dec;  // sel_i decoded
  logic [NUM_SRC-1:0] others_on;  // some source other than i is enabled (asynchronous to i)
  logic [NUM_SRC-1:0] en_req;  // request into the chain of source i (asynchronous to i)
  logic [NUM_SRC-1:0] en_sync;  // request synchronized into domain i
  logic [NUM_SRC-1:0] chain_rst_n;  // reset of the chain of source i
  logic [NUM_SRC-1:0] en;  // falling-edge enable flops, bit i in domain i
  logic [NUM_SRC-1:0] clk_gated;  // clk_i[i] AND its enable

  for (genvar i = 0; i < NUM_SRC; i++) begin : g_src
    assign sel_dec[i]     = (sel_i == SEL_W'(i));
    // An OR of enables that only fall while i is not yet on, and of which none rises while i is
    // on: it cannot glitch low, so a synchronizer behind it sees only real values.
    assign others_on[i]   = |(en & ~(NUM_SRC'(1) << i));
    assign en_req[i]      = sel_dec[i] & ~others_on[i];
    // force_i and sel_i are stable flop outputs when this gate switches, so the reset is clean;
    // a forced chain leaves reset with its request low (not selected), equal to its reset value.
    assign chain_rst_n[i] = rst_ni & ~(force_i & ~sel_dec[i]);

    arp_sync2 #(
        .WIDTH    (1),
        .RESET_VAL(1'b0)
    ) u_en_sync (
        .clk_i (clk_i[i]),
        .rst_ni(chain_rst_n[i]),
        .d_i   (en_req[i]),
        .q_o   (en_sync[i])
    );

    // Falling-edge enable: changes only while clk_i[i] is low.
    logic en_q;

    always_ff @(negedge clk_i[i] or negedge chain_rst_n[i]) begin
      if (!chain_rst_n[i]) begin
        en_q <= 1'b0;
      end else begin
        en_q <= en_sync[i];
      end
    end

    assign en[i]        = en_q;
    assign clk_gated[i] = clk_i[i] & en_q;

    // Seen in domain i: while i is enabled no other source is.
    `ARP_ASSERT_EXPR(a_en_exclusive, !(en_q && others_on[i]), clk_i[i], rst_ni)
    // An enable turns on only for the selected source.
    `ARP_ASSERT(a_en_rise_selected, $rose(en_q) |-> sel_dec[i], clk_i[i], rst_ni)
    // A forced chain stays clear.
    `ARP_ASSERT_EXPR(a_force_clear, !(force_i && !sel_dec[i] && en_q), clk_i[i], rst_ni)
    `ARP_ASSERT_KNOWN(a_en_known, en_q, clk_i[i], rst_ni)
  end

  assign clk_o = |clk_gated;
  assign en_o  = en;

  if (NUM_SRC < (1 << SEL_W)) begin : g_sel_chk
    `ARP_ASSERT_EXPR(a_sel_range, 32'(sel_i) < NUM_SRC, clk_o, rst_ni)
  end

endmodule
