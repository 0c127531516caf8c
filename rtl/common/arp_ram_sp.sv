// Synchronous one-port RAM wrapper (technology wrapper of every RAM in the block).
// Function : DEPTH words of WIDTH bits, one access a cycle (req_i), whole-word writes (we_i).
//            Arrays of at most FLOP_MAX_BITS bits are flops; larger arrays are tiles of the
//            ASAP7 one-port macro fakeram7_128x64 (128 words of 64 bits, no write mask): DEPTH
//            rounded up to 128-word rows of tiles, WIDTH up to 64-bit columns.
// Latency  : read data in rdata_o in the cycle after a read (req_i && !we_i); rdata_o holds
//            until the next read. A write does not change rdata_o.
// Handshake: none; the user arbitrates to one access a cycle. The contents after reset are
//            unknown: the user clears them (a hardware walk) before it reads a word.
// Timing   : the macro's address, data and enables are driven straight from the user's flops.
module arp_ram_sp #(
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    // Clock and reset (reset only clears the read-data register of the flop form)
    input  logic              clk_i,
    input  logic              rst_ni,
    // Access port
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "arp_assert.svh"

  localparam int unsigned FLOP_MAX_BITS = 4096;  // the flow's largest array kept in flops
  localparam int unsigned TILE_DEPTH = 128;  // fakeram7_128x64
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_AW = 7;
  localparam int unsigned NUM_ROW = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned NUM_COL = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (NUM_ROW > 1) ? $clog2(NUM_ROW) : 1;

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (DEPTH < 2 || WIDTH < 1) begin : g_chk_size
    $error("arp_ram_sp: DEPTH must be at least 2 and WIDTH at least 1");
  end
  if (ADDR_W < $clog2(DEPTH)) begin : g_chk_addr
    $error("arp_ram_sp: ADDR_W too small for DEPTH");
  end

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
    // --------------------------------------------------------------------------------------------
    // Flop array: the storage has a write enable and no reset (datapath); the read register is
    // reset so that rdata_o is known before the first read.
    // --------------------------------------------------------------------------------------------
    logic [DEPTH-1:0][WIDTH-1:0] mem_q;
    logic [WIDTH-1:0]            rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem_q[addr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rdata_q <= '0;
      end else if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    // --------------------------------------------------------------------------------------------
    // Macro tiles: every tile of the addressed row is enabled; the row of the last read selects
    // the read data (the macros hold their output between reads).
    // --------------------------------------------------------------------------------------------
    logic [           NUM_ROW-1:0][NUM_COL*TILE_WIDTH-1:0] tile_rdata;
    logic [NUM_COL*TILE_WIDTH-1:0]                         wdata_pad;
    logic [             ROW_W-1:0]                         row;
    logic [           TILE_AW-1:0]                         tile_addr;  // word inside a tile
    logic [             ROW_W-1:0]                         rd_row_q;

    assign wdata_pad = (NUM_COL * TILE_WIDTH)'(wdata_i);
    if (NUM_ROW > 1) begin : g_row
      assign row       = addr_i[ADDR_W-1:TILE_AW];
      assign tile_addr = addr_i[TILE_AW-1:0];
    end else begin : g_one_row
      // One row of tiles: the address may be narrower than a tile's (a RAM of fewer words)
      assign row       = '0;
      assign tile_addr = TILE_AW'(addr_i);
    end

    for (genvar r = 0; r < NUM_ROW; r++) begin : g_r
      for (genvar c = 0; c < NUM_COL; c++) begin : g_c
        fakeram7_128x64 u_tile (
            .clk    (clk_i),
            .ce_in  (req_i && (row == ROW_W'(r))),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_row_q <= '0;
      end else if (req_i && !we_i) begin
        rd_row_q <= row;
      end
    end

    assign rdata_o = tile_rdata[rd_row_q][WIDTH-1:0];
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_addr_range, !req_i || ({1'b0, addr_i} < (ADDR_W + 1)'(DEPTH)), clk_i, rst_ni)
  `ARP_ASSERT_KNOWN(a_req_known, req_i, clk_i, rst_ni)

endmodule
