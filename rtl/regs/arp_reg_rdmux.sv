// Pipelined register read mux (aon_clk).
// Function : selects the read word of the register addressed in the execute stage. Stage 1 (a
//            register per block): each block selects its word with the dispatcher's one-hot
//            index select and the word offset, and registers it; blocks not addressed register
//            zero. The unit register files (one per unit range) register their own read data in
//            the same cycle; a flag per range registers whether that range was read. Stage 2
//            (combinational, into the dispatcher's response register): the OR of the four block
//            registers and of each unit's read data masked by its flag.
// Latency  : rd_valid_o in the cycle after rd_i (one register stage); the values returned are
//            those of the registers in the rd_i cycle, so a write executed after the read does
//            not change its result.
// Handshake: none (the dispatcher issues a read only when its response path is free).
module arp_reg_rdmux
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_PD    = 3,
    parameter int unsigned NUM_CLK   = 8,
    parameter int unsigned NUM_RST   = 4,
    parameter int unsigned GLB_WORDS = 32,  // words of the global block
    parameter int unsigned PD_WORDS  = 16,  // words of one domain's block
    parameter int unsigned CLK_WORDS = 2    // words of one clock's block
) (
    // Always-on clock and reset
    input  logic                                            aon_clk_i,
    input  logic                                            aon_rst_ni,
    // Read request from the execute stage
    input  logic                                            rd_i,
    input  logic [          4:0]                            word_i,       // byte address [6:2]
    input  logic [NUM_RANGE-1:0]                            sub_sel_i,    // unit range addressed
    input  logic                                            glb_sel_i,
    input  logic [   NUM_PD-1:0]                            pd_sel_i,
    input  logic [  NUM_CLK-1:0]                            clk_sel_i,
    input  logic [  NUM_RST-1:0]                            rst_sel_i,
    // Read words of every register (zero where no register is mapped)
    input  logic [GLB_WORDS-1:0][   DATA_W-1:0]             glb_word_i,
    input  logic [   NUM_PD-1:0][ PD_WORDS-1:0][DATA_W-1:0] pd_word_i,
    input  logic [  NUM_CLK-1:0][CLK_WORDS-1:0][DATA_W-1:0] clk_word_i,
    input  logic [  NUM_RST-1:0][   DATA_W-1:0]             rst_word_i,
    // Read data of the unit register files, registered by them, valid in the cycle after rd_i
    input  logic [NUM_RANGE-1:0][   DATA_W-1:0]             sub_rdata_i,
    // Result
    output logic                                            rd_valid_o,
    output logic [   DATA_W-1:0]                            rd_data_o
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_reg_rdmux: NUM_PD out of range");
  end
  if (NUM_CLK < 1 || NUM_CLK > MAX_CLK) begin : g_chk_num_clk
    $error("arp_reg_rdmux: NUM_CLK out of range");
  end
  if (NUM_RST < 1 || NUM_RST > MAX_RST) begin : g_chk_num_rst
    $error("arp_reg_rdmux: NUM_RST out of range");
  end
  if (GLB_WORDS != 32 || PD_WORDS != 16 || CLK_WORDS != 2) begin : g_chk_glb_words
    $error("arp_reg_rdmux: block sizes must match the register map's address decode");
  end

  localparam int unsigned GLB_IDX_W = $clog2(GLB_WORDS);
  localparam int unsigned PD_IDX_W_LOC = $clog2(PD_WORDS);

  logic [   GLB_IDX_W-1:0] glb_word_idx;
  logic [PD_IDX_W_LOC-1:0] pd_word_idx;
  logic                    clk_word_idx;

  logic                    rd1_valid_q;
  logic [   NUM_RANGE-1:0] sub_q;  // unit range read in the previous cycle
  logic [   NUM_RANGE-1:0] sub_d;
  logic [      DATA_W-1:0] sub_data;
  logic [      DATA_W-1:0] glb_q;
  logic [      DATA_W-1:0] glb_d;
  logic [      DATA_W-1:0] pd_q;
  logic [      DATA_W-1:0] pd_d;
  logic [      DATA_W-1:0] clk_q;
  logic [      DATA_W-1:0] clk_d;
  logic [      DATA_W-1:0] rst_q;
  logic [      DATA_W-1:0] rst_d;

  // Word offsets inside each block (the block strides are powers of two)
  assign glb_word_idx = word_i[GLB_IDX_W-1:0];
  assign pd_word_idx  = word_i[PD_IDX_W_LOC-1:0];
  assign clk_word_idx = word_i[0];

  // ----------------------------------------------------------------------------------------------
  // Stage 1: one AND-OR select per block
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_glb_sel
    glb_d = glb_sel_i ? glb_word_i[glb_word_idx] : '0;
  end

  always_comb begin : p_pd_sel
    pd_d = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      pd_d = pd_d | (pd_word_i[d][pd_word_idx] & {DATA_W{pd_sel_i[d]}});
    end
  end

  always_comb begin : p_clk_sel
    clk_d = '0;
    for (int unsigned c = 0; c < NUM_CLK; c++) begin
      clk_d = clk_d | (clk_word_i[c][clk_word_idx] & {DATA_W{clk_sel_i[c]}});
    end
  end

  always_comb begin : p_rst_sel
    rst_d = '0;
    for (int unsigned r = 0; r < NUM_RST; r++) begin
      rst_d = rst_d | (rst_word_i[r] & {DATA_W{rst_sel_i[r]}});
    end
  end

  assign sub_d = rd_i ? sub_sel_i : '0;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rd1_valid_q <= 1'b0;
      sub_q       <= '0;
    end else begin
      rd1_valid_q <= rd_i;
      sub_q       <= sub_d;
    end
  end

  // Block registers (datapath): loaded by a read
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      glb_q <= '0;
      pd_q  <= '0;
      clk_q <= '0;
      rst_q <= '0;
    end else if (rd_i) begin
      glb_q <= glb_d;
      pd_q  <= pd_d;
      clk_q <= clk_d;
      rst_q <= rst_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Stage 2: the blocks not addressed hold zero, so the result is their OR. A unit holds its read
  // data until its next read, so it is masked by the flag of this read.
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_sub_data
    sub_data = '0;
    for (int unsigned u = 0; u < NUM_RANGE; u++) begin
      sub_data = sub_data | (sub_rdata_i[u] & {DATA_W{sub_q[u]}});
    end
  end

  assign rd_valid_o = rd1_valid_q;
  assign rd_data_o  = glb_q | pd_q | clk_q | rst_q | sub_data;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_rd_one_block, !rd_i || $onehot0
                   ({glb_sel_i, |pd_sel_i, |clk_sel_i, |rst_sel_i, sub_sel_i}), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_sel_onehot0, !rd_i || ($onehot0(pd_sel_i) && $onehot0(clk_sel_i)
                   && $onehot0(rst_sel_i)), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_rd_valid_known, rd_valid_o, aon_clk_i, aon_rst_ni)

endmodule
