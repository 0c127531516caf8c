// Per-clock and per-reset-domain register files of the register block (aon_clk).
// Function : CLK_CFG storage and the CLK_STATUS read word of every gated clock; RST_CFG storage
//            and its read word (with the released flag) of every reset domain; the read word of
//            the clock or reset domain addressed.
// Latency  : aon_clk cycles. A write loads its register at the end of the cycle; rd_word_o is
//            combinational from the registers and status inputs.
// Handshake: clk_wr_i and rst_wr_i are one-hot (or zero) one-cycle write strobes; clk_sel_i and
//            rst_sel_i the one-hot (or zero) selects of the execute stage, at most one of the two.
module arp_regs_clkrst
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_CLK   = 8,
    parameter int unsigned NUM_RST   = 4,
    parameter int unsigned CLK_WORDS = 2
) (
    // Always-on clock and reset
    input  logic                       aon_clk_i,
    input  logic                       aon_rst_ni,
    // Execute stage: selects (read or write) and writes
    input  logic         [NUM_CLK-1:0] clk_sel_i,       // clock c addressed
    input  logic         [NUM_RST-1:0] rst_sel_i,       // reset domain r addressed
    input  logic         [NUM_CLK-1:0] clk_wr_i,        // clock c written
    input  logic                       clk_word_i,      // byte address [2]
    input  logic         [NUM_RST-1:0] rst_wr_i,        // reset domain r written
    input  logic         [ DATA_W-1:0] wdata_i,
    input  logic         [        3:0] strb_i,
    // Clock controller
    output arp_clk_cfg_t [NUM_CLK-1:0] clk_cfg_o,
    input  arp_clk_sts_t [NUM_CLK-1:0] clk_sts_i,
    // Reset controller
    output arp_rst_cfg_t [NUM_RST-1:0] rst_cfg_o,
    input  logic         [NUM_RST-1:0] rst_released_i,
    // Read word of the clock (at clk_word_i) or reset domain selected, zero if none
    output logic         [ DATA_W-1:0] rd_word_o
);

  `include "arp_assert.svh"

  if (NUM_CLK < 1 || NUM_CLK > MAX_CLK) begin : g_chk_num_clk
    $error("arp_regs_clkrst: NUM_CLK out of range");
  end
  if (NUM_RST < 1 || NUM_RST > MAX_RST) begin : g_chk_num_rst
    $error("arp_regs_clkrst: NUM_RST out of range");
  end
  if (CLK_WORDS != 2) begin : g_chk_clk_words
    $error("arp_regs_clkrst: CLK_WORDS must match the register map's address decode");
  end

  localparam logic CW_CFG = CLK_CFG[2];
  localparam logic CW_STATUS = CLK_STATUS[2];

  // CLK_STATUS field positions
  localparam int unsigned CLK_ST_GATE_OPEN = 0;
  localparam int unsigned CLK_ST_QREQN = 1;
  localparam int unsigned CLK_ST_CFG_BUSY = 2;
  localparam int unsigned CLK_ST_SRC_LSB = 4;
  localparam int unsigned CLK_ST_DIV_LSB = 8;

  localparam arp_clk_cfg_t CLK_CFG_RST = '{hyst: '0, autogate_en: 1'b1, div_m1: '0, src: '0};

  // Words of every clock and reset domain (zero where no field is mapped): the merges and the
  // read select take them inside this file, where their constant bits are seen
  logic [NUM_CLK-1:0][CLK_WORDS-1:0][DATA_W-1:0] clk_word;
  logic [NUM_RST-1:0][   DATA_W-1:0]             rst_word;

  // ----------------------------------------------------------------------------------------------
  // Per-clock registers
  // ----------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CLK; c++) begin : g_clk
    arp_clk_cfg_t              cfg_q;
    logic                      cfg_we;
    logic         [DATA_W-1:0] cfg_m;

    always_comb begin : p_clk_cfg_next
      cfg_we = clk_wr_i[c] && (clk_word_i == CW_CFG);
      cfg_m  = arp_wmerge(clk_word[c][CW_CFG], wdata_i, strb_i);
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        cfg_q <= CLK_CFG_RST;
      end else if (cfg_we) begin
        cfg_q.src         <= cfg_m[CLK_CFG_SRC_LSB+:SRC_W];
        cfg_q.div_m1      <= cfg_m[CLK_CFG_DIV_LSB+:DIV_W];
        cfg_q.autogate_en <= cfg_m[CLK_CFG_AUTOGATE];
        cfg_q.hyst        <= cfg_m[CLK_CFG_HYST_LSB+:CLK_HYST_W];
      end
    end

    always_comb begin : p_clk_words
      clk_word[c]                                       = '0;
      clk_word[c][CW_CFG][CLK_CFG_SRC_LSB+:SRC_W]       = cfg_q.src;
      clk_word[c][CW_CFG][CLK_CFG_DIV_LSB+:DIV_W]       = cfg_q.div_m1;
      clk_word[c][CW_CFG][CLK_CFG_AUTOGATE]             = cfg_q.autogate_en;
      clk_word[c][CW_CFG][CLK_CFG_HYST_LSB+:CLK_HYST_W] = cfg_q.hyst;
      clk_word[c][CW_STATUS][CLK_ST_GATE_OPEN]          = clk_sts_i[c].gate_open;
      clk_word[c][CW_STATUS][CLK_ST_QREQN]              = clk_sts_i[c].qreqn;
      clk_word[c][CW_STATUS][CLK_ST_CFG_BUSY]           = clk_sts_i[c].cfg_busy;
      clk_word[c][CW_STATUS][CLK_ST_SRC_LSB+:SRC_W]     = clk_sts_i[c].src;
      clk_word[c][CW_STATUS][CLK_ST_DIV_LSB+:DIV_W]     = clk_sts_i[c].div_m1;
    end

    assign clk_cfg_o[c] = cfg_q;
  end

  // ----------------------------------------------------------------------------------------------
  // Per reset domain registers
  // ----------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RST; r++) begin : g_rst
    arp_rst_cfg_t              cfg_q;
    logic         [DATA_W-1:0] cfg_m;

    always_comb begin : p_rst_cfg_next
      cfg_m = arp_wmerge(rst_word[r], wdata_i, strb_i);
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        cfg_q <= '0;
      end else if (rst_wr_i[r]) begin
        cfg_q.stage     <= cfg_m[RST_CFG_STAGE_LSB+:STAGE_W];
        cfg_q.sw_assert <= cfg_m[RST_CFG_SW_ASSERT];
      end
    end

    always_comb begin : p_rst_words
      rst_word[r]                             = '0;
      rst_word[r][RST_CFG_STAGE_LSB+:STAGE_W] = cfg_q.stage;
      rst_word[r][RST_CFG_SW_ASSERT]          = cfg_q.sw_assert;
      rst_word[r][RST_CFG_RELEASED]           = rst_released_i[r];
    end

    assign rst_cfg_o[r] = cfg_q;
  end

  // ----------------------------------------------------------------------------------------------
  // Read select: AND-OR of the one-hot selects (the words' constant zeros drop out)
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_rd_word
    rd_word_o = '0;
    for (int unsigned c = 0; c < NUM_CLK; c++) begin
      rd_word_o = rd_word_o | (clk_word[c][clk_word_i] & {DATA_W{clk_sel_i[c]}});
    end
    for (int unsigned r = 0; r < NUM_RST; r++) begin
      rd_word_o = rd_word_o | (rst_word[r] & {DATA_W{rst_sel_i[r]}});
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_clk_sel_onehot0, $onehot0(clk_sel_i), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rst_sel_onehot0, $onehot0(rst_sel_i), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_clk_wr_onehot0, $onehot0(clk_wr_i), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rst_wr_onehot0, $onehot0(rst_wr_i), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_one_block, !(|clk_wr_i && |rst_wr_i), aon_clk_i, aon_rst_ni)

endmodule
