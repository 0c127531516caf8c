// Trace buffer range register file (range 13, secure only).
// Function : TR_CTRL, TR_TYPE_EN, TR_PD_MASK, TR_TRIG_TYPES, TR_TRIG_POST and TR_RPTR (RW, byte
//            enables honoured), the status words (TR_STATUS, TR_TRIG_POS, TR_LOST, TR_INFO), the
//            data words of the software read and TR_CMD (restart, lost-count clear). A write of
//            TR_RPTR loads the read pointer and fetches that word; a read of TR_DATA_HI returns
//            the fetched word's upper half, advances the pointer and fetches the next word (a
//            fetch only once the clear walk is done). The data words read zero until a fetch.
// Latency  : a write is seen by the datapath in the cycle after its strobe, a fetch reads the RAM
//            in the strobe's cycle; read data is registered, valid in the cycle after rd and held
//            until the next rd; sub_rsp_o.evt[0] is the datapath's stop event flop.
// Handshake: sub_req_i.wr and sub_req_i.rd are one-cycle strobes, the access class checked in
//            apb_clk (only RW and CMD writes, only mapped reads, only secure accesses).
module arp_trace_regs
  import arp_pkg::*;
  import arp_reg_pkg::*;
  import arp_trace_pkg::*;
#(
    parameter int unsigned NUM_PD = 3,
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned AW     = $clog2(DEPTH),
    parameter int unsigned N_SRC  = 17
) (
    // Always-on clock and reset
    input  logic                        aon_clk_i,
    input  logic                        aon_rst_ni,
    // Register block: accesses of the trace range, read data and the stop event
    input  arp_sub_req_t                sub_req_i,
    output arp_sub_rsp_t                sub_rsp_o,
    // Datapath: configuration, restart and lost-count clear (pulses), fetch (pulse) and its word
    output arp_tr_cfg_t                 cfg_o,
    output logic                        restart_o,
    output logic                        lost_clr_o,
    output logic                        fetch_o,
    output logic         [      AW-1:0] fetch_addr_o,
    // Datapath: status, the RAM's read data and the stop event (pulse)
    input  arp_tr_sts_t                 sts_i,
    input  logic         [TR_REC_W-1:0] rdata_i,
    input  logic                        stop_evt_i
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_trace_regs: NUM_PD out of range");
  end
  if (DEPTH < 128 || DEPTH > 1024 || (DEPTH & (DEPTH - 1)) != 0) begin : g_chk_depth
    $error("arp_trace_regs: DEPTH must be a power of two from 128 to 1024");
  end
  if (AW != $clog2(DEPTH)) begin : g_chk_aw
    $error("arp_trace_regs: AW must be log2(DEPTH)");
  end
  if (N_SRC < 2 || N_SRC > 255) begin : g_chk_n_src
    $error("arp_trace_regs: N_SRC out of range");
  end

  localparam logic [TR_TYPE_SET_W-1:0] TYPE_MASK = TR_TYPE_SET_W'((1 << TR_NUM_TYPE) - 1);

  // ----------------------------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------------------------
  logic [SUB_ADDR_W-1:0] addr;
  logic                  wr;
  logic                  rd;

  assign addr = {sub_req_i.addr[SUB_ADDR_W-1:2], 2'b00};
  assign wr   = sub_req_i.wr;
  assign rd   = sub_req_i.rd;

  // ----------------------------------------------------------------------------------------------
  // RW registers
  // ----------------------------------------------------------------------------------------------
  logic [              2:0] ctrl_q;
  logic [TR_TYPE_SET_W-1:0] type_en_q;
  logic [       NUM_PD-1:0] pd_mask_q;
  logic [TR_TYPE_SET_W-1:0] trig_types_q;
  logic [    TR_POST_W-1:0] trig_post_q;
  logic [           AW-1:0] rptr_q;
  logic [           AW-1:0] rptr_d;
  logic                     data_valid_q;
  logic [           AW-1:0] rptr_next;  // the pointer after a data read
  logic [       DATA_W-1:0] wm_ctrl;  // each register merged with the write under its strobes
  logic [       DATA_W-1:0] wm_type_en;
  logic [       DATA_W-1:0] wm_pd_mask;
  logic [       DATA_W-1:0] wm_trig_types;
  logic [       DATA_W-1:0] wm_trig_post;
  logic [       DATA_W-1:0] wm_rptr;

  assign rptr_next     = rptr_q + AW'(1);
  assign wm_ctrl       = arp_wmerge(DATA_W'(ctrl_q), sub_req_i.wdata, sub_req_i.strb);
  assign wm_type_en    = arp_wmerge(DATA_W'(type_en_q), sub_req_i.wdata, sub_req_i.strb);
  assign wm_pd_mask    = arp_wmerge(DATA_W'(pd_mask_q), sub_req_i.wdata, sub_req_i.strb);
  assign wm_trig_types = arp_wmerge(DATA_W'(trig_types_q), sub_req_i.wdata, sub_req_i.strb);
  assign wm_trig_post  = arp_wmerge(DATA_W'(trig_post_q), sub_req_i.wdata, sub_req_i.strb);
  assign wm_rptr       = arp_wmerge(DATA_W'(rptr_q), sub_req_i.wdata, sub_req_i.strb);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      ctrl_q       <= '0;
      type_en_q    <= TYPE_MASK;
      pd_mask_q    <= '1;
      trig_types_q <= '0;
      trig_post_q  <= '0;
    end else if (wr) begin
      unique case (addr)
        TR_CTRL:       ctrl_q <= wm_ctrl[2:0];
        TR_TYPE_EN:    type_en_q <= wm_type_en[TR_TYPE_SET_W-1:0] & TYPE_MASK;
        TR_PD_MASK:    pd_mask_q <= wm_pd_mask[NUM_PD-1:0];
        TR_TRIG_TYPES: trig_types_q <= wm_trig_types[TR_TYPE_SET_W-1:0] & TYPE_MASK;
        TR_TRIG_POST:  trig_post_q <= wm_trig_post[TR_POST_W-1:0];
        default:       ;
      endcase
    end
  end

  // Read pointer and fetch: a TR_RPTR write, or a TR_DATA_HI read, which advances it
  logic rptr_wr_en;
  logic data_hi_rd;

  assign rptr_wr_en   = wr && (addr == TR_RPTR);
  assign data_hi_rd   = rd && (addr == TR_DATA_HI);
  assign rptr_d       = rptr_wr_en ? wm_rptr[AW-1:0] : (data_hi_rd ? rptr_next : rptr_q);
  assign fetch_o      = (rptr_wr_en || data_hi_rd) && sts_i.init_done;
  assign fetch_addr_o = rptr_d;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rptr_q       <= '0;
      data_valid_q <= 1'b0;
    end else begin
      rptr_q <= rptr_d;
      if (fetch_o) data_valid_q <= 1'b1;
    end
  end

  // Commands: restart (bit 0), lost-count clear (bit 1, or with the restart)
  logic cmd_wr;

  assign cmd_wr = wr && (addr == TR_CMD);
  assign restart_o = cmd_wr && sub_req_i.wdata[TR_CMD_RESTART];
  assign lost_clr_o = cmd_wr && (sub_req_i.wdata[TR_CMD_RESTART] ||
                                 sub_req_i.wdata[TR_CMD_LOST_CLR]);

  always_comb begin : p_cfg
    cfg_o            = '0;
    cfg_o.en         = ctrl_q[TR_CTRL_EN];
    cfg_o.stop       = ctrl_q[TR_CTRL_STOP];
    cfg_o.trig_en    = ctrl_q[TR_CTRL_TRIG_EN];
    cfg_o.type_en    = type_en_q;
    cfg_o.pd_mask    = MAX_PD'(pd_mask_q);
    cfg_o.trig_types = trig_types_q;
    cfg_o.trig_post  = trig_post_q;
  end

  // ----------------------------------------------------------------------------------------------
  // Read data
  // ----------------------------------------------------------------------------------------------
  logic [DATA_W-1:0] word;
  logic [DATA_W-1:0] status;
  logic              active;

  assign active = ctrl_q[TR_CTRL_EN] && sts_i.init_done && !sts_i.stop_full && !sts_i.stop_trig;

  always_comb begin : p_status
    status                           = '0;
    status[TR_ST_INIT_DONE]          = sts_i.init_done;
    status[TR_ST_ACTIVE]             = active;
    status[TR_ST_WRAP]               = sts_i.wrap;
    status[TR_ST_STOP_FULL]          = sts_i.stop_full;
    status[TR_ST_STOP_TRIG]          = sts_i.stop_trig;
    status[TR_ST_TRIG_LSB+:2]        = sts_i.trig_st;
    status[TR_ST_DATA_VALID]         = data_valid_q;
    status[TR_ST_WPTR_LSB+:TR_PTR_W] = sts_i.wptr;
  end

  always_comb begin : p_word
    unique case (addr)
      TR_CTRL:       word = DATA_W'(ctrl_q);
      TR_TYPE_EN:    word = DATA_W'(type_en_q);
      TR_PD_MASK:    word = DATA_W'(pd_mask_q);
      TR_TRIG_TYPES: word = DATA_W'(trig_types_q);
      TR_TRIG_POST:  word = DATA_W'(trig_post_q);
      TR_STATUS:     word = status;
      TR_TRIG_POS:   word = {sts_i.trig_valid, 15'h0, sts_i.trig_pos};
      TR_LOST:       word = DATA_W'(sts_i.lost);
      TR_RPTR:       word = DATA_W'(rptr_q);
      TR_DATA_LO:    word = data_valid_q ? rdata_i[DATA_W-1:0] : '0;
      TR_DATA_HI:    word = data_valid_q ? rdata_i[TR_REC_W-1:DATA_W] : '0;
      TR_INFO:       word = {8'h00, 8'(N_SRC), 16'(DEPTH)};
      default:       word = '0;
    endcase
  end

  arp_sub_rsp #(
      .NUM_INST(1),
      .IDX_W   (1),
      .EVT_N   (1),
      .EVT_REG (1'b0)
  ) u_rsp (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .rd_i      (rd),
      .rdata_i   (word),
      .idx_i     (1'b0),
      .evt_i     (stop_evt_i),
      .sub_rsp_o (sub_rsp_o)
  );

  // The merged words' bits past each register's field
  logic unused_bits;
  assign unused_bits = ^{wm_ctrl[DATA_W-1:3], wm_type_en[DATA_W-1:TR_TYPE_SET_W],
                         wm_pd_mask, wm_trig_types[DATA_W-1:TR_TYPE_SET_W],
                         wm_trig_post[DATA_W-1:TR_POST_W], wm_rptr[DATA_W-1:AW],
                         sub_req_i.addr[1:0], sub_req_i.wdata};

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_one_access, !(wr && rd), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_wr_class, !wr || (arp_trace_class(addr) inside {RC_RW, RC_CMD}), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_class, !rd || (arp_trace_class(addr) != RC_UNMAPPED), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {cfg_o, restart_o, lost_clr_o, fetch_o, sub_rsp_o}, aon_clk_i,
                    aon_rst_ni)
  `ARP_COVER(c_fetch_hi, data_hi_rd && sts_i.init_done, aon_clk_i, aon_rst_ni)

endmodule
