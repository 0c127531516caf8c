// Statistics unit: per power domain, residency in each state class, entries into each class,
// DENIED, ABORTED and FAULT results, longest transition up and down (range 12).
// Function : input registers of every domain's status and result pulses; the counted cycle (enable,
//            not frozen, clear walk done); per domain the pending counters and transition lengths
//            (arp_stats_pend) and a clear request; the totals of counters 0 to 12 in a RAM word per
//            domain (arp_ram_sp), kept up to date by a round-robin read-modify-write flush
//            (arp_stats_sched, arp_stats_flush); the register file (arp_stats_regs). A read returns
//            the RAM word plus the counts not yet in it, so it is exact whatever the flush does.
// Latency  : a status change of cycle t counts from cycle t + 1 on (input registers); read data in
//            the cycle after the read.
// Handshake: none besides the register block's strobes; drives nothing but its range.
module arp_stats
  import arp_pkg::*;
  import arp_stats_pkg::*;
#(
    parameter int unsigned NUM_PD = 3
) (
    // Always-on clock and reset
    input  logic                      aon_clk_i,
    input  logic                      aon_rst_ni,
    // Register block, range 12
    input  arp_sub_req_t              sub_req_i,
    output arp_sub_rsp_t              sub_rsp_o,
    // Policy units' status and event pulses
    input  arp_pd_sts_t  [NUM_PD-1:0] pd_sts_i,
    input  arp_pd_evt_t  [NUM_PD-1:0] pd_evt_i
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_stats: NUM_PD out of range");
  end

  localparam int unsigned PEND_W = st_pend_w(NUM_PD);
  localparam int unsigned RAM_DEPTH = (NUM_PD < 2) ? 2 : NUM_PD;
  // The wrapper's macro form takes the tile's 7 address bits from its address, so an array of
  // macros shallower than a tile is addressed with 7 bits (the extra bits are zero)
  localparam bit RAM_MACRO = (RAM_DEPTH * ST_WORD_W > 4096);
  localparam int unsigned RAM_AW = (RAM_MACRO && ($clog2(RAM_DEPTH) < 7)) ? 7 : $clog2(RAM_DEPTH);

  // ----------------------------------------------------------------------------------------------
  // Input registers (rule 1 of the specification)
  // ----------------------------------------------------------------------------------------------
  arp_st_in_t [NUM_PD-1:0] in_q;

  for (genvar d = 0; d < NUM_PD; d++) begin : g_in
    arp_st_in_t  in_d;
    arp_en_cls_e k;

    assign k = arp_en_cls(pd_sts_i[d].cur_mode, pd_sts_i[d].clk_idle);

    always_comb begin : p_in
      in_d.cls     = k;
      in_d.entry   = (k != in_q[d].cls);
      in_d.busy    = pd_sts_i[d].busy;
      in_d.up      = (pd_sts_i[d].tgt_mode > pd_sts_i[d].cur_mode);
      in_d.denied  = pd_evt_i[d].denied;
      in_d.aborted = pd_evt_i[d].aborted;
      in_d.fault   = pd_evt_i[d].fault;
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        in_q[d] <= '0;  // class OFF (code 0): every domain resets OFF
      end else begin
        in_q[d] <= in_d;
      end
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Registers, counted cycle, clear requests
  // ----------------------------------------------------------------------------------------------
  logic                               en;
  logic                               frz;
  logic                               init;
  logic                               cnt;  // counted cycle
  logic [  NUM_PD-1:0]                clr;
  logic                               rd_lo;
  logic [PD_IDX_W-1:0]                rd_dom;
  logic                               dc_valid;
  logic [PD_IDX_W-1:0]                dc_dom;
  logic [ST_IDX_W-1:0]                dc_sel;
  logic [ ST_EV_W-1:0]                ram_lo;
  logic [ ST_HI_W-1:0]                ram_hi;
  logic                               ram_carry;
  logic                               ram_sat;
  logic [  NUM_PD-1:0][ST_LONG_W-1:0] long_up;
  logic [  NUM_PD-1:0][ST_LONG_W-1:0] long_dn;

  assign cnt = en && !frz && init;

  arp_stats_regs #(
      .NUM_PD(NUM_PD)
  ) u_regs (
      .aon_clk_i  (aon_clk_i),
      .aon_rst_ni (aon_rst_ni),
      .sub_req_i  (sub_req_i),
      .sub_rsp_o  (sub_rsp_o),
      .en_o       (en),
      .frz_o      (frz),
      .clr_o      (clr),
      .init_i     (init),
      .cnt_i      (cnt),
      .rd_lo_o    (rd_lo),
      .rd_dom_o   (rd_dom),
      .dc_valid_o (dc_valid),
      .dc_dom_o   (dc_dom),
      .dc_sel_o   (dc_sel),
      .ram_lo_i   (ram_lo),
      .ram_hi_i   (ram_hi),
      .ram_carry_i(ram_carry),
      .ram_sat_i  (ram_sat),
      .long_up_i  (long_up),
      .long_dn_i  (long_dn)
  );

  // ----------------------------------------------------------------------------------------------
  // Flush schedule and RAM port
  // ----------------------------------------------------------------------------------------------
  logic                 issue;
  logic                 step;
  logic [ PD_IDX_W-1:0] issue_dom;
  logic [   NUM_PD-1:0] pend_nz;  // a domain has pending counts
  logic                 st_add;
  logic                 st_inc;
  logic                 st_wr;
  logic [ PD_IDX_W-1:0] fl_dom;
  logic                 ram_req;
  logic                 ram_we;
  logic [   RAM_AW-1:0] ram_addr;
  logic [ST_WORD_W-1:0] ram_wdata;
  logic [ST_WORD_W-1:0] ram_rdata;

  arp_stats_sched #(
      .NUM_PD(NUM_PD),
      .ADDR_W(RAM_AW)
  ) u_sched (
      .aon_clk_i  (aon_clk_i),
      .aon_rst_ni (aon_rst_ni),
      .pend_nz_i  (pend_nz),
      .rd_lo_i    (rd_lo),
      .rd_dom_i   (rd_dom),
      .init_o     (init),
      .issue_o    (issue),
      .step_o     (step),
      .issue_dom_o(issue_dom),
      .st_add_o   (st_add),
      .st_inc_o   (st_inc),
      .st_wr_o    (st_wr),
      .fl_dom_o   (fl_dom),
      .ram_req_o  (ram_req),
      .ram_we_o   (ram_we),
      .ram_addr_o (ram_addr)
  );

  arp_ram_sp #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (ST_WORD_W),
      .ADDR_W(RAM_AW)
  ) u_ram (
      .clk_i  (aon_clk_i),
      .rst_ni (aon_rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ----------------------------------------------------------------------------------------------
  // Per domain: pending counters, transition lengths, clear request. The clear request Z says
  // that the domain's RAM word and any flush of it in flight are from before its last clear; the
  // next issue of the domain takes it (its flush adds to zero), unless a clear comes again in
  // the issue's cycle.
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0][ST_NUM_RAM-1:0][PEND_W-1:0] pend;
  logic [NUM_PD-1:0]                             take;
  logic [NUM_PD-1:0]                             z_q;
  logic [NUM_PD-1:0]                             ovf;

  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd
    assign take[d]    = issue && (32'(issue_dom) == d);
    assign pend_nz[d] = (pend[d] != '0);

    arp_stats_pend #(
        .PEND_W(PEND_W)
    ) u_pend (
        .aon_clk_i (aon_clk_i),
        .aon_rst_ni(aon_rst_ni),
        .in_i      (in_q[d]),
        .cnt_i     (cnt),
        .clr_i     (clr[d]),
        .take_i    (take[d]),
        .pend_o    (pend[d]),
        .long_up_o (long_up[d]),
        .long_dn_o (long_dn[d]),
        .ovf_o     (ovf[d])
    );

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        z_q[d] <= 1'b0;
      end else begin
        z_q[d] <= clr[d] || (z_q[d] && !take[d]);
      end
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Flush datapath and read value
  // ----------------------------------------------------------------------------------------------
  logic [ST_NUM_RAM-1:0][PEND_W-1:0] ipend;  // pending counts of the issued domain
  logic                              iclr;
  logic                              rd_fl;  // the data cycle's domain has the flush in flight
  logic                              rd_clr;
  logic [    PEND_W-1:0]             rd_pend;

  always_comb begin : p_issue_sel
    ipend = '0;
    iclr  = 1'b0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      if (32'(issue_dom) == d) begin
        ipend = pend[d];
        iclr  = z_q[d];
      end
    end
  end

  // In the data cycle of a read the flush in flight is in INC or WR (no issue in the read's
  // cycle): its RAM read came before the read's, its write after
  always_comb begin : p_rd_sel
    rd_pend = '0;
    rd_clr  = 1'b0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      if (32'(dc_dom) == d) begin
        rd_clr = z_q[d];
        for (int unsigned i = 0; i < ST_NUM_RAM; i++) begin
          if (dc_sel == ST_IDX_W'(i)) rd_pend = pend[d][i];
        end
      end
    end
    rd_fl = (st_inc || st_wr) && (fl_dom == dc_dom);
  end

  arp_stats_flush #(
      .PEND_W(PEND_W)
  ) u_flush (
      .aon_clk_i  (aon_clk_i),
      .aon_rst_ni (aon_rst_ni),
      .issue_i    (issue),
      .ipend_i    (ipend),
      .iclr_i     (iclr),
      .st_add_i   (st_add),
      .st_inc_i   (st_inc),
      .ram_rdata_i(ram_rdata),
      .wdata_o    (ram_wdata),
      .rd_sel_i   (dc_sel),
      .rd_fl_i    (rd_fl),
      .rd_clr_i   (rd_clr),
      .rd_pend_i  (rd_pend),
      .rd_lo_o    (ram_lo),
      .rd_hi_o    (ram_hi),
      .rd_carry_o (ram_carry),
      .rd_sat_o   (ram_sat)
  );

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  logic clr_fl;  // a clear of the domain whose flush is in flight

  always_comb begin : p_clr_fl
    clr_fl = 1'b0;
    for (int unsigned d = 0; d < NUM_PD; d++) clr_fl = clr_fl || (clr[d] && (32'(fl_dom) == d));
  end

  // A read's data cycle never sees a flush in ADD (the read took the port from the issue)
  `ARP_ASSERT_EXPR(a_dc_no_add, !(dc_valid && init && st_add), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_no_ovf, ovf == '0, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_in, in_q, aon_clk_i, aon_rst_ni)

  `ARP_COVER(c_rd_fl_inc, dc_valid && init && st_inc && (fl_dom == dc_dom), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_rd_fl_wr, dc_valid && init && st_wr && (fl_dom == dc_dom), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_pass_over, step && !issue, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_clr_fl, (st_add || st_inc || st_wr) && clr_fl, aon_clk_i, aon_rst_ni)

  // Status fields the unit does not count
  logic unused_sts;
  assign unused_sts = ^{pd_sts_i, pd_evt_i};

endmodule
