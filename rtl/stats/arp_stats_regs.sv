// Register file of the statistics range (arp_stats).
// Function : power domain d's block at 0x10 d: ST_SEL (counter index), ST_LO (the selected
//            counter's low word; a read takes the RAM port and the snapshot), ST_HI (the
//            snapshot), ST_CMD (clear); globals STATS_CTRL (enable, freeze), STATS_CMD (clear
//            every domain), STATS_STATUS (walk done, counting). The words of the flops are
//            registered at the read (arp_sub_rsp); the ST_LO word is formed in the cycle after
//            the read from the RAM's output (arp_stats_flush) or the longest values.
// Latency  : a register write shows in the cycle after its strobe; clr_o and rd_lo_o are in the
//            strobe's cycle; read data valid in the cycle after rd; a snapshot loads at the end of
//            the cycle after its ST_LO read.
// Handshake: sub_req_i.wr and .rd are one-cycle strobes; the access class was checked in apb_clk.
module arp_stats_regs
  import arp_pkg::*;
  import arp_reg_pkg::*;
  import arp_stats_pkg::*;
#(
    parameter int unsigned NUM_PD = 3
) (
    // Always-on clock and reset
    input  logic                                       aon_clk_i,
    input  logic                                       aon_rst_ni,
    // Register block, range 12
    input  arp_sub_req_t                               sub_req_i,
    output arp_sub_rsp_t                               sub_rsp_o,
    // Control: enable, freeze, clear of each domain (in the strobe's cycle)
    output logic                                       en_o,
    output logic                                       frz_o,
    output logic         [  NUM_PD-1:0]                clr_o,
    // Status: walk done, counting
    input  logic                                       init_i,
    input  logic                                       cnt_i,
    // A read of ST_LO in this cycle and the domain addressed (RAM port)
    output logic                                       rd_lo_o,
    output logic         [PD_IDX_W-1:0]                rd_dom_o,
    // Data cycle of an ST_LO read (the cycle after it): domain, counter, walk done at the read
    output logic                                       dc_valid_o,
    output logic         [PD_IDX_W-1:0]                dc_dom_o,
    output logic         [ST_IDX_W-1:0]                dc_sel_o,
    // Value of a RAM counter in the data cycle (arp_stats_flush), longest values of each domain
    input  logic         [ ST_EV_W-1:0]                ram_lo_i,
    input  logic         [ ST_HI_W-1:0]                ram_hi_i,
    input  logic                                       ram_carry_i,
    input  logic                                       ram_sat_i,
    input  logic         [  NUM_PD-1:0][ST_LONG_W-1:0] long_up_i,
    input  logic         [  NUM_PD-1:0][ST_LONG_W-1:0] long_dn_i
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_stats_regs: NUM_PD out of range");
  end

  // ----------------------------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------------------------
  logic [PD_IDX_W-1:0] didx;  // domain of a block address
  logic [         3:0] doff;  // offset in the block
  logic                dblk;  // a domain's block (offset below 0x200)

  assign dblk     = (sub_req_i.addr[9] == 1'b0);
  assign didx     = sub_req_i.addr[8:4];
  assign doff     = {sub_req_i.addr[3:2], 2'b00};
  assign rd_lo_o  = sub_req_i.rd && dblk && (doff == ST_LO);
  assign rd_dom_o = didx;

  // ----------------------------------------------------------------------------------------------
  // Control registers and clears
  // ----------------------------------------------------------------------------------------------
  logic                            ctrl_wr;
  logic                            clr_all;
  logic [NUM_PD-1:0][ST_SEL_W-1:0] sel_q;
  logic [       1:0]               ctrl_q;  // {freeze, enable}
  logic [DATA_W-1:0]               ctrl_new;

  assign ctrl_wr  = sub_req_i.wr && (sub_req_i.addr == STATS_CTRL);
  assign clr_all  = sub_req_i.wr && (sub_req_i.addr == STATS_CMD) && sub_req_i.wdata[0];
  assign ctrl_new = arp_wmerge(DATA_W'(ctrl_q), sub_req_i.wdata, sub_req_i.strb);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      ctrl_q <= '0;
    end else if (ctrl_wr) begin
      ctrl_q <= ctrl_new[1:0];
    end
  end

  assign en_o  = ctrl_q[STATS_CTRL_EN];
  assign frz_o = ctrl_q[STATS_CTRL_FRZ];

  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd
    logic blk_wr;  // a write of domain d's block
    logic sel_wr;

    assign blk_wr   = sub_req_i.wr && dblk && (32'(didx) == d);
    assign sel_wr   = blk_wr && (doff == ST_SEL) && sub_req_i.strb[0];
    assign clr_o[d] = clr_all || (blk_wr && (doff == ST_CMD) && sub_req_i.wdata[0]);

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        sel_q[d] <= '0;
      end else if (sel_wr) begin
        sel_q[d] <= sub_req_i.wdata[ST_SEL_W-1:0];
      end
    end
  end

  // ----------------------------------------------------------------------------------------------
  // ST_LO reads: the data cycle, its value, the snapshots
  // ----------------------------------------------------------------------------------------------
  logic                              dc_q;  // the previous cycle's read was an ST_LO read
  logic [ PD_IDX_W-1:0]              dc_dom_q;
  logic [ ST_IDX_W-1:0]              dc_sel_q;
  logic                              dc_init_q;  // the walk was done at the read
  logic [ ST_IDX_W-1:0]              sel_rd;  // counter selected by the read's domain
  logic [  ST_EV_W-1:0]              lo_word;
  logic [  ST_HI_W-1:0]              snap_hi;  // snapshot of this read
  logic                              snap_c;
  logic                              snap_sat;
  logic [   NUM_PD-1:0][ST_HI_W+1:0] snap_q;  // {flag, carry, high bits} per domain
  logic [ST_LONG_W-1:0]              long_up;
  logic [ST_LONG_W-1:0]              long_dn;

  always_comb begin : p_sel_rd
    sel_rd = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      if (32'(didx) == d) sel_rd = sel_q[d];
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      dc_q <= 1'b0;
    end else begin
      dc_q <= rd_lo_o;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      dc_dom_q  <= '0;
      dc_sel_q  <= '0;
      dc_init_q <= 1'b0;
    end else if (rd_lo_o) begin
      dc_dom_q  <= didx;
      dc_sel_q  <= sel_rd;
      dc_init_q <= init_i;
    end
  end

  assign dc_valid_o = dc_q;
  assign dc_dom_o   = dc_dom_q;
  assign dc_sel_o   = dc_sel_q;

  always_comb begin : p_long_sel
    long_up = '0;
    long_dn = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      if (32'(dc_dom_q) == d) begin
        long_up = long_up_i[d];
        long_dn = long_dn_i[d];
      end
    end
  end

  // Value of the selected counter (zero before the walk is done and for index 15)
  always_comb begin : p_lo_word
    lo_word  = '0;
    snap_hi  = '0;
    snap_c   = 1'b0;
    snap_sat = 1'b0;
    if (dc_init_q) begin
      if (dc_sel_q < ST_IDX_W'(ST_NUM_RAM)) begin
        lo_word  = ram_lo_i;
        snap_hi  = ram_hi_i;
        snap_c   = ram_carry_i;
        snap_sat = ram_sat_i;
      end else if (dc_sel_q == ST_IDX_W'(ST_I_LONG_UP)) begin
        lo_word = long_up;
      end else if (dc_sel_q == ST_IDX_W'(ST_I_LONG_DOWN)) begin
        lo_word = long_dn;
      end
    end
  end

  for (genvar d = 0; d < NUM_PD; d++) begin : g_snap
    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        snap_q[d] <= '0;
      end else if (dc_q && (32'(dc_dom_q) == d)) begin
        snap_q[d] <= {snap_sat, snap_c, snap_hi};
      end
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Read data: the words of the flops registered at the read; the ST_LO word in its data cycle
  // ----------------------------------------------------------------------------------------------
  logic         [ DATA_W-1:0] rd_word;  // word of the flops at the address
  logic         [ST_HI_W+1:0] snap_rd;  // snapshot of the addressed domain
  arp_sub_rsp_t               rsp;

  always_comb begin : p_rd_word
    snap_rd = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      if (32'(didx) == d) snap_rd = snap_q[d];
    end
    rd_word = '0;
    if (dblk) begin
      unique case (doff)
        ST_SEL:  rd_word = DATA_W'(sel_rd);
        ST_HI: begin
          rd_word[ST_HI_SAT]   = snap_rd[ST_HI_W+1];
          rd_word[ST_HI_W-1:0] = snap_rd[ST_HI_W-1:0] + ST_HI_W'(snap_rd[ST_HI_W]);
        end
        default: rd_word = '0;
      endcase
    end else begin
      unique case (sub_req_i.addr)
        STATS_CTRL: rd_word = DATA_W'(ctrl_q);
        STATS_STATUS: begin
          rd_word[STATS_ST_INIT] = init_i;
          rd_word[STATS_ST_CNT]  = cnt_i;
        end
        default:    rd_word = '0;
      endcase
    end
  end

  arp_sub_rsp #(
      .EVT_N  (1),
      .EVT_REG(1'b0)
  ) u_rsp (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .rd_i      (sub_req_i.rd),
      .rdata_i   (rd_word),
      .idx_i     (1'b0),
      .evt_i     (1'b0),
      .sub_rsp_o (rsp)
  );

  // The ST_LO word replaces the registered word in its data cycle (the register loaded zero)
  always_comb begin : p_rsp
    sub_rsp_o       = rsp;
    sub_rsp_o.rdata = dc_q ? lo_word : rsp.rdata;
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  arp_reg_class_e cls;  // class of the addressed register

  assign cls = arp_stats_class(sub_req_i.addr, NUM_PD);

  `ARP_ASSERT_EXPR(a_no_wr_rd, !(sub_req_i.wr && sub_req_i.rd), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_wr_writable, !sub_req_i.wr || (cls == RC_RW) || (cls == RC_CMD), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_mapped, !sub_req_i.rd || (cls != RC_UNMAPPED), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_rsp, {sub_rsp_o, clr_o, rd_lo_o}, aon_clk_i, aon_rst_ni)

  // The strobes' other fields are not used by every register
  logic unused_req;
  assign unused_req = ^{sub_req_i.addr[1:0], sub_req_i.strb[3:1], ctrl_new[DATA_W-1:2]};

endmodule
