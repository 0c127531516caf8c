// Clock monitor range register file (range 14): one block per monitor.
// Function : PLL p's monitor at CM_M_STRIDE * p (p < NUM_PLL), the reference clock's at
//            CM_REF_BASE; in each block CM_CTRL, CM_WIN, CM_LOW, CM_HIGH (RW, byte enables
//            honoured), CM_STATUS (the monitor's status, read as it is) and CM_EVT (the monitor's
//            fault pulses, sticky, write one to clear, a pulse in the cycle of a clear wins).
//            Monitor m is m < NUM_PLL for PLL m and NUM_PLL for the reference clock (no
//            fallback: its FB_EN reads zero).
// Latency  : a write loads its register at the end of the strobe's cycle (the monitor sees it in
//            the next cycle); read data registered, valid in the cycle after rd and held until
//            the next rd; sub_rsp_o.evt[m] is monitor m's fault pulse of this cycle (the monitor
//            drives it from a flop), the interrupt source's instance m.
// Handshake: sub_req_i.wr and sub_req_i.rd are one-cycle strobes; the access class was checked
//            in apb_clk, so only RW and W1C registers of mapped blocks are written.
module arp_clkmon_regs
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_PLL = 2
) (
    // Always-on clock and reset
    input  logic                     aon_clk_i,
    input  logic                     aon_rst_ni,
    // Register block: accesses of the range, read data and interrupt events
    input  arp_sub_req_t             sub_req_i,
    output arp_sub_rsp_t             sub_rsp_o,
    // Monitors: configuration, status and fault pulses (index NUM_PLL: the reference clock)
    output arp_cm_cfg_t  [NUM_PLL:0] cfg_o,
    input  arp_cm_sts_t  [NUM_PLL:0] sts_i,
    input  arp_cm_evt_t  [NUM_PLL:0] evt_i
);

  `include "arp_assert.svh"

  if (NUM_PLL < 1 || NUM_PLL > MAX_PLL) begin : g_chk_num_pll
    $error("arp_clkmon_regs: NUM_PLL out of range");
  end

  localparam int unsigned NUM_MON = NUM_PLL + 1;
  localparam int unsigned MON_W = 4;  // monitor index
  localparam int unsigned REF = NUM_PLL;  // the reference clock's monitor

  // ----------------------------------------------------------------------------------------------
  // Address decode: the block's monitor and the word inside it
  // ----------------------------------------------------------------------------------------------
  logic [SUB_ADDR_W-1:0] addr;
  logic                  sel_ref;
  logic                  sel_pll;
  logic [     MON_W-1:0] mon;  // monitor addressed
  logic [           4:0] word;

  always_comb begin : p_decode
    addr    = {sub_req_i.addr[SUB_ADDR_W-1:2], 2'b00};
    word    = addr[4:0];
    sel_ref = (addr[9:5] == CM_REF_IDX);
    sel_pll = (addr[9:8] == 2'b00) && (32'(addr[7:5]) < NUM_PLL);
    mon     = sel_ref ? MON_W'(REF) : MON_W'(addr[7:5]);
  end

  // ----------------------------------------------------------------------------------------------
  // Registers of each monitor
  // ----------------------------------------------------------------------------------------------
  logic [NUM_MON-1:0]               en_q;
  logic [NUM_MON-1:0]               fb_q;
  logic [NUM_MON-1:0][CM_RUN_W-1:0] run_q;
  logic [NUM_MON-1:0][CM_WIN_W-1:0] win_q;
  logic [NUM_MON-1:0][CM_CNT_W-1:0] low_q;
  logic [NUM_MON-1:0][CM_CNT_W-1:0] high_q;
  logic [NUM_MON-1:0][         1:0] evt_q;  // [0] range, [1] no-edge fault
  logic [NUM_MON-1:0][  DATA_W-1:0] rd_word;  // word at the offset, in each block
  logic [NUM_MON-1:0]               evt_any;

  for (genvar m = 0; m < NUM_MON; m++) begin : g_mon
    localparam bit HAS_FB = (m != REF);
    logic              blk;  // this monitor's block is addressed
    logic              wr;
    logic [DATA_W-1:0] ctrl_word;
    logic [DATA_W-1:0] ctrl_m;
    logic [DATA_W-1:0] win_m;
    logic [DATA_W-1:0] low_m;
    logic [DATA_W-1:0] high_m;
    logic [DATA_W-1:0] sts_word;
    logic [       1:0] evt_set;

    assign blk = (sel_ref || sel_pll) && (32'(mon) == m);
    assign wr  = sub_req_i.wr && blk;

    always_comb begin : p_words
      ctrl_word = '0;
      ctrl_word[CM_CTRL_EN] = en_q[m];
      ctrl_word[CM_CTRL_FB_EN] = fb_q[m];
      ctrl_word[CM_CTRL_RUN_LSB+:CM_RUN_W] = run_q[m];
      ctrl_m = arp_wmerge(ctrl_word, sub_req_i.wdata, sub_req_i.strb);
      win_m = arp_wmerge(DATA_W'(win_q[m]), sub_req_i.wdata, sub_req_i.strb);
      low_m = arp_wmerge(DATA_W'(low_q[m]), sub_req_i.wdata, sub_req_i.strb);
      high_m = arp_wmerge(DATA_W'(high_q[m]), sub_req_i.wdata, sub_req_i.strb);
      sts_word = '0;
      sts_word[CM_CNT_W-1:0] = sts_i[m].count;
      sts_word[CM_ST_NO_ANS] = sts_i[m].no_ans;
      sts_word[CM_ST_OOR] = sts_i[m].oor;
      sts_word[CM_ST_JUDGED] = sts_i[m].judged;
      sts_word[CM_ST_JUDGE] = sts_i[m].judge;
      sts_word[CM_ST_RUN_LSB+:CM_RUN_W] = sts_i[m].run;
      evt_set = {evt_i[m].no_edge, evt_i[m].range};
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        en_q[m]   <= 1'b0;
        fb_q[m]   <= 1'b0;
        run_q[m]  <= '0;
        win_q[m]  <= CM_WIN_W'(CM_WIN_RST);
        low_q[m]  <= '0;
        high_q[m] <= CM_CNT_W'(CM_HIGH_RST);
      end else if (wr) begin
        unique case (word)
          CM_CTRL: begin
            en_q[m]  <= ctrl_m[CM_CTRL_EN];
            fb_q[m]  <= HAS_FB && ctrl_m[CM_CTRL_FB_EN];
            run_q[m] <= ctrl_m[CM_CTRL_RUN_LSB+:CM_RUN_W];
          end
          CM_WIN:  win_q[m] <= win_m[CM_WIN_W-1:0];
          CM_LOW:  low_q[m] <= low_m[CM_CNT_W-1:0];
          CM_HIGH: high_q[m] <= high_m[CM_CNT_W-1:0];
          default: ;
        endcase
      end
    end

    // CM_EVT: sticky, write one to clear, a fault in the cycle of a clear stays set
    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        evt_q[m] <= '0;
      end else begin
        evt_q[m] <= 2'(arp_w1c_next(
            DATA_W'(evt_q[m]),
            DATA_W'(evt_set),
            wr && (word == CM_EVT),
            sub_req_i.wdata,
            sub_req_i.strb
        ));
      end
    end

    always_comb begin : p_rd_word
      unique case (word)
        CM_CTRL:   rd_word[m] = ctrl_word;
        CM_WIN:    rd_word[m] = DATA_W'(win_q[m]);
        CM_LOW:    rd_word[m] = DATA_W'(low_q[m]);
        CM_HIGH:   rd_word[m] = DATA_W'(high_q[m]);
        CM_STATUS: rd_word[m] = sts_word;
        CM_EVT:    rd_word[m] = DATA_W'(evt_q[m]);
        default:   rd_word[m] = '0;
      endcase
    end

    assign evt_any[m] = evt_i[m].range || evt_i[m].no_edge;

    // The merged words' bits above each field are not stored
    logic unused_hi;
    assign unused_hi = ^{win_m[DATA_W-1:CM_WIN_W], low_m[DATA_W-1:CM_CNT_W],
                         high_m[DATA_W-1:CM_CNT_W]};

    assign cfg_o[m].en = en_q[m];
    assign cfg_o[m].fb_en = fb_q[m];
    assign cfg_o[m].run = run_q[m];
    assign cfg_o[m].win = win_q[m];
    assign cfg_o[m].low = low_q[m];
    assign cfg_o[m].high = high_q[m];
  end

  // Read register and events: monitor mon's word; the events come from the monitors' flops
  arp_sub_rsp #(
      .NUM_INST(NUM_MON),
      .IDX_W   (MON_W),
      .EVT_N   (NUM_MON),
      .EVT_REG (1'b0)
  ) u_rsp (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .rd_i      (sub_req_i.rd),
      .rdata_i   (rd_word),
      .idx_i     (mon),
      .evt_i     (evt_any),
      .sub_rsp_o (sub_rsp_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  logic wr_mapped;  // a writable register of a mapped block
  logic rd_mapped;  // a readable register of a mapped block

  assign wr_mapped = (sel_ref || sel_pll) && ((word == CM_CTRL) || (word == CM_WIN) ||
                     (word == CM_LOW) || (word == CM_HIGH) || (word == CM_EVT));
  assign rd_mapped = wr_mapped || ((sel_ref || sel_pll) && (word == CM_STATUS));

  `ARP_ASSERT_EXPR(a_no_wr_rd, !(sub_req_i.wr && sub_req_i.rd), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_wr_class, !sub_req_i.wr || wr_mapped, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_mapped, !sub_req_i.rd || rd_mapped, aon_clk_i, aon_rst_ni)
  // The reference clock's monitor has no fallback
  `ARP_ASSERT_EXPR(a_ref_no_fb, !fb_q[REF], aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {sub_rsp_o, cfg_o}, aon_clk_i, aon_rst_ni)

  // Address bits [1:0] are zero
  logic unused_bits;
  assign unused_bits = ^sub_req_i.addr[1:0];

endmodule
