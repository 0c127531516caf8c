// Asynchronous FIFO with Gray-coded pointers, first-word fall-through.
// Function : DEPTH entries of WIDTH bits in flops, written in wclk_i at the binary write pointer
//            and read in rclk_i at the binary read pointer. Each side keeps a binary pointer and
//            its registered Gray copy (one extra wrap bit); the Gray copy crosses to the other
//            side through arp_sync2 (one bit changes per increment, so any sample is the old or
//            the new pointer). Full: write Gray equals read Gray seen with the two top bits
//            inverted. Empty: read Gray equals write Gray seen.
// Latency  : a word written at a write edge is visible (rvalid_o) two to three rising edges of
//            rclk_i later; freed space is visible (wready_o) two to three edges of wclk_i after
//            the read edge. Both status views are conservative, never optimistic.
// Handshake: write valid/ready (wready_o = not full), read valid/ready (rvalid_o = not empty,
//            rdata_o the head entry, stable while rvalid_o && !rready_i).
// Reset    : both ends are reset together (from one source through their own synchronizers).
// Timing   : the entry-to-rdata_o path crosses clocks; an entry is read only after its pointer
//            has passed the synchronizer, so it needs a max delay of one read period in the SDC.
module arp_async_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8
) (
    // Write clock domain
    input  logic             wclk_i,
    input  logic             wrst_ni,   // also sampled by assertions
    input  logic             wvalid_i,
    output logic             wready_o,
    input  logic [WIDTH-1:0] wdata_i,
    // Read clock domain
    input  logic             rclk_i,
    input  logic             rrst_ni,   // also sampled by assertions
    output logic             rvalid_o,
    input  logic             rready_i,
    output logic [WIDTH-1:0] rdata_o
);

  `include "arp_assert.svh"

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned PTR_W = ADDR_W + 1;  // pointer with wrap bit
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [ADDR_W-1:0] addr_t;
  // Full when the Gray pointers differ exactly in their two top bits.
  localparam ptr_t FULL_XOR = ptr_t'(3) << (PTR_W - 2);

  if (DEPTH < 2 || DEPTH > 64) begin : g_chk_depth
    $error("arp_async_fifo: DEPTH must be 2 to 64");
  end
  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_chk_depth_pow2
    $error("arp_async_fifo: DEPTH must be a power of two");
  end
  if (WIDTH < 1) begin : g_chk_width
    $error("arp_async_fifo: WIDTH must be at least 1");
  end
  if (WIDTH * DEPTH > 4096) begin : g_chk_size
    $error("arp_async_fifo: WIDTH x DEPTH above 4096 needs the RAM wrapper");
  end

  function automatic ptr_t bin2gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // Used by the assertions only (written without $onehot0, which the formal front end lacks).
  function automatic logic at_most_one_bit(ptr_t value);
    return (value & (value - ptr_t'(1))) == '0;
  endfunction

  function automatic ptr_t gray2bin(ptr_t gray);
    ptr_t bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int k = PTR_W - 2; k >= 0; k--) begin
      bin[k] = bin[k+1] ^ gray[k];
    end
    return bin;
  endfunction

  // Write domain
  ptr_t                        wbin_q;
  ptr_t                        wbin_d;
  ptr_t                        wgray_q;
  ptr_t                        wgray_d;
  ptr_t                        w_rgray;  // read Gray pointer, synchronized
  logic                        w_full;
  logic                        w_push;
  logic [DEPTH-1:0]            w_en;  // entry write enables

  // Storage (written in wclk_i, read in rclk_i)
  logic [DEPTH-1:0][WIDTH-1:0] mem_q;

  // Read domain
  ptr_t                        rbin_q;
  ptr_t                        rbin_d;
  ptr_t                        rgray_q;
  ptr_t                        rgray_d;
  ptr_t                        r_wgray;  // write Gray pointer, synchronized
  logic                        r_empty;
  logic                        r_pop;

  // ----------------------------------------------------------------------------------------------
  // Write side
  // ----------------------------------------------------------------------------------------------
  assign w_full   = (wgray_q == (w_rgray ^ FULL_XOR));
  assign wready_o = ~w_full;
  assign w_push   = wvalid_i & ~w_full;

  always_comb begin
    wbin_d  = w_push ? wbin_q + ptr_t'(1) : wbin_q;
    wgray_d = bin2gray(wbin_d);
  end

  always_ff @(posedge wclk_i or negedge wrst_ni) begin
    if (!wrst_ni) begin
      wbin_q  <= '0;
      wgray_q <= '0;
    end else begin
      wbin_q  <= wbin_d;
      wgray_q <= wgray_d;
    end
  end

  always_comb begin
    w_en                  = '0;
    w_en[addr_t'(wbin_q)] = w_push;
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    always_ff @(posedge wclk_i or negedge wrst_ni) begin
      if (!wrst_ni) begin
        mem_q[e] <= '0;
      end else if (w_en[e]) begin
        mem_q[e] <= wdata_i;
      end
    end
  end

  arp_sync2 #(
      .WIDTH    (PTR_W),
      .RESET_VAL('0)
  ) u_rgray_sync (
      .clk_i (wclk_i),
      .rst_ni(wrst_ni),
      .d_i   (rgray_q),
      .q_o   (w_rgray)
  );

  // ----------------------------------------------------------------------------------------------
  // Read side
  // ----------------------------------------------------------------------------------------------
  assign r_empty  = (rgray_q == r_wgray);
  assign rvalid_o = ~r_empty;
  assign r_pop    = rready_i & ~r_empty;
  assign rdata_o  = mem_q[addr_t'(rbin_q)];

  always_comb begin
    rbin_d  = r_pop ? rbin_q + ptr_t'(1) : rbin_q;
    rgray_d = bin2gray(rbin_d);
  end

  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) begin
      rbin_q  <= '0;
      rgray_q <= '0;
    end else begin
      rbin_q  <= rbin_d;
      rgray_q <= rgray_d;
    end
  end

  arp_sync2 #(
      .WIDTH    (PTR_W),
      .RESET_VAL('0)
  ) u_wgray_sync (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .d_i   (wgray_q),
      .q_o   (r_wgray)
  );

  // ----------------------------------------------------------------------------------------------
  // Assertions (single expressions, also read by the formal flow)
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_no_push_full, !(w_push && w_full), wclk_i, wrst_ni)
  `ARP_ASSERT_EXPR(a_no_pop_empty, !(r_pop && r_empty), rclk_i, rrst_ni)
  // A registered Gray pointer changes by at most one bit per edge.
  `ARP_ASSERT_EXPR(a_wgray_one_bit, at_most_one_bit(wgray_d ^ wgray_q), wclk_i, wrst_ni)
  `ARP_ASSERT_EXPR(a_rgray_one_bit, at_most_one_bit(rgray_d ^ rgray_q), rclk_i, rrst_ni)
  `ARP_ASSERT_EXPR(a_wgray_match, wgray_q == bin2gray(wbin_q), wclk_i, wrst_ni)
  `ARP_ASSERT_EXPR(a_rgray_match, rgray_q == bin2gray(rbin_q), rclk_i, rrst_ni)
  // Occupancy seen from either side never exceeds DEPTH.
  `ARP_ASSERT_EXPR(a_w_occupancy, ptr_t'(wbin_q - gray2bin(w_rgray)) <= ptr_t'(DEPTH), wclk_i,
                   wrst_ni)
  `ARP_ASSERT_EXPR(a_r_occupancy, ptr_t'(gray2bin(r_wgray) - rbin_q) <= ptr_t'(DEPTH), rclk_i,
                   rrst_ni)
  // The head entry holds until it is taken.
  `ARP_ASSERT(a_r_hold, rvalid_o && !rready_i |=> rvalid_o && $stable(rdata_o), rclk_i, rrst_ni)
  `ARP_ASSERT(a_rdata_known, rvalid_o |-> !$isunknown(rdata_o), rclk_i, rrst_ni)
  `ARP_ASSERT_KNOWN(a_wvalid_known, wvalid_i, wclk_i, wrst_ni)
  `ARP_ASSERT_KNOWN(a_rready_known, rready_i, rclk_i, rrst_ni)

endmodule
