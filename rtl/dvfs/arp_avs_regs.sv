// AVS range register file: per DVFS domain AVS_CTRL, AVS_TIMING, AVS_STATUS, AVS_EVT, AVS_CNT_m
// and, per operating point, AVS_TGT_i, AVS_VLIM_i and AVS_OFS_i.
// Function : holds the loop configuration (enable, up step, monitor enables; a write of a
//            monitor enable as 1 pulses fail_clr_o, which clears that monitor's failed flag in the
//            loop) and the per-point fields of each domain; the learned
//            offsets take the loop's writes (ofs_wr_i) and software's (which win in the same
//            cycle); reports a table write (tab_wr_o) so that the loop reloads its effective
//            codes; collects the loops' events in AVS_EVT (write one to clear, a bit set by
//            hardware in the cycle of a clear stays set) and serves reads.
// Latency  : a write is seen by the loop in the cycle after its strobe, together with tab_wr_o
//            for AVS_VLIM_i and AVS_OFS_i; a loop's offset write is applied at the edge after its
//            pulse, tab_wr_o high in the cycle after; read data is registered, valid in the cycle
//            after rd and held until the next rd; sub_rsp_o.evt[k] pulses in the cycle after any
//            event pulse of domain k's loop.
// Handshake: sub_req_i.wr and sub_req_i.rd are one-cycle strobes; the access class was checked in
//            apb_clk. ofs_wr_i and evt_i are one-cycle pulses.
module arp_avs_regs
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_DVFS = 1,
    parameter int unsigned NUM_OPP  = 4,
    parameter int unsigned NUM_ROSC = 1
) (
    // Always-on clock and reset
    input  logic                                           aon_clk_i,
    input  logic                                           aon_rst_ni,
    // Register block: accesses of the AVS range, read data and interrupt events
    input  arp_sub_req_t                                   sub_req_i,
    output arp_sub_rsp_t                                   sub_rsp_o,
    // AVS loops, one per domain
    output logic            [NUM_DVFS-1:0]                 en_o,
    output logic            [NUM_DVFS-1:0][AVS_STEP_W-1:0] up_step_o,   // AVS_CTRL [5:4]
    output logic            [NUM_DVFS-1:0][  NUM_ROSC-1:0] mon_en_o,    // AVS_CTRL monitor enables
    output logic            [NUM_DVFS-1:0][  NUM_ROSC-1:0] fail_clr_o,  // monitor enable written 1
    output arp_avs_timing_t [NUM_DVFS-1:0]                 timing_o,
    output arp_avs_ent_t    [NUM_DVFS-1:0][   NUM_OPP-1:0] ent_o,
    output arp_avs_ofs_t    [NUM_DVFS-1:0][   NUM_OPP-1:0] ofs_o,
    output logic            [NUM_DVFS-1:0]                 tab_wr_o,
    input  arp_avs_ofs_wr_t [NUM_DVFS-1:0]                 ofs_wr_i,
    input  arp_avs_sts_t    [NUM_DVFS-1:0]                 sts_i,
    input  arp_avs_cnt_t    [NUM_DVFS-1:0][  NUM_ROSC-1:0] cnt_i,
    input  arp_avs_evt_t    [NUM_DVFS-1:0]                 evt_i
);

  `include "arp_assert.svh"

  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_num_dvfs
    $error("arp_avs_regs: NUM_DVFS out of range");
  end
  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_chk_num_opp
    $error("arp_avs_regs: NUM_OPP out of range");
  end
  if (NUM_ROSC < 1 || NUM_ROSC > MAX_ROSC) begin : g_chk_num_rosc
    $error("arp_avs_regs: NUM_ROSC out of range");
  end

  localparam int unsigned DOM_W = 2;  // domain index field of an offset
  localparam int unsigned EVT_W = $bits(arp_avs_evt_t);
  localparam int unsigned VLIM_W = 2 * VCODE_W;  // implemented bits of AVS_VLIM_i
  localparam logic [1:0] GRP_GLB = 2'b00;  // offset[7:6]: globals and monitor counts
  localparam logic [1:0] GRP_TGT = AVS_TGT0[7:6];
  localparam logic [1:0] GRP_VLIM = AVS_VLIM0[7:6];
  localparam logic [1:0] GRP_OFS = AVS_OFS0[7:6];

  // ----------------------------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------------------------
  logic [SUB_ADDR_W-1:0] addr;
  logic [     DOM_W-1:0] didx;  // domain
  logic [           7:0] off;  // offset inside the domain block
  logic [           1:0] grp;  // globals, AVS_TGT, AVS_VLIM or AVS_OFS
  logic [     OPP_W-1:0] oidx;  // point i of a per-point register
  logic [           1:0] midx;  // monitor m of AVS_CNT_m
  logic                  sel_dom;  // an implemented domain
  logic                  sel_pt;  // an implemented point

  assign addr    = {sub_req_i.addr[SUB_ADDR_W-1:2], 2'b00};
  assign didx    = addr[9:8];
  assign off     = addr[7:0];
  assign grp     = off[7:6];
  assign oidx    = off[5:2];
  assign midx    = off[3:2];
  assign sel_dom = (32'(didx) < NUM_DVFS);
  assign sel_pt  = (32'(oidx) < NUM_OPP);

  logic [VLIM_W-1:0] wmask;  // byte-lane write mask of the bits of AVS_VLIM, AVS_OFS, AVS_EVT
  assign wmask = VLIM_W'(arp_strb_mask(sub_req_i.strb));

  // ----------------------------------------------------------------------------------------------
  // Per-domain registers
  // ----------------------------------------------------------------------------------------------
  logic [NUM_DVFS-1:0]                                en_q;
  logic [NUM_DVFS-1:0][AVS_STEP_W-1:0]                step_q;
  logic [NUM_DVFS-1:0][  NUM_ROSC-1:0]                men_q;
  logic [NUM_DVFS-1:0][  NUM_ROSC-1:0]                fclr_q;
  logic [NUM_DVFS-1:0][    DATA_W-1:0]                timing_q;
  logic [NUM_DVFS-1:0][     EVT_W-1:0]                evt_q;
  logic [NUM_DVFS-1:0][   NUM_OPP-1:0][   DATA_W-1:0] tgt_q;
  logic [NUM_DVFS-1:0][   NUM_OPP-1:0][   VLIM_W-1:0] vlim_q;
  logic [NUM_DVFS-1:0][   NUM_OPP-1:0][AVS_OFS_W-1:0] ofs_q;
  logic [NUM_DVFS-1:0]                                tab_wr_q;

  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_dom
    logic             wr_dom;
    logic             wr_tab;  // a software write of AVS_VLIM_i or AVS_OFS_i
    logic [EVT_W-1:0] evt_clr;

    assign wr_dom = sub_req_i.wr && (32'(didx) == k);
    assign wr_tab = wr_dom && sel_pt && ((grp == GRP_VLIM) || (grp == GRP_OFS));

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        en_q[k]   <= 1'b0;
        step_q[k] <= '0;
      end else if (wr_dom && (off == AVS_CTRL) && sub_req_i.strb[0]) begin
        en_q[k]   <= sub_req_i.wdata[0];
        step_q[k] <= sub_req_i.wdata[AVS_CTRL_STEP_LSB+:AVS_STEP_W];
      end
    end

    // Monitor enables reset to 1. A write of enable m as 1 (its byte lane written) clears
    // monitor m's failed flag in the loop: the pulse is registered with the new enables, so the
    // loop sees both in the same cycle.
    logic wr_men;

    assign wr_men = wr_dom && (off == AVS_CTRL) && sub_req_i.strb[AVS_CTRL_MEN_LSB/8];

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        men_q[k]  <= '1;
        fclr_q[k] <= '0;
      end else begin
        fclr_q[k] <= wr_men ? sub_req_i.wdata[AVS_CTRL_MEN_LSB+:NUM_ROSC] : '0;
        if (wr_men) men_q[k] <= sub_req_i.wdata[AVS_CTRL_MEN_LSB+:NUM_ROSC];
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        timing_q[k] <= AVS_TIMING_RST;
      end else if (wr_dom && (off == AVS_TIMING)) begin
        timing_q[k] <= arp_wmerge(timing_q[k], sub_req_i.wdata, sub_req_i.strb);
      end
    end

    assign evt_clr = (wr_dom && (off == AVS_EVT)) ? (sub_req_i.wdata[EVT_W-1:0] &
                                                     wmask[EVT_W-1:0]) : '0;

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        evt_q[k] <= '0;
      end else begin
        evt_q[k] <= (evt_q[k] & ~evt_clr) | EVT_W'(evt_i[k]);
      end
    end

    // The effective codes depend on AVS_VLIM_i and AVS_OFS_i: the loop reloads them in the
    // cycle after any of these registers changed.
    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        tab_wr_q[k] <= 1'b0;
      end else begin
        tab_wr_q[k] <= wr_tab || ofs_wr_i[k].valid;
      end
    end

    for (genvar i = 0; i < NUM_OPP; i++) begin : g_pt
      logic wr_pt;  // a software write of point i
      logic sw_ofs;  // software writes AVS_OFS_i: wins over the loop's write
      logic hw_ofs;  // the loop writes AVS_OFS_i

      assign wr_pt  = wr_dom && (32'(oidx) == i);
      assign sw_ofs = wr_pt && (grp == GRP_OFS);
      assign hw_ofs = ofs_wr_i[k].valid && (32'(ofs_wr_i[k].idx) == i);

      always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
        if (!aon_rst_ni) begin
          tgt_q[k][i] <= AVS_TGT_RST;
        end else if (wr_pt && (grp == GRP_TGT)) begin
          tgt_q[k][i] <= arp_wmerge(tgt_q[k][i], sub_req_i.wdata, sub_req_i.strb);
        end
      end

      always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
        if (!aon_rst_ni) begin
          vlim_q[k][i] <= AVS_VLIM_RST[VLIM_W-1:0];
        end else if (wr_pt && (grp == GRP_VLIM)) begin
          vlim_q[k][i] <= (vlim_q[k][i] & ~wmask[VLIM_W-1:0]) |
              (sub_req_i.wdata[VLIM_W-1:0] & wmask[VLIM_W-1:0]);
        end
      end

      always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
        if (!aon_rst_ni) begin
          ofs_q[k][i] <= '0;
        end else if (sw_ofs) begin
          ofs_q[k][i] <= (ofs_q[k][i] & ~wmask[AVS_OFS_W-1:0]) |
              (sub_req_i.wdata[AVS_OFS_W-1:0] & wmask[AVS_OFS_W-1:0]);
        end else if (hw_ofs) begin
          ofs_q[k][i] <= ofs_wr_i[k].ofs;
        end
      end

      assign ent_o[k][i].target = tgt_q[k][i][ROSC_CNT_W-1:0];
      assign ent_o[k][i].band   = tgt_q[k][i][DATA_W-1:ROSC_CNT_W];
      assign ent_o[k][i].vmin   = vlim_q[k][i][VCODE_W-1:0];
      assign ent_o[k][i].vmax   = vlim_q[k][i][VLIM_W-1:VCODE_W];
    end

    assign en_o[k]       = en_q[k];
    assign up_step_o[k]  = step_q[k];
    assign mon_en_o[k]   = men_q[k];
    assign fail_clr_o[k] = fclr_q[k];
    assign timing_o[k]   = arp_avs_timing_t'(timing_q[k]);
    assign tab_wr_o[k]   = tab_wr_q[k];
  end

  assign ofs_o = ofs_q;

  // Interrupt events: bit k, any event of domain k's loop (each DVFS domain is its own instance
  // of the interrupt source)
  logic [NUM_DVFS-1:0] evt_any;

  always_comb begin
    for (int unsigned k = 0; k < NUM_DVFS; k++) evt_any[k] = |evt_i[k];
  end

  // ----------------------------------------------------------------------------------------------
  // Read data: per domain a select by group and index, then the domain, into one register
  // ----------------------------------------------------------------------------------------------
  logic [NUM_DVFS-1:0][DATA_W-1:0] dom_rd;

  always_comb begin
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      dom_rd[k] = '0;
      unique case (grp)
        GRP_TGT: begin
          for (int unsigned i = 0; i < NUM_OPP; i++) begin
            if (32'(oidx) == i) dom_rd[k] = tgt_q[k][i];
          end
        end
        GRP_VLIM: begin
          for (int unsigned i = 0; i < NUM_OPP; i++) begin
            if (32'(oidx) == i) dom_rd[k] = DATA_W'(vlim_q[k][i]);
          end
        end
        GRP_OFS: begin
          for (int unsigned i = 0; i < NUM_OPP; i++) begin
            if (32'(oidx) == i) dom_rd[k] = DATA_W'(ofs_q[k][i]);
          end
        end
        default: begin
          if (off[7:4] == AVS_CNT0[7:4]) begin
            for (int unsigned m = 0; m < NUM_ROSC; m++) begin
              if (32'(midx) == m) dom_rd[k] = DATA_W'(cnt_i[k][m]);
            end
          end else begin
            unique case (off)
              AVS_CTRL: begin
                dom_rd[k]                                = DATA_W'(en_q[k]);
                dom_rd[k][AVS_CTRL_STEP_LSB+:AVS_STEP_W] = step_q[k];
                dom_rd[k][AVS_CTRL_MEN_LSB+:NUM_ROSC]    = men_q[k];
              end
              AVS_TIMING: dom_rd[k] = timing_q[k];
              AVS_STATUS: dom_rd[k] = DATA_W'(sts_i[k]);
              AVS_EVT:    dom_rd[k] = DATA_W'(evt_q[k]);
              default:    dom_rd[k] = '0;
            endcase
          end
        end
      endcase
    end
  end

  // The domain's word, read register and interrupt events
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
      .evt_i     (evt_any),
      .sub_rsp_o (sub_rsp_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  logic rw_mapped;  // a writable register of this range
  logic rd_mapped;  // a readable register of this range

  assign rw_mapped = sel_dom && (((grp != GRP_GLB) && sel_pt) || (off == AVS_CTRL) ||
                                 (off == AVS_TIMING) || (off == AVS_EVT));
  assign rd_mapped = rw_mapped || (sel_dom && ((off == AVS_STATUS) ||
                                               ((off[7:4] == AVS_CNT0[7:4]) &&
                                                (32'(midx) < NUM_ROSC))));

  `ARP_ASSERT_EXPR(a_no_wr_rd, !(sub_req_i.wr && sub_req_i.rd), aon_clk_i, aon_rst_ni)
  // Only RW and W1C registers are written (the class is checked in apb_clk).
  `ARP_ASSERT_EXPR(a_wr_class, !sub_req_i.wr || rw_mapped, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_mapped, !sub_req_i.rd || rd_mapped, aon_clk_i, aon_rst_ni)
  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_chk
    `ARP_ASSERT_EXPR(a_ofs_wr_idx, !ofs_wr_i[k].valid || (32'(ofs_wr_i[k].idx) < NUM_OPP),
                     aon_clk_i, aon_rst_ni)
  end
  `ARP_ASSERT_KNOWN(a_known_out, {sub_rsp_o, en_o, up_step_o, mon_en_o, fail_clr_o, tab_wr_o},
                    aon_clk_i, aon_rst_ni)

endmodule
