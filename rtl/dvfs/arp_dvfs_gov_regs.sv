// Governor range register file: per DVFS domain GOV_CTRL, GOV_THR, GOV_HYST, GOV_PTS,
// GOV_STATUS, GOV_BUSY, GOV_DECS, GOV_EVT and GOV_CMD.
// Function : holds each governor's configuration, turns a GOV_CTRL write into a window restart
//            and GOV_CMD bit 0 into a clear of the decision counts, collects the request events
//            in GOV_EVT (write one to clear, a bit set by hardware in the cycle of a clear stays
//            set) and serves reads.
// Latency  : a configuration write, the restart and the clear are seen by the governor in the
//            cycle after the write strobe; read data is registered, valid in the cycle after rd
//            and held until the next rd; sub_rsp_o.evt[k] pulses in the cycle after a request
//            event of domain k's governor.
// Handshake: sub_req_i.wr and sub_req_i.rd are one-cycle strobes; the access class was checked in
//            apb_clk. evt_req_i is a one-cycle pulse.
module arp_dvfs_gov_regs
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_DVFS = 1,
    parameter int unsigned NUM_OPP  = 4
) (
    // Always-on clock and reset
    input  logic                                        aon_clk_i,
    input  logic                                        aon_rst_ni,   // also for assertions
    // Register block: accesses of the governor range, read data and interrupt events
    input  arp_sub_req_t                                sub_req_i,
    output arp_sub_rsp_t                                sub_rsp_o,
    // Governors, one per domain
    output arp_gov_cfg_t [NUM_DVFS-1:0]                 cfg_o,
    output logic         [NUM_DVFS-1:0]                 restart_o,    // one cycle: GOV_CTRL written
    output logic         [NUM_DVFS-1:0]                 dec_clr_o,    // one cycle: GOV_CMD bit 0
    input  arp_gov_sts_t [NUM_DVFS-1:0]                 sts_i,
    input  logic         [NUM_DVFS-1:0][GOV_BUSY_W-1:0] busy_cnt_i,
    input  logic         [NUM_DVFS-1:0][ GOV_DEC_W-1:0] up_decs_i,
    input  logic         [NUM_DVFS-1:0][ GOV_DEC_W-1:0] down_decs_i,
    input  logic         [NUM_DVFS-1:0]                 evt_req_i
);

  `include "arp_assert.svh"

  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_num_dvfs
    $error("arp_dvfs_gov_regs: NUM_DVFS out of range");
  end
  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_chk_num_opp
    $error("arp_dvfs_gov_regs: NUM_OPP out of range");
  end

  localparam int unsigned DOM_W = 2;  // domain index field of an offset
  // Implemented bits of each register (the rest read zero).
  localparam logic [DATA_W-1:0] CTRL_BITS = 32'h0000_00F7;
  localparam logic [DATA_W-1:0] THR_BITS = 32'h01FF_01FF;
  localparam logic [DATA_W-1:0] HYST_BITS = 32'h0000_FFFF;
  localparam logic [DATA_W-1:0] PTS_BITS = 32'h000F_0F0F;
  localparam logic [DATA_W-1:0] PTS_RST = arp_gov_pts_rst(NUM_OPP);

  // ----------------------------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------------------------
  logic [SUB_ADDR_W-1:0] addr;
  logic [     DOM_W-1:0] didx;  // domain
  logic [           7:0] off;  // offset inside the domain block
  logic                  sel_dom;  // an implemented domain

  assign addr    = {sub_req_i.addr[SUB_ADDR_W-1:2], 2'b00};
  assign didx    = addr[9:8];
  assign off     = addr[7:0];
  assign sel_dom = (32'(didx) < NUM_DVFS);

  logic [DATA_W-1:0] wmask;  // byte-lane write mask
  assign wmask = arp_strb_mask(sub_req_i.strb);

  // Merge of a write under the byte enables and the implemented bits.
  function automatic logic [DATA_W-1:0] f_wr(logic [DATA_W-1:0] cur, logic [DATA_W-1:0] wdata,
                                             logic [DATA_W-1:0] mask, logic [DATA_W-1:0] bits);
    return ((cur & ~mask) | (wdata & mask)) & bits;
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Per-domain registers
  // ----------------------------------------------------------------------------------------------
  logic [NUM_DVFS-1:0][DATA_W-1:0] ctrl_q;
  logic [NUM_DVFS-1:0][DATA_W-1:0] thr_q;
  logic [NUM_DVFS-1:0][DATA_W-1:0] hyst_q;
  logic [NUM_DVFS-1:0][DATA_W-1:0] pts_q;
  logic [NUM_DVFS-1:0]             evt_q;
  logic [NUM_DVFS-1:0]             restart_q;
  logic [NUM_DVFS-1:0]             clr_q;

  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_dom
    logic wr_dom;

    assign wr_dom = sub_req_i.wr && (32'(didx) == k);

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        ctrl_q[k] <= '0;
        thr_q[k]  <= GOV_THR_RST;
        hyst_q[k] <= GOV_HYST_RST;
        pts_q[k]  <= PTS_RST;
      end else if (wr_dom) begin
        if (off == GOV_CTRL) ctrl_q[k] <= f_wr(ctrl_q[k], sub_req_i.wdata, wmask, CTRL_BITS);
        if (off == GOV_THR) thr_q[k] <= f_wr(thr_q[k], sub_req_i.wdata, wmask, THR_BITS);
        if (off == GOV_HYST) hyst_q[k] <= f_wr(hyst_q[k], sub_req_i.wdata, wmask, HYST_BITS);
        if (off == GOV_PTS) pts_q[k] <= f_wr(pts_q[k], sub_req_i.wdata, wmask, PTS_BITS);
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        restart_q[k] <= 1'b0;
        clr_q[k]     <= 1'b0;
      end else begin
        restart_q[k] <= wr_dom && (off == GOV_CTRL);
        clr_q[k]     <= wr_dom && (off == GOV_CMD) && sub_req_i.wdata[0];
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        evt_q[k] <= 1'b0;
      end else begin
        evt_q[k] <= (evt_q[k] && !(wr_dom && (off == GOV_EVT) && sub_req_i.strb[0] &&
                                   sub_req_i.wdata[GOV_EVT_REQ])) || evt_req_i[k];
      end
    end

    assign cfg_o[k].en       = ctrl_q[k][GOV_CTRL_EN];
    assign cfg_o[k].sel      = ctrl_q[k][GOV_CTRL_SEL];
    assign cfg_o[k].jump     = ctrl_q[k][GOV_CTRL_JUMP];
    assign cfg_o[k].wexp     = ctrl_q[k][GOV_CTRL_WEXP_LSB+:GOV_WEXP_W];
    assign cfg_o[k].up_thr   = thr_q[k][GOV_UTIL_W-1:0];
    assign cfg_o[k].down_thr = thr_q[k][16+:GOV_UTIL_W];
    assign cfg_o[k].up_n     = hyst_q[k][GOV_RUN_W-1:0];
    assign cfg_o[k].down_n   = hyst_q[k][GOV_RUN_W+:GOV_RUN_W];
    assign cfg_o[k].min_pt   = pts_q[k][OPP_W-1:0];
    assign cfg_o[k].max_pt   = pts_q[k][8+:OPP_W];
    assign cfg_o[k].up_pt    = pts_q[k][16+:OPP_W];
    assign restart_o[k]      = restart_q[k];
    assign dec_clr_o[k]      = clr_q[k];
  end

  // ----------------------------------------------------------------------------------------------
  // Read data: per-domain select by offset, then the domain, into one register
  // ----------------------------------------------------------------------------------------------
  logic [NUM_DVFS-1:0][DATA_W-1:0] dom_rd;

  always_comb begin
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      unique case (off)
        GOV_CTRL:   dom_rd[k] = ctrl_q[k];
        GOV_THR:    dom_rd[k] = thr_q[k];
        GOV_HYST:   dom_rd[k] = hyst_q[k];
        GOV_PTS:    dom_rd[k] = pts_q[k];
        GOV_STATUS: dom_rd[k] = DATA_W'(sts_i[k]);
        GOV_BUSY:   dom_rd[k] = DATA_W'(busy_cnt_i[k]);
        GOV_DECS:   dom_rd[k] = {down_decs_i[k], up_decs_i[k]};
        GOV_EVT:    dom_rd[k] = DATA_W'(evt_q[k]);
        default:    dom_rd[k] = '0;
      endcase
    end
  end

  // Read register and interrupt events: bit k, a request of domain k's governor (each DVFS
  // domain is its own instance of the interrupt source)
  arp_sub_rsp #(
      .NUM_INST(NUM_DVFS),
      .IDX_W   (DOM_W),
      .EVT_N   (NUM_DVFS),
      .EVT_REG (1'b1)
  ) u_rsp (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .rd_i      (sub_req_i.rd),
      .rdata_i   (dom_rd),
      .idx_i     (didx),
      .evt_i     (evt_req_i),
      .sub_rsp_o (sub_rsp_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  logic wr_mapped;  // a writable register of this range
  logic rd_mapped;  // a readable register of this range

  assign wr_mapped = sel_dom && ((off == GOV_CTRL) || (off == GOV_THR) || (off == GOV_HYST) ||
                                 (off == GOV_PTS) || (off == GOV_EVT) || (off == GOV_CMD));
  assign rd_mapped = sel_dom && ((off == GOV_CTRL) || (off == GOV_THR) || (off == GOV_HYST) ||
                                 (off == GOV_PTS) || (off == GOV_EVT) || (off == GOV_STATUS) ||
                                 (off == GOV_BUSY) || (off == GOV_DECS) || (off == GOV_CMD));

  `ARP_ASSERT_EXPR(a_no_wr_rd, !(sub_req_i.wr && sub_req_i.rd), aon_clk_i, aon_rst_ni)
  // Only RW, W1C and CMD registers are written (the class is checked in apb_clk).
  `ARP_ASSERT_EXPR(a_wr_class, !sub_req_i.wr || wr_mapped, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_mapped, !sub_req_i.rd || rd_mapped, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {sub_rsp_o, cfg_o, restart_o, dec_clr_o}, aon_clk_i, aon_rst_ni)

endmodule
