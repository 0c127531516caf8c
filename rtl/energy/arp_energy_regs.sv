// Register file of the energy unit's two ranges.
// Function : energy range (port 0), power domain d at 0x20 d: EN_CNT_LO (a read takes the
//            snapshot of the high word), EN_CNT_HI (the snapshot), EN_W_ON, EN_W_RET, EN_W_OFF,
//            EN_CMD (counter clear) and EN_PW. Second energy range (port 1), DVFS domain k at
//            0x80 k: EB_CTRL, EB_GROUP, EB_BUDGET, EB_RELEASE, EB_STATUS, EB_EVT (write one to
//            clear; a decision event in the cycle of a clear stays set), EB_LAST_LO (a read takes
//            the snapshot), EB_LAST_HI and the power factors EB_PF_j.
// Latency  : a register write shows in the cycle after its strobe; w_wr_o, pf_wr_o and clr_o are
//            in the strobe's cycle; read data is registered, valid in the cycle after rd and held
//            until the next rd; the EB_EVT bits and sub_rsp_o[1].evt[k] show a decision's events
//            in the cycle after the decision.
// Handshake: sub_req_i[*].wr and .rd are one-cycle strobes; the access class was checked in
//            apb_clk.
module arp_energy_regs
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned                            NUM_PD   = 3,
    parameter int unsigned                            NUM_DVFS = 1,
    parameter int unsigned                            NUM_OPP  = 4,
    // Reset value of each DVFS domain's budget group
    parameter logic        [MAX_DVFS-1:0][MAX_PD-1:0] GRP_RST  = '0
) (
    // Always-on clock and reset
    input  logic                                                     aon_clk_i,
    input  logic                                                     aon_rst_ni,
    // Register block: [0] energy range, [1] second energy range
    input  arp_sub_req_t    [         1:0]                           sub_req_i,
    output arp_sub_rsp_t    [         1:0]                           sub_rsp_o,
    // Per power domain: weights, their write strobe, counter clear, status for reads
    output arp_en_w_t       [  NUM_PD-1:0]                           w_o,
    output logic            [  NUM_PD-1:0]                           w_wr_o,
    output logic            [  NUM_PD-1:0]                           clr_o,
    input  arp_en_cnt_t     [  NUM_PD-1:0]                           cnt_i,
    input  logic            [  NUM_PD-1:0][EN_PW_W-1:0]              pw_i,
    input  arp_en_cls_e     [  NUM_PD-1:0]                           cls_i,
    input  logic            [  NUM_PD-1:0]                           pend_i,
    // Per DVFS domain: power factors and their write strobe, budget configuration, status, events
    output logic            [NUM_DVFS-1:0][NUM_OPP-1:0][EN_PF_W-1:0] pf_o,
    output logic            [NUM_DVFS-1:0]                           pf_wr_o,
    output arp_en_bud_cfg_t [NUM_DVFS-1:0]                           bud_cfg_o,
    input  arp_en_bud_sts_t [NUM_DVFS-1:0]                           bud_sts_i,
    input  arp_en_bud_evt_t [NUM_DVFS-1:0]                           bud_evt_i
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_energy_regs: NUM_PD out of range");
  end
  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_num_dvfs
    $error("arp_energy_regs: NUM_DVFS out of range");
  end
  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_chk_num_opp
    $error("arp_energy_regs: NUM_OPP out of range");
  end

  localparam int unsigned EVT_W = 3;  // EB_EVT bits
  localparam int unsigned LAST_HI_W = EN_WE_W - DATA_W;
  localparam int unsigned CNT_HI_W = EN_CNT_W - DATA_W;  // counter bits in EN_CNT_HI
  localparam logic [DATA_W-1:0] CTRL_MASK = 32'h0F0F_1F01;  // implemented EB_CTRL bits

  // ----------------------------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------------------------
  arp_sub_req_t              rq0;
  arp_sub_req_t              rq1;
  logic         [       4:0] didx;  // power domain (energy range)
  logic         [       4:0] off0;
  logic         [       1:0] kidx;  // DVFS domain (second energy range)
  logic         [       6:0] off1;
  logic                      pf_sel;  // an EB_PF word
  logic         [       2:0] pfj;  // j of EB_PF_j
  logic         [DATA_W-1:0] wmask0;
  logic         [DATA_W-1:0] wmask1;

  assign rq0    = sub_req_i[0];
  assign rq1    = sub_req_i[1];
  assign didx   = rq0.addr[9:5];
  assign off0   = {rq0.addr[4:2], 2'b00};
  assign kidx   = rq1.addr[8:7];
  assign off1   = {rq1.addr[6:2], 2'b00};
  assign pf_sel = (off1[6:5] == EB_PF0[6:5]);
  assign pfj    = off1[4:2];
  assign wmask0 = arp_strb_mask(rq0.strb);
  assign wmask1 = arp_strb_mask(rq1.strb);

  // ----------------------------------------------------------------------------------------------
  // Energy range: weights, clear, snapshots
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0][DATA_W-1:0] w_on_q;
  logic [NUM_PD-1:0][DATA_W-1:0] w_ret_q;
  logic [NUM_PD-1:0][EN_W_W-1:0] w_off_q;
  logic [NUM_PD-1:0][CNT_HI_W:0] snap_q;  // {saturated, counter bits 47:32} at the last LO read
  logic [EN_CNT_W:0]             cval;  // {saturated, value} of the addressed domain's counter
  logic                          rd_lo;  // a read of EN_CNT_LO

  assign rd_lo = rq0.rd && (off0 == EN_CNT_LO);

  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd
    logic wr_d;

    assign wr_d = rq0.wr && (32'(didx) == d);

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        w_on_q[d] <= EN_W_ON_RST;
      end else if (wr_d && (off0 == EN_W_ON)) begin
        w_on_q[d] <= arp_wmerge(w_on_q[d], rq0.wdata, rq0.strb);
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        w_ret_q[d] <= EN_W_RET_RST;
      end else if (wr_d && (off0 == EN_W_RET)) begin
        w_ret_q[d] <= arp_wmerge(w_ret_q[d], rq0.wdata, rq0.strb);
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        w_off_q[d] <= EN_W_OFF_RST[EN_W_W-1:0];
      end else if (wr_d && (off0 == EN_W_OFF)) begin
        w_off_q[d] <= (w_off_q[d] & ~wmask0[EN_W_W-1:0]) | (rq0.wdata[EN_W_W-1:0] &
                                                            wmask0[EN_W_W-1:0]);
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        snap_q[d] <= '0;
      end else if (rd_lo && (32'(didx) == d)) begin
        snap_q[d] <= {cval[EN_CNT_W], cval[EN_CNT_W-1:DATA_W]};
      end
    end

    assign w_o[d].on_run = w_on_q[d][EN_W_W-1:0];
    assign w_o[d].on_idle = w_on_q[d][DATA_W-1:EN_W_W];
    assign w_o[d].mem_ret = w_ret_q[d][EN_W_W-1:0];
    assign w_o[d].full_ret = w_ret_q[d][DATA_W-1:EN_W_W];
    assign w_o[d].off = w_off_q[d];
    assign w_wr_o[d] = wr_d && ((off0 == EN_W_ON) || (off0 == EN_W_RET) || (off0 == EN_W_OFF));
    assign clr_o[d] = wr_d && (off0 == EN_CMD) && rq0.wdata[0];
  end

  // ----------------------------------------------------------------------------------------------
  // Energy range read data: the addressed domain's fields (AND-OR), then the word
  // ----------------------------------------------------------------------------------------------
  arp_en_cnt_t                cnt_m;
  logic        [  DATA_W-1:0] won_m;
  logic        [  DATA_W-1:0] wret_m;
  logic        [  EN_W_W-1:0] woff_m;
  logic        [  CNT_HI_W:0] snap_m;
  logic        [ EN_PW_W-1:0] pw_m;
  logic        [EN_CLS_W-1:0] cls_m;
  logic                       pend_m;
  logic        [  DATA_W-1:0] rdata0_d;

  always_comb begin : p_rd0_mux
    cnt_m  = '0;
    won_m  = '0;
    wret_m = '0;
    woff_m = '0;
    snap_m = '0;
    pw_m   = '0;
    cls_m  = '0;
    pend_m = 1'b0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      if (32'(didx) == d) begin
        cnt_m  = cnt_i[d];
        won_m  = w_on_q[d];
        wret_m = w_ret_q[d];
        woff_m = w_off_q[d];
        snap_m = snap_q[d];
        pw_m   = pw_i[d];
        cls_m  = cls_i[d];
        pend_m = pend_i[d];
      end
    end
  end

  assign cval = arp_en_cnt_val(cnt_m);

  always_comb begin : p_rd0_word
    rdata0_d = '0;
    unique case (off0)
      EN_CNT_LO: rdata0_d = cval[DATA_W-1:0];
      EN_CNT_HI: begin
        rdata0_d[CNT_HI_W-1:0]  = snap_m[CNT_HI_W-1:0];
        rdata0_d[EN_CNT_HI_SAT] = snap_m[CNT_HI_W];
      end
      EN_W_ON:   rdata0_d = won_m;
      EN_W_RET:  rdata0_d = wret_m;
      EN_W_OFF:  rdata0_d = DATA_W'(woff_m);
      EN_PW: begin
        rdata0_d[EN_PW_W-1:0]             = pw_m;
        rdata0_d[EN_PW_CLS_LSB+:EN_CLS_W] = cls_m;
        rdata0_d[EN_PW_PEND]              = pend_m;
      end
      default:   rdata0_d = '0;
    endcase
  end

  // The energy counter range has no interrupt source
  arp_sub_rsp #(
      .EVT_N  (1),
      .EVT_REG(1'b0)
  ) u_rsp0 (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .rd_i      (rq0.rd),
      .rdata_i   (rdata0_d),
      .idx_i     (1'b0),
      .evt_i     (1'b0),
      .sub_rsp_o (sub_rsp_o[0])
  );

  // ----------------------------------------------------------------------------------------------
  // Second energy range: budget registers, events, last-window snapshot, power factors
  // ----------------------------------------------------------------------------------------------
  logic [NUM_DVFS-1:0][   DATA_W-1:0]              ctrl_q;
  logic [NUM_DVFS-1:0][   NUM_PD-1:0]              grp_q;
  logic [NUM_DVFS-1:0][ EN_BUD_W-1:0]              bud_q;
  logic [NUM_DVFS-1:0][ EN_BUD_W-1:0]              rel_q;
  logic [NUM_DVFS-1:0][    EVT_W-1:0]              evt_q;
  logic [NUM_DVFS-1:0]                             evt_any;  // a decision's event of domain k
  logic [NUM_DVFS-1:0][LAST_HI_W-1:0]              lsnap_q;
  logic [NUM_DVFS-1:0][  NUM_OPP-1:0][EN_PF_W-1:0] pf_q;

  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_dv
    logic             wr_k;
    logic [EVT_W-1:0] evt_set;

    assign wr_k = rq1.wr && (32'(kidx) == k);

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        ctrl_q[k] <= EB_CTRL_RST & CTRL_MASK;
        grp_q[k]  <= GRP_RST[k][NUM_PD-1:0];
        bud_q[k]  <= EB_BUDGET_RST;
        rel_q[k]  <= EB_RELEASE_RST;
      end else if (wr_k) begin
        if (off1 == EB_CTRL) ctrl_q[k] <= arp_wmerge(ctrl_q[k], rq1.wdata, rq1.strb) & CTRL_MASK;
        if (off1 == EB_GROUP) begin
          grp_q[k] <= NUM_PD'(arp_wmerge(DATA_W'(grp_q[k]), rq1.wdata, rq1.strb));
        end
        if (off1 == EB_BUDGET) bud_q[k] <= arp_wmerge(bud_q[k], rq1.wdata, rq1.strb);
        if (off1 == EB_RELEASE) rel_q[k] <= arp_wmerge(rel_q[k], rq1.wdata, rq1.strb);
      end
    end

    assign evt_set[EB_EVT_LOWERED] = bud_evt_i[k].lowered;
    assign evt_set[EB_EVT_FLOOR]   = bud_evt_i[k].at_floor;
    assign evt_set[EB_EVT_RAISED]  = bud_evt_i[k].raised;
    assign evt_any[k]              = |evt_set;

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        evt_q[k] <= '0;
      end else begin
        evt_q[k] <= EVT_W'(arp_w1c_next(DATA_W'(evt_q[k]), DATA_W'(evt_set),
                                        wr_k && (off1 == EB_EVT), rq1.wdata, rq1.strb));
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        lsnap_q[k] <= '0;
      end else if (rq1.rd && (32'(kidx) == k) && (off1 == EB_LAST_LO)) begin
        lsnap_q[k] <= bud_sts_i[k].last[EN_WE_W-1:DATA_W];
      end
    end

    for (genvar i = 0; i < NUM_OPP; i++) begin : g_pf
      localparam int unsigned LSB = (i % 2) * EN_PF_W;  // half of the word

      always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
        if (!aon_rst_ni) begin
          pf_q[k][i] <= EB_PF_RST[LSB+:EN_PF_W];
        end else if (wr_k && pf_sel && (32'(pfj) == i / 2)) begin
          pf_q[k][i] <= (pf_q[k][i] & ~wmask1[LSB+:EN_PF_W]) |
              (rq1.wdata[LSB+:EN_PF_W] & wmask1[LSB+:EN_PF_W]);
        end
      end
    end

    assign pf_wr_o[k]             = wr_k && pf_sel;
    assign bud_cfg_o[k].en        = ctrl_q[k][EB_CTRL_EN];
    assign bud_cfg_o[k].win       = ctrl_q[k][EB_CTRL_WIN_LSB+:EN_WIN_W];
    assign bud_cfg_o[k].floor_opp = ctrl_q[k][EB_CTRL_FLOOR_LSB+:OPP_W];
    assign bud_cfg_o[k].nrel      = ctrl_q[k][EB_CTRL_NREL_LSB+:EN_NREL_W];
    assign bud_cfg_o[k].group     = MAX_PD'(grp_q[k]);
    assign bud_cfg_o[k].budget    = bud_q[k];
    assign bud_cfg_o[k].rel_lvl   = rel_q[k];
  end

  assign pf_o = pf_q;

  // ----------------------------------------------------------------------------------------------
  // Second energy range read data: per DVFS domain a word select, then the domain
  // ----------------------------------------------------------------------------------------------
  logic [NUM_DVFS-1:0][DATA_W-1:0] dv_rd;

  always_comb begin : p_rd1_word
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      dv_rd[k] = '0;
      if (pf_sel) begin
        for (int unsigned i = 0; i < NUM_OPP; i++) begin
          if (32'(pfj) == i / 2) dv_rd[k][(i%2)*EN_PF_W+:EN_PF_W] = pf_q[k][i];
        end
      end else begin
        unique case (off1)
          EB_CTRL:    dv_rd[k] = ctrl_q[k];
          EB_GROUP:   dv_rd[k] = DATA_W'(grp_q[k]);
          EB_BUDGET:  dv_rd[k] = bud_q[k];
          EB_RELEASE: dv_rd[k] = rel_q[k];
          EB_STATUS: begin
            dv_rd[k][EB_ST_CAP_LSB+:OPP_W]      = bud_sts_i[k].cap;
            dv_rd[k][EB_ST_RCNT_LSB+:EN_NREL_W] = bud_sts_i[k].rcnt;
            dv_rd[k][EB_ST_EN]                  = ctrl_q[k][EB_CTRL_EN];
            dv_rd[k][EB_ST_OVER]                = bud_sts_i[k].over;
            dv_rd[k][EB_ST_UNDER]               = bud_sts_i[k].under;
          end
          EB_EVT:     dv_rd[k] = DATA_W'(evt_q[k]);
          EB_LAST_LO: dv_rd[k] = bud_sts_i[k].last[DATA_W-1:0];
          EB_LAST_HI: dv_rd[k] = DATA_W'(lsnap_q[k]);
          default:    dv_rd[k] = '0;
        endcase
      end
    end
  end

  // Event bit k: a budget decision of DVFS domain k set an EB_EVT bit
  arp_sub_rsp #(
      .NUM_INST(NUM_DVFS),
      .IDX_W   (2),
      .EVT_N   (NUM_DVFS),
      .EVT_REG (1'b1)
  ) u_rsp1 (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .rd_i      (rq1.rd),
      .rdata_i   (dv_rd),
      .idx_i     (kidx),
      .evt_i     (evt_any),
      .sub_rsp_o (sub_rsp_o[1])
  );

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  arp_reg_class_e cls0;  // class of the addressed register
  arp_reg_class_e cls1;

  assign cls0 = arp_energy_class(rq0.addr, NUM_PD);
  assign cls1 = arp_energy2_class(rq1.addr, NUM_DVFS, NUM_OPP);

  `ARP_ASSERT_EXPR(a_no_wr_rd0, !(rq0.wr && rq0.rd), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_no_wr_rd1, !(rq1.wr && rq1.rd), aon_clk_i, aon_rst_ni)
  // Only RW, W1C and CMD registers are written and only mapped ones read (classes are checked in
  // apb_clk); the two ranges are never accessed in the same cycle.
  `ARP_ASSERT_EXPR(a_wr_class0, !rq0.wr || (cls0 == RC_RW) || (cls0 == RC_CMD), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_wr_class1, !rq1.wr || (cls1 == RC_RW) || (cls1 == RC_W1C), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_mapped0, !rq0.rd || (cls0 != RC_UNMAPPED), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_mapped1, !rq1.rd || (cls1 != RC_UNMAPPED), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_one_range, !((rq0.wr || rq0.rd) && (rq1.wr || rq1.rd)), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_clr_onehot0, `ARP_ONEHOT0(clr_o), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {sub_rsp_o, w_wr_o, clr_o, pf_wr_o, bud_cfg_o}, aon_clk_i,
                    aon_rst_ni)

  // Address bits and fields that the decode above does not use
  logic unused_bits;
  assign unused_bits = ^{rq0.addr[1:0], rq1.addr[9], rq1.addr[1:0], wmask0[DATA_W-1:EN_W_W]};

endmodule
