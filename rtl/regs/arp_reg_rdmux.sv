// Pipelined register read mux (aon_clk).
// Function : takes the read word of the register addressed in the execute stage. Each register
//            file selects its own word by the dispatcher's one-hot select and the word offset
//            (zero while not selected), so stage 1 is one register loaded with the OR of the
//            files' words: the global file, each domain's file, the clock and reset file and the
//            security range's file. The unit register files (one per unit range served by a
//            unit) register their own read data in the same cycle; a flag per range registers
//            whether that range was read. Stage 2
//            (combinational, into the dispatcher's response register): the stage-1 register ORed
//            with each unit's read data masked by its flag.
// Latency  : rd_valid_o in the cycle after rd_i (one register stage); the values returned are
//            those of the registers in the rd_i cycle, so a write executed after the read does
//            not change its result.
// Handshake: none (the dispatcher issues a read only when its response path is free).
module arp_reg_rdmux
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_PD = 3
) (
    // Always-on clock and reset
    input  logic                             aon_clk_i,
    input  logic                             aon_rst_ni,
    // Read request from the execute stage
    input  logic                             rd_i,
    input  logic [NUM_RANGE-1:0]             sub_sel_i,      // unit range addressed (RANGE_*)
    // Read words of the register files, each zero while its file is not addressed
    input  logic [   DATA_W-1:0]             glb_word_i,
    input  logic [   NUM_PD-1:0][DATA_W-1:0] pd_word_i,
    input  logic [   DATA_W-1:0]             clkrst_word_i,
    input  logic [   DATA_W-1:0]             sec_word_i,     // security range, while read
    // Read data of the unit register files, registered by them, valid in the cycle after rd_i
    // (the element of the security range, and of a range not served, is not used)
    input  logic [NUM_RANGE-1:0][DATA_W-1:0] sub_rdata_i,
    // Result
    output logic                             rd_valid_o,
    output logic [   DATA_W-1:0]             rd_data_o
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_reg_rdmux: NUM_PD out of range");
  end

  // Ranges whose unit registers its read data: the ranges served but the security range
  localparam logic [NUM_RANGE-1:0] SUB_UNIT = REG_RANGES_MAPPED & ~(NUM_RANGE'(1) << RANGE_SEC);

  logic                 rd1_valid_q;
  logic [NUM_RANGE-1:0] sub_q;  // unit range read in the previous cycle
  logic [NUM_RANGE-1:0] sub_d;
  logic [   DATA_W-1:0] sub_data;
  logic [   DATA_W-1:0] blk_q;  // word of the register block's own files
  logic [   DATA_W-1:0] blk_d;

  // ----------------------------------------------------------------------------------------------
  // Stage 1: the files not addressed give zero, so the word read is their OR
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_blk_sel
    blk_d = glb_word_i | clkrst_word_i | sec_word_i;
    for (int unsigned d = 0; d < NUM_PD; d++) blk_d = blk_d | pd_word_i[d];
  end

  // Only a range served is ever read (the APB slave decodes the others UNMAPPED), so the flags
  // and data terms of the others, and of the security range, are constant zero
  assign sub_d = rd_i ? (sub_sel_i & SUB_UNIT) : '0;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rd1_valid_q <= 1'b0;
      sub_q       <= '0;
    end else begin
      rd1_valid_q <= rd_i;
      sub_q       <= sub_d;
    end
  end

  // Stage-1 register (datapath): loaded by a read (zero for a read of a unit range or a read
  // with no block selected)
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      blk_q <= '0;
    end else if (rd_i) begin
      blk_q <= blk_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Stage 2: a unit holds its read data until its next read, so it is masked by the flag of this
  // read
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_sub_data
    sub_data = '0;
    for (int unsigned u = 0; u < NUM_RANGE; u++) begin
      sub_data = sub_data | (sub_rdata_i[u] & {DATA_W{sub_q[u]}});
    end
  end

  assign rd_valid_o = rd1_valid_q;
  assign rd_data_o  = blk_q | sub_data;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // A read of a unit's range finds every file of the block unselected (its words zero)
  `ARP_ASSERT_EXPR(a_rd_one_block, !(rd_i && |(sub_sel_i & SUB_UNIT)) || (blk_d == '0), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_sub_onehot0, !rd_i || $onehot0(sub_sel_i), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_sub_mapped, !rd_i || ((sub_sel_i & ~REG_RANGES_MAPPED) == '0), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_rd_valid_known, rd_valid_o, aon_clk_i, aon_rst_ni)

endmodule
