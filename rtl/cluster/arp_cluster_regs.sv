// Cluster range register file: per cluster CL_CTRL, CL_MEMBERS, CL_HYST, CL_STATUS, CL_MDOWN,
// CL_COUNT, CL_EVT and CL_CMD.
// Function : holds each cluster's configuration, flags a cluster domain named by two enabled
//            clusters, counts each cluster's down entries and aborts (saturating, cleared by
//            CL_CMD bit 0; an event in the cycle of the clear counts after it), collects the
//            events in CL_EVT (write one to clear, a bit set by an event in the cycle of a clear
//            stays set), and serves reads.
// Latency  : a configuration write is seen by the cluster unit in the cycle after the write
//            strobe; shared_o one cycle later; counts and CL_EVT follow an event pulse by one
//            cycle, sub_rsp_o.evt[k] (an event of cluster k) as well; read data is registered,
//            valid in the cycle after rd and held until the next rd. Reports the security
//            attribute of each cluster, that of its cluster domain, in effect (ns_o) and at the
//            end of this cycle (ns_next_o, with a CL_CTRL write or an attribute change).
// Handshake: sub_req_i.wr and sub_req_i.rd are one-cycle strobes; the access class was checked in
//            apb_clk, so only RW, W1C and CMD registers of configured clusters are written.
module arp_cluster_regs
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_PD      = 3,
    parameter int unsigned NUM_CLUSTER = 1
) (
    // Always-on clock and reset
    input  logic                           aon_clk_i,
    input  logic                           aon_rst_ni,
    // Register block: accesses of the cluster range, read data and interrupt events
    input  arp_sub_req_t                   sub_req_i,
    output arp_sub_rsp_t                   sub_rsp_o,
    // Cluster units
    output arp_cl_cfg_t  [NUM_CLUSTER-1:0] cfg_o,
    output logic         [NUM_CLUSTER-1:0] shared_o,
    input  arp_cl_sts_t  [NUM_CLUSTER-1:0] sts_i,
    input  arp_cl_evt_t  [NUM_CLUSTER-1:0] evt_i,
    // Power domain attributes (1: non-secure) in effect and at the end of this cycle, and the
    // attribute of each cluster: its cluster domain's
    input  logic         [     MAX_PD-1:0] pd_ns_i,
    input  logic         [     MAX_PD-1:0] pd_ns_next_i,
    output logic         [NUM_CLUSTER-1:0] ns_o,
    output logic         [NUM_CLUSTER-1:0] ns_next_o
);

  `include "arp_assert.svh"

  if (NUM_PD < 2 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_cluster_regs: NUM_PD out of range");
  end
  if (NUM_CLUSTER < 1 || NUM_CLUSTER > MAX_CLUSTER) begin : g_chk_num_cluster
    $error("arp_cluster_regs: NUM_CLUSTER out of range");
  end

  localparam int unsigned KIDX_W = 5;  // cluster index field of an offset
  localparam int unsigned EVT_W = $bits(arp_cl_evt_t);
  localparam logic [CL_CNT_W-1:0] CNT_MAX = '1;

  // ----------------------------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------------------------
  logic [ SUB_ADDR_W-1:0] addr;
  logic [     KIDX_W-1:0] kidx;
  logic [            4:0] kreg;
  logic [NUM_CLUSTER-1:0] ksel;
  logic [     DATA_W-1:0] wmask;

  assign addr  = {sub_req_i.addr[SUB_ADDR_W-1:2], 2'b00};
  assign kidx  = addr[9:5];
  assign kreg  = addr[4:0];
  assign wmask = arp_strb_mask(sub_req_i.strb);

  always_comb begin : p_ksel
    for (int unsigned k = 0; k < NUM_CLUSTER; k++) begin
      ksel[k] = (32'(kidx) == k);
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Per cluster: configuration, events, counts
  // ----------------------------------------------------------------------------------------------
  logic      [NUM_CLUSTER-1:0]                en_q;
  arp_mode_e [NUM_CLUSTER-1:0]                mode_q;
  logic      [NUM_CLUSTER-1:0][ PD_IDX_W-1:0] dom_q;
  logic      [NUM_CLUSTER-1:0][   NUM_PD-1:0] mem_q;
  logic      [NUM_CLUSTER-1:0][CL_HYST_W-1:0] hyst_q;
  logic      [NUM_CLUSTER-1:0][    EVT_W-1:0] evt_q;
  logic      [NUM_CLUSTER-1:0][ CL_CNT_W-1:0] cnt_down_q;
  logic      [NUM_CLUSTER-1:0][ CL_CNT_W-1:0] cnt_abort_q;
  logic      [NUM_CLUSTER-1:0]                shared_q;
  logic      [NUM_CLUSTER-1:0][   DATA_W-1:0] ctrl_word;
  logic      [NUM_CLUSTER-1:0][   DATA_W-1:0] mem_word;
  logic      [NUM_CLUSTER-1:0][   DATA_W-1:0] hyst_word;
  logic      [NUM_CLUSTER-1:0][   DATA_W-1:0] sts_word;
  logic      [NUM_CLUSTER-1:0][   DATA_W-1:0] mdown_word;
  logic      [NUM_CLUSTER-1:0][   DATA_W-1:0] cnt_word;
  logic      [NUM_CLUSTER-1:0][   DATA_W-1:0] evt_word;

  // Saturating count of one event, after an optional clear
  function automatic logic [CL_CNT_W-1:0] cnt_next(logic [CL_CNT_W-1:0] c, logic clr, logic inc);
    logic [CL_CNT_W-1:0] base;
    base = clr ? '0 : c;
    if (inc && base != CNT_MAX) return base + CL_CNT_W'(1);
    return base;
  endfunction

  for (genvar k = 0; k < NUM_CLUSTER; k++) begin : g_cl
    logic                 ctrl_we;
    logic                 mem_we;
    logic                 hyst_we;
    logic                 evt_we;
    logic                 cnt_clr;
    logic [   DATA_W-1:0] ctrl_m;
    logic [   NUM_PD-1:0] mem_m;
    logic [CL_HYST_W-1:0] hyst_m;
    logic [    EVT_W-1:0] evt_set;
    logic [    EVT_W-1:0] evt_clr;

    assign ctrl_we = sub_req_i.wr && ksel[k] && (kreg == CL_CTRL);
    assign mem_we  = sub_req_i.wr && ksel[k] && (kreg == CL_MEMBERS);
    assign hyst_we = sub_req_i.wr && ksel[k] && (kreg == CL_HYST);
    assign evt_we  = sub_req_i.wr && ksel[k] && (kreg == CL_EVT);
    assign cnt_clr = sub_req_i.wr && ksel[k] && (kreg == CL_CMD) && sub_req_i.wdata[0];
    assign ctrl_m  = arp_wmerge(ctrl_word[k], sub_req_i.wdata, sub_req_i.strb);
    assign mem_m   = NUM_PD'(arp_wmerge(mem_word[k], sub_req_i.wdata, sub_req_i.strb));
    assign hyst_m  = CL_HYST_W'(arp_wmerge(hyst_word[k], sub_req_i.wdata, sub_req_i.strb));
    assign evt_set = evt_i[k];
    assign evt_clr = evt_we ? EVT_W'(sub_req_i.wdata & wmask) : '0;

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        en_q[k]   <= 1'b0;
        mode_q[k] <= MODE_OFF;
        dom_q[k]  <= '0;
        mem_q[k]  <= '0;
        hyst_q[k] <= '0;
      end else begin
        if (ctrl_we) begin
          en_q[k]   <= ctrl_m[CL_CTRL_EN];
          mode_q[k] <= arp_mode_e'(ctrl_m[CL_CTRL_MODE_LSB+:MODE_W]);
          dom_q[k]  <= ctrl_m[CL_CTRL_DOM_LSB+:PD_IDX_W];
        end
        if (mem_we) mem_q[k] <= mem_m;
        if (hyst_we) hyst_q[k] <= hyst_m;
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        evt_q[k]       <= '0;
        cnt_down_q[k]  <= '0;
        cnt_abort_q[k] <= '0;
      end else begin
        evt_q[k]       <= (evt_q[k] & ~evt_clr) | evt_set;
        cnt_down_q[k]  <= cnt_next(cnt_down_q[k], cnt_clr, evt_i[k].down);
        cnt_abort_q[k] <= cnt_next(cnt_abort_q[k], cnt_clr, evt_i[k].aborted);
      end
    end

    // Read words
    always_comb begin : p_words
      ctrl_word[k]                              = '0;
      ctrl_word[k][CL_CTRL_EN]                  = en_q[k];
      ctrl_word[k][CL_CTRL_MODE_LSB+:MODE_W]    = mode_q[k];
      ctrl_word[k][CL_CTRL_DOM_LSB+:PD_IDX_W]   = dom_q[k];
      mem_word[k]                               = '0;
      mem_word[k][NUM_PD-1:0]                   = mem_q[k];
      hyst_word[k]                              = '0;
      hyst_word[k][CL_HYST_W-1:0]               = hyst_q[k];
      sts_word[k]                               = '0;
      sts_word[k][CL_STS_STATE_LSB+:2]          = sts_i[k].state;
      sts_word[k][CL_STS_MDOWN]                 = sts_i[k].members_down;
      sts_word[k][CL_STS_CDOWN]                 = sts_i[k].cluster_down;
      sts_word[k][CL_STS_ERR]                   = sts_i[k].cfg_err;
      sts_word[k][CL_STS_CAUSE_LSB+:5]          = sts_i[k].cause;
      mdown_word[k]                             = '0;
      mdown_word[k][NUM_PD-1:0]                 = sts_i[k].mdown[NUM_PD-1:0];
      cnt_word[k]                               = '0;
      cnt_word[k][CL_CNT_W-1:0]                 = cnt_down_q[k];
      cnt_word[k][CL_COUNT_ABORT_LSB+:CL_CNT_W] = cnt_abort_q[k];
      evt_word[k]                               = '0;
      evt_word[k][EVT_W-1:0]                    = evt_q[k];
    end

    // Attribute of the cluster: that of the domain its CL_CTRL names, now and after this cycle
    // (a domain index past NUM_PD has a zero attribute bit: secure)
    logic [PD_IDX_W-1:0] dom_d;

    assign dom_d        = ctrl_we ? ctrl_m[CL_CTRL_DOM_LSB+:PD_IDX_W] : dom_q[k];
    assign ns_o[k]      = pd_ns_i[dom_q[k]];
    assign ns_next_o[k] = pd_ns_next_i[dom_d];

    // Configuration to the cluster unit
    always_comb begin : p_cfg
      cfg_o[k]                     = '0;
      cfg_o[k].enable              = en_q[k];
      cfg_o[k].idle_mode           = mode_q[k];
      cfg_o[k].dom                 = dom_q[k];
      cfg_o[k].members[NUM_PD-1:0] = mem_q[k];
      cfg_o[k].hyst                = hyst_q[k];
    end
  end

  // A cluster domain named by two enabled clusters: both are flagged (registered)
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      shared_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NUM_CLUSTER; k++) begin
        shared_q[k] <= 1'b0;
        for (int unsigned j = 0; j < NUM_CLUSTER; j++) begin
          if (j != k && en_q[k] && en_q[j] && dom_q[j] == dom_q[k]) shared_q[k] <= 1'b1;
        end
      end
    end
  end

  assign shared_o = shared_q;

  // ----------------------------------------------------------------------------------------------
  // Read data (registered at rd, held until the next rd) and the interrupt event
  // ----------------------------------------------------------------------------------------------
  logic [     DATA_W-1:0] rdata_d;
  logic [NUM_CLUSTER-1:0] evt_any;  // cluster k: an event this cycle

  always_comb begin : p_rdata
    rdata_d = '0;
    for (int unsigned k = 0; k < NUM_CLUSTER; k++) begin
      if (ksel[k]) begin
        unique case (kreg)
          CL_CTRL:    rdata_d = ctrl_word[k];
          CL_MEMBERS: rdata_d = mem_word[k];
          CL_HYST:    rdata_d = hyst_word[k];
          CL_STATUS:  rdata_d = sts_word[k];
          CL_MDOWN:   rdata_d = mdown_word[k];
          CL_COUNT:   rdata_d = cnt_word[k];
          CL_EVT:     rdata_d = evt_word[k];
          default:    rdata_d = '0;
        endcase
      end
    end
  end

  always_comb begin : p_evt_any
    for (int unsigned k = 0; k < NUM_CLUSTER; k++) evt_any[k] = |evt_i[k];
  end

  // Event bit k: cluster k
  arp_sub_rsp #(
      .EVT_N  (NUM_CLUSTER),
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
  `ARP_ASSERT_EXPR(a_one_access, !(sub_req_i.wr && sub_req_i.rd), aon_clk_i, aon_rst_ni)
  for (genvar k = 0; k < NUM_CLUSTER; k++) begin : g_chk
    // A count never wraps: it stays at its maximum
    `ARP_ASSERT(a_down_sat,
                cnt_down_q[k] == CNT_MAX && !g_cl[k].cnt_clr |=> cnt_down_q[k] == CNT_MAX,
                aon_clk_i, aon_rst_ni)
    `ARP_ASSERT(a_abort_sat,
                cnt_abort_q[k] == CNT_MAX && !g_cl[k].cnt_clr |=> cnt_abort_q[k] == CNT_MAX,
                aon_clk_i, aon_rst_ni)
    // An event sets its bit in the next cycle, whatever the same-cycle clear
    `ARP_ASSERT(a_evt_sets, |evt_i[k] |=> ((evt_q[k] & $past(evt_i[k])) == $past(evt_i[k])),
                aon_clk_i, aon_rst_ni)
    `ARP_COVER(c_down_sat, cnt_down_q[k] == CNT_MAX && evt_i[k].down, aon_clk_i, aon_rst_ni)
  end
  // The attribute reported for the next cycle is the one in effect then
  `ARP_ASSERT(a_ns_next, 1'b1 |=> (ns_o == $past(ns_next_o)), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {sub_rsp_o, cfg_o, shared_o, ns_o, ns_next_o}, aon_clk_i,
                    aon_rst_ni)

endmodule
