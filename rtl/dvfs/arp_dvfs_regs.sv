// DVFS range register file: per DVFS domain DVFS_REQ, DVFS_TIMING, DVFS_STATUS, DVFS_EVT,
// DVFS_CMD, DVFS_DROOP, DVFS_DROOP_CNT and the operating-point table OPP_0 .. OPP_{NUM_OPP-1}.
// Function : holds the timing and the table of each domain (OPP_i reset: voltage code 0x40 + 8 i,
//            PLL setting 0, ratio minus one NUM_OPP - 1 - i), turns DVFS_REQ writes into index
//            requests and DVFS_CMD bit 0 into fault clears, collects the controllers' events in
//            DVFS_EVT (write one to clear, a bit set by hardware in the cycle of a clear stays
//            set), and serves reads.
// Latency  : req_valid_o and fault_clr_o pulse in the cycle after the write strobe; a table or
//            timing write is seen in the cycle after it, with opp_wr_o high for a table write
//            (the AVS unit reloads its effective codes then); read data is
//            registered, valid in the cycle after rd and held until the next rd;
//            sub_rsp_o.evt[k] pulses in the cycle after any event pulse of controller k (the
//            interrupt source's instance k).
// Handshake: sub_req_i.wr and sub_req_i.rd are one-cycle strobes; the access class and the
//            DVFS_REQ index were checked in apb_clk.
module arp_dvfs_regs
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_DVFS = 1,
    parameter int unsigned NUM_OPP  = 4
) (
    // Always-on clock and reset
    input  logic                                         aon_clk_i,
    input  logic                                         aon_rst_ni,     // also for assertions
    // Register block: accesses of the DVFS range, read data and interrupt events
    input  arp_sub_req_t                                 sub_req_i,
    output arp_sub_rsp_t                                 sub_rsp_o,
    // DVFS controllers, one per domain
    output arp_opp_t         [NUM_DVFS-1:0][NUM_OPP-1:0] opp_o,
    output logic             [NUM_DVFS-1:0]              opp_wr_o,       // an OPP_i took a write
    output arp_dvfs_timing_t [NUM_DVFS-1:0]              timing_o,
    output logic             [NUM_DVFS-1:0]              req_valid_o,
    output logic             [NUM_DVFS-1:0][  OPP_W-1:0] req_opp_o,
    output logic             [NUM_DVFS-1:0]              fault_clr_o,
    input  arp_dvfs_sts_t    [NUM_DVFS-1:0]              sts_i,
    input  arp_dvfs_evt_t    [NUM_DVFS-1:0]              evt_i,
    // Droop throttle units: configuration, start pulses and counts
    output arp_droop_cfg_t   [NUM_DVFS-1:0]              droop_cfg_o,
    input  logic             [NUM_DVFS-1:0]              droop_start_i,
    input  logic             [NUM_DVFS-1:0][       31:0] droop_cnt_i
);

  `include "arp_assert.svh"

  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_num_dvfs
    $error("arp_dvfs_regs: NUM_DVFS out of range");
  end
  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_chk_num_opp
    $error("arp_dvfs_regs: NUM_OPP out of range");
  end

  localparam int unsigned DOM_W = 2;  // domain index field of an offset
  localparam int unsigned OPP_BITS = $bits(arp_opp_t);  // implemented bits of OPP_i
  localparam int unsigned EVT_DONE = 0;  // DVFS_EVT bits
  localparam int unsigned EVT_FAULT = 1;
  localparam int unsigned EVT_THROTTLE = 2;
  localparam int unsigned EVT_W = 3;  // implemented bits of DVFS_EVT
  localparam logic [VCODE_W-1:0] VCODE_RST_BASE = 8'h40;  // OPP_i reset voltage code base
  localparam int unsigned VCODE_RST_STEP = 8;  // ... and step per point

  // Reset value of OPP_i.
  function automatic arp_opp_t f_opp_rst(int unsigned i);
    arp_opp_t e;
    e.vcode   = VCODE_RST_BASE + VCODE_W'(VCODE_RST_STEP * i);
    e.pll_cfg = '0;
    e.div_m1  = DIV_W'(NUM_OPP - 1 - i);
    return e;
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------------------------
  logic [SUB_ADDR_W-1:0] addr;
  logic [     DOM_W-1:0] didx;  // domain
  logic [           7:0] off;  // offset inside the domain block
  logic                  sel_dom;  // an implemented domain
  logic                  sel_opp;  // an implemented OPP_i
  logic [     OPP_W-1:0] oidx;  // i of OPP_i

  assign addr    = {sub_req_i.addr[SUB_ADDR_W-1:2], 2'b00};
  assign didx    = addr[9:8];
  assign off     = addr[7:0];
  assign oidx    = off[5:2];
  assign sel_dom = (32'(didx) < NUM_DVFS);
  assign sel_opp = sel_dom && (off[7:6] == DVFS_OPP0[7:6]) && (32'(oidx) < NUM_OPP);

  logic [OPP_BITS-1:0] wmask;  // byte-lane write mask of the bits of OPP_i
  assign wmask = OPP_BITS'(arp_strb_mask(sub_req_i.strb));

  // ----------------------------------------------------------------------------------------------
  // Per-domain registers
  // ----------------------------------------------------------------------------------------------
  logic           [NUM_DVFS-1:0][ DATA_W-1:0] timing_q;
  arp_droop_cfg_t [NUM_DVFS-1:0]              droop_q;
  logic           [NUM_DVFS-1:0][  EVT_W-1:0] evt_q;
  logic           [NUM_DVFS-1:0]              req_v_q;
  logic           [NUM_DVFS-1:0][  OPP_W-1:0] req_opp_q;
  logic           [NUM_DVFS-1:0]              clr_q;
  logic           [NUM_DVFS-1:0]              opp_wr_q;
  arp_opp_t       [NUM_DVFS-1:0][NUM_OPP-1:0] opp_q;

  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_dom
    logic              wr_dom;
    logic [DATA_W-1:0] evt_set;

    assign wr_dom = sub_req_i.wr && (32'(didx) == k);

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        timing_q[k] <= DVFS_TIMING_RST;
      end else if (wr_dom && (off == DVFS_TIMING)) begin
        timing_q[k] <= arp_wmerge(timing_q[k], sub_req_i.wdata, sub_req_i.strb);
      end
    end

    // DVFS_DROOP: storage for the implemented bits only
    logic [DATA_W-1:0] droop_word;
    logic [DATA_W-1:0] droop_next;

    assign droop_word = {droop_q[k].hold, 15'd0, droop_q[k].en};
    assign droop_next = arp_wmerge(droop_word, sub_req_i.wdata, sub_req_i.strb);

    // The unimplemented bits of the merged word (they read zero)
    logic unused_droop_next;
    assign unused_droop_next = ^droop_next[15:1];

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        droop_q[k] <= arp_droop_cfg_t'({DVFS_DROOP_RST[31:16], DVFS_DROOP_RST[0]});
      end else if (wr_dom && (off == DVFS_DROOP)) begin
        droop_q[k] <= arp_droop_cfg_t'({droop_next[31:16], droop_next[0]});
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        req_v_q[k]  <= 1'b0;
        clr_q[k]    <= 1'b0;
        opp_wr_q[k] <= 1'b0;
      end else begin
        req_v_q[k]  <= wr_dom && (off == DVFS_REQ);
        clr_q[k]    <= wr_dom && (off == DVFS_CMD) && sub_req_i.wdata[0];
        opp_wr_q[k] <= wr_dom && sel_opp;
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        req_opp_q[k] <= '0;
      end else if (wr_dom && (off == DVFS_REQ)) begin
        req_opp_q[k] <= sub_req_i.wdata[OPP_W-1:0];
      end
    end

    always_comb begin
      evt_set               = '0;
      evt_set[EVT_DONE]     = evt_i[k].done;
      evt_set[EVT_FAULT]    = evt_i[k].fault;
      evt_set[EVT_THROTTLE] = droop_start_i[k];
    end
    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        evt_q[k] <= '0;
      end else begin
        evt_q[k] <= EVT_W'(arp_w1c_next(DATA_W'(evt_q[k]), evt_set, wr_dom && (off == DVFS_EVT),
                                        sub_req_i.wdata, sub_req_i.strb));
      end
    end

    for (genvar i = 0; i < NUM_OPP; i++) begin : g_opp
      logic [OPP_BITS-1:0] cur;
      logic [OPP_BITS-1:0] msk;

      assign cur = OPP_BITS'(opp_q[k][i]);
      assign msk = wmask;

      always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
        if (!aon_rst_ni) begin
          opp_q[k][i] <= f_opp_rst(i);
        end else if (wr_dom && sel_opp && (32'(oidx) == i)) begin
          opp_q[k][i] <= arp_opp_t'((cur & ~msk) | (sub_req_i.wdata[OPP_BITS-1:0] & msk));
        end
      end
    end

    assign timing_o[k]    = arp_dvfs_timing_t'(timing_q[k]);
    assign droop_cfg_o[k] = droop_q[k];
    assign req_valid_o[k] = req_v_q[k];
    assign req_opp_o[k]   = req_opp_q[k];
    assign fault_clr_o[k] = clr_q[k];
    assign opp_wr_o[k]    = opp_wr_q[k];
  end

  assign opp_o = opp_q;

  // Interrupt events: any event of controller k, as instance k
  logic [NUM_DVFS-1:0] evt_any;

  always_comb begin
    for (int unsigned k = 0; k < NUM_DVFS; k++) evt_any[k] = (|evt_i[k]) || droop_start_i[k];
  end

  // ----------------------------------------------------------------------------------------------
  // Read data: per-domain select, then the domain, into one register (CMD registers read zero)
  // ----------------------------------------------------------------------------------------------
  logic [NUM_DVFS-1:0][DATA_W-1:0] dom_rd;

  always_comb begin
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      dom_rd[k] = '0;
      if (off[7:6] == DVFS_OPP0[7:6]) begin
        for (int unsigned i = 0; i < NUM_OPP; i++) begin
          if (32'(oidx) == i) dom_rd[k] = DATA_W'(opp_q[k][i]);
        end
      end else begin
        unique case (off)
          DVFS_TIMING:    dom_rd[k] = timing_q[k];
          DVFS_DROOP:     dom_rd[k] = {droop_q[k].hold, 15'd0, droop_q[k].en};
          DVFS_STATUS:    dom_rd[k] = DATA_W'(sts_i[k]);
          DVFS_DROOP_CNT: dom_rd[k] = droop_cnt_i[k];
          DVFS_EVT:       dom_rd[k] = DATA_W'(evt_q[k]);
          default:        dom_rd[k] = '0;
        endcase
      end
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
  logic wr_mapped;  // a writable register of this range
  logic rd_mapped;  // a readable register of this range

  assign wr_mapped = sel_dom && (sel_opp || (off == DVFS_REQ) || (off == DVFS_TIMING) ||
                                 (off == DVFS_EVT) || (off == DVFS_CMD) || (off == DVFS_DROOP));
  assign rd_mapped = wr_mapped || (sel_dom && ((off == DVFS_STATUS) || (off == DVFS_DROOP_CNT)));

  `ARP_ASSERT_EXPR(a_no_wr_rd, !(sub_req_i.wr && sub_req_i.rd), aon_clk_i, aon_rst_ni)
  // Only RW, W1C and CMD registers are written (the class is checked in apb_clk).
  `ARP_ASSERT_EXPR(a_wr_class, !sub_req_i.wr || wr_mapped, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_mapped, !sub_req_i.rd || rd_mapped, aon_clk_i, aon_rst_ni)
  // DVFS_REQ index below NUM_OPP (PSLVERR in apb_clk otherwise).
  logic wr_req;  // a DVFS_REQ write

  assign wr_req = sub_req_i.wr && sel_dom && (off == DVFS_REQ);

  `ARP_ASSERT_EXPR(a_req_range, !wr_req || (32'(sub_req_i.wdata[OPP_W-1:0]) < NUM_OPP), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {sub_rsp_o, req_valid_o, req_opp_o, fault_clr_o}, aon_clk_i,
                    aon_rst_ni)

endmodule
