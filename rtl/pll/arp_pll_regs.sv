// PLL range register file (PLL_TIMING, PLL_EVT, per PLL PLL_CTRL, PLL_STATUS, PLL_CMD).
// Function : holds the PLL timing and the software controls, turns each PLL_CTRL write into a
//            software request of the PLL manager and each PLL_CMD bit 0 into a loss-count clear,
//            collects the PLL manager's events in PLL_EVT (write one to clear, a bit set by
//            hardware in the cycle of a clear stays set), and serves reads.
// Latency  : sw_req_o and loss_clr_o pulse in the cycle after the write strobe (sw_req_o carries
//            the register value after the write); read data is registered, valid in the cycle
//            after rd and held until the next rd; sub_rsp_o.evt[p] pulses in the cycle after any
//            event pulse of PLL p (the interrupt source's instance p).
// Handshake: sub_req_i.wr and sub_req_i.rd are one-cycle strobes; the access class was checked
//            in apb_clk, so only RW, W1C and CMD registers are written.
module arp_pll_regs
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_PLL = 2
) (
    // Always-on clock and reset
    input  logic                          aon_clk_i,
    input  logic                          aon_rst_ni,  // also sampled by assertions
    // Register block: accesses of the PLL range, read data and interrupt events
    input  arp_sub_req_t                  sub_req_i,
    output arp_sub_rsp_t                  sub_rsp_o,
    // PLL manager
    output arp_pll_timing_t               timing_o,
    output arp_pll_sw_req_t [NUM_PLL-1:0] sw_req_o,
    output logic            [NUM_PLL-1:0] loss_clr_o,
    input  arp_pll_sts_t    [NUM_PLL-1:0] sts_i,
    input  arp_pll_evt_t    [NUM_PLL-1:0] evt_i
);

  `include "arp_assert.svh"

  if (NUM_PLL < 1 || NUM_PLL > MAX_PLL) begin : g_chk_num_pll
    $error("arp_pll_regs: NUM_PLL out of range");
  end

  localparam int unsigned PLL_P_W = 3;  // PLL index field of an offset
  localparam int unsigned CTRL_EN = 0;  // PLL_CTRL enable bit
  localparam int unsigned CTRL_CFG_LSB = 8;  // PLL_CTRL setting field

  // ----------------------------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------------------------
  logic [SUB_ADDR_W-1:0] addr;
  logic                  sel_timing;
  logic                  sel_evt;
  logic                  sel_pll;  // per-PLL block of an implemented PLL
  logic [   PLL_P_W-1:0] pidx;
  logic [           3:0] preg;

  assign addr       = {sub_req_i.addr[SUB_ADDR_W-1:2], 2'b00};
  assign sel_timing = (addr == PLL_TIMING);
  assign sel_evt    = (addr == PLL_EVT);
  assign pidx       = addr[6:4];
  assign preg       = addr[3:0];
  assign sel_pll    = (addr[9:7] == PLL_P_BASE[9:7]) && (32'(pidx) < NUM_PLL);

  // ----------------------------------------------------------------------------------------------
  // PLL_TIMING
  // ----------------------------------------------------------------------------------------------
  logic [DATA_W-1:0] timing_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      timing_q <= PLL_TIMING_RST;
    end else if (sub_req_i.wr && sel_timing) begin
      timing_q <= arp_wmerge(timing_q, sub_req_i.wdata, sub_req_i.strb);
    end
  end

  assign timing_o = arp_pll_timing_t'(timing_q);

  // ----------------------------------------------------------------------------------------------
  // PLL_CTRL (software requests) and PLL_CMD (loss count clear)
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PLL-1:0]                ctrl_en_q;
  logic [NUM_PLL-1:0][PLL_CFG_W-1:0] ctrl_cfg_q;
  logic [NUM_PLL-1:0]                ctrl_wr_q;  // PLL_CTRL written in the previous cycle
  logic [NUM_PLL-1:0]                loss_clr_q;

  for (genvar p = 0; p < NUM_PLL; p++) begin : g_ctrl
    logic wr_ctrl;
    logic wr_cmd;

    assign wr_ctrl = sub_req_i.wr && sel_pll && (32'(pidx) == p) && (preg == PLL_CTRL);
    assign wr_cmd  = sub_req_i.wr && sel_pll && (32'(pidx) == p) && (preg == PLL_CMD);

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        ctrl_en_q[p]  <= 1'b0;
        ctrl_cfg_q[p] <= '0;
      end else if (wr_ctrl) begin
        if (sub_req_i.strb[0]) ctrl_en_q[p] <= sub_req_i.wdata[CTRL_EN];
        if (sub_req_i.strb[1]) ctrl_cfg_q[p] <= sub_req_i.wdata[CTRL_CFG_LSB+:PLL_CFG_W];
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        ctrl_wr_q[p]  <= 1'b0;
        loss_clr_q[p] <= 1'b0;
      end else begin
        ctrl_wr_q[p]  <= wr_ctrl;
        loss_clr_q[p] <= wr_cmd && sub_req_i.wdata[0];
      end
    end

    assign sw_req_o[p].valid  = ctrl_wr_q[p];
    assign sw_req_o[p].enable = ctrl_en_q[p];
    assign sw_req_o[p].cfg    = ctrl_cfg_q[p];
  end

  assign loss_clr_o = loss_clr_q;

  // ----------------------------------------------------------------------------------------------
  // PLL_EVT: [p] locked, [8+p] lock loss, [16+p] lock error; set over clear
  // ----------------------------------------------------------------------------------------------
  // Only the bits of the configured PLLs are stored (the others read zero)
  localparam logic [DATA_W-1:0] EVT_FIELDS = DATA_W'({
    MAX_PLL'((64'd1 << NUM_PLL) - 1),
    MAX_PLL'((64'd1 << NUM_PLL) - 1),
    MAX_PLL'((64'd1 << NUM_PLL) - 1)
  });

  logic [ DATA_W-1:0] evt_q;
  logic [ DATA_W-1:0] evt_set;
  logic [NUM_PLL-1:0] evt_any;  // PLL p: an event this cycle (interrupt instance p)

  always_comb begin
    evt_set = '0;
    for (int unsigned p = 0; p < NUM_PLL; p++) begin
      evt_set[PLL_EVT_LOCKED_LSB+p] = evt_i[p].locked;
      evt_set[PLL_EVT_LOSS_LSB+p]   = evt_i[p].loss;
      evt_set[PLL_EVT_ERR_LSB+p]    = evt_i[p].lock_err;
      evt_any[p]                    = evt_i[p].locked || evt_i[p].loss || evt_i[p].lock_err;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= arp_w1c_next(evt_q, evt_set, sub_req_i.wr && sel_evt, sub_req_i.wdata,
                            sub_req_i.strb) & EVT_FIELDS;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Read data: one registered mux stage (reads of CMD registers return zero)
  // ----------------------------------------------------------------------------------------------
  logic [DATA_W-1:0] rdata_d;

  always_comb begin
    rdata_d = '0;
    if (sel_timing) begin
      rdata_d = timing_q;
    end else if (sel_evt) begin
      rdata_d = evt_q;
    end else if (sel_pll) begin
      for (int unsigned p = 0; p < NUM_PLL; p++) begin
        if (32'(pidx) == p) begin
          unique case (preg)
            PLL_CTRL: begin
              rdata_d[CTRL_EN]                 = ctrl_en_q[p];
              rdata_d[CTRL_CFG_LSB+:PLL_CFG_W] = ctrl_cfg_q[p];
            end
            PLL_STATUS: rdata_d = DATA_W'(sts_i[p]);
            default:    rdata_d = '0;
          endcase
        end
      end
    end
  end

  arp_sub_rsp #(
      .EVT_N  (NUM_PLL),
      .EVT_REG(1'b1)
  ) u_rsp (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .rd_i      (sub_req_i.rd),
      .rdata_i   (rdata_d),
      .idx_i     (1'b0),
      .evt_i     (evt_any),
      .sub_rsp_o (sub_rsp_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  logic wr_mapped;  // a writable register of this range
  logic rd_mapped;  // a readable register of this range

  assign wr_mapped = sel_timing || sel_evt || (sel_pll && (preg == PLL_CTRL || preg == PLL_CMD));
  assign rd_mapped = wr_mapped || (sel_pll && (preg == PLL_STATUS));

  `ARP_ASSERT_EXPR(a_no_wr_rd, !(sub_req_i.wr && sub_req_i.rd), aon_clk_i, aon_rst_ni)
  // Only RW, W1C and CMD registers are written (the class is checked in apb_clk).
  `ARP_ASSERT_EXPR(a_wr_class, !sub_req_i.wr || wr_mapped, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_mapped, !sub_req_i.rd || rd_mapped, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {sub_rsp_o, sw_req_o, loss_clr_o, timing_o}, aon_clk_i, aon_rst_ni)

endmodule
