// Energy unit: per power domain energy counters, per DVFS domain budget throttling.
// Function : registers every domain's state class (from the policy unit's settled mode and
//            clock-gated idle bit) and every DVFS domain's operating point (the higher of its
//            voltage and frequency points), detects the changes that need a present weight
//            recomputed, and holds the scaled-weight update (one shared multiplier), the
//            counters, one budget throttle per DVFS domain and the register file of the two
//            energy ranges. Drives each DVFS controller's cap: the lower of the thermal cap and
//            the throttle cap; a lowering goes one point below the lower of the cap and the
//            DVFS controller's requested index (req_opp_i).
// Latency  : the class and point registered in the cycle after the status ports show them; a
//            change is taken into the present weight 4 to NUM_PD + 3 cycles after it shows at the
//            ports (see arp_energy_wupd); a throttle decision's cap shows 4 cycles after the
//            window's last cycle. cap_o is combinational from the thermal cap and throttle cap
//            flops.
// Handshake: sub_req_i wr/rd are one-cycle strobes; read data registered (cycle after rd).
module arp_energy
  import arp_pkg::*;
#(
    parameter int unsigned                               NUM_PD   = 3,
    parameter int unsigned                               NUM_DVFS = 1,
    parameter int unsigned                               NUM_OPP  = 4,
    parameter int unsigned                               NUM_CLK  = 8,
    // Static topology of the top level
    parameter logic        [MAX_CLK-1:0][  PD_IDX_W-1:0] CLK_PD   = '0,  // power domain of a clock
    parameter logic        [MAX_CLK-1:0][DVFS_IDX_W-1:0] CLK_DVFS = '1   // DVFS domain or DVFS_NONE
) (
    // Always-on clock and reset
    input  logic                                    aon_clk_i,
    input  logic                                    aon_rst_ni,
    // Register block: [0] energy range, [1] second energy range
    input  arp_sub_req_t  [         1:0]            sub_req_i,
    output arp_sub_rsp_t  [         1:0]            sub_rsp_o,
    // Policy units' status (settled mode, clock-gated idle)
    input  arp_pd_sts_t   [  NUM_PD-1:0]            pd_sts_i,
    // DVFS controllers' status (voltage and frequency points)
    input  arp_dvfs_sts_t [NUM_DVFS-1:0]            dvfs_sts_i,
    // DVFS controllers' requested indices (before any cap), for the throttle's lowering
    input  logic          [NUM_DVFS-1:0][OPP_W-1:0] req_opp_i,
    // Thermal manager's caps in, combined caps out to the DVFS controllers
    input  logic          [NUM_DVFS-1:0][OPP_W-1:0] th_cap_i,
    output logic          [NUM_DVFS-1:0][OPP_W-1:0] cap_o
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Parameters and the DVFS domain of each power domain
  // ----------------------------------------------------------------------------------------------
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_energy: NUM_PD out of range");
  end
  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_num_dvfs
    $error("arp_energy: NUM_DVFS out of range");
  end
  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_chk_num_opp
    $error("arp_energy: NUM_OPP out of range");
  end
  if (NUM_CLK < 1 || NUM_CLK > MAX_CLK) begin : g_chk_num_clk
    $error("arp_energy: NUM_CLK out of range");
  end

  // Power domain d belongs to the DVFS domain of its clocks that are in one (the check below
  // makes that DVFS domain unique), or to none.
  function automatic logic [MAX_PD-1:0][DVFS_IDX_W-1:0] f_pd_dvfs();
    logic [MAX_PD-1:0][DVFS_IDX_W-1:0] t;
    t = '1;
    for (int unsigned c = 0; c < NUM_CLK; c++) begin
      if (CLK_DVFS[c] != DVFS_NONE && 32'(CLK_PD[c]) < NUM_PD) t[CLK_PD[c]] = CLK_DVFS[c];
    end
    return t;
  endfunction

  localparam logic [MAX_PD-1:0][DVFS_IDX_W-1:0] PD_DVFS = f_pd_dvfs();

  // Reset value of each DVFS domain's budget group: the power domains that belong to it.
  function automatic logic [MAX_DVFS-1:0][MAX_PD-1:0] f_grp_rst();
    logic [MAX_DVFS-1:0][MAX_PD-1:0] g;
    g = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      if (PD_DVFS[d] != DVFS_NONE) g[PD_DVFS[d]][d] = 1'b1;
    end
    return g;
  endfunction

  localparam logic [MAX_DVFS-1:0][MAX_PD-1:0] GRP_RST = f_grp_rst();

  for (genvar c = 0; c < NUM_CLK; c++) begin : g_chk_clk
    if (32'(CLK_PD[c]) >= NUM_PD) begin : g_err_pd
      $error("arp_energy: CLK_PD entry out of range");
    end else if (CLK_DVFS[c] != DVFS_NONE) begin : g_dv
      if (32'(CLK_DVFS[c]) >= NUM_DVFS) begin : g_err_dv
        $error("arp_energy: CLK_DVFS entry out of range");
      end
      if (PD_DVFS[CLK_PD[c]] != CLK_DVFS[c]) begin : g_err_two
        $error("arp_energy: a power domain has clocks in two DVFS domains");
      end
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Input registers and change detection
  // ----------------------------------------------------------------------------------------------
  arp_en_cls_e [  NUM_PD-1:0]                           cls_in;
  arp_en_cls_e [  NUM_PD-1:0]                           cls_q;
  logic        [NUM_DVFS-1:0][  OPP_W-1:0]              opp_in;
  logic        [NUM_DVFS-1:0][  OPP_W-1:0]              opp_q;
  logic        [NUM_DVFS-1:0]                           opp_chg;
  logic        [  NUM_PD-1:0]                           chg;
  arp_en_w_t   [  NUM_PD-1:0]                           w;
  logic        [  NUM_PD-1:0]                           w_wr;
  logic        [  NUM_PD-1:0]                           clr;
  logic        [NUM_DVFS-1:0][NUM_OPP-1:0][EN_PF_W-1:0] pf;
  logic        [NUM_DVFS-1:0]                           pf_wr;

  always_comb begin : p_inputs
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      cls_in[d] = arp_en_cls(pd_sts_i[d].cur_mode, pd_sts_i[d].clk_idle);
    end
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      opp_in[k] = (dvfs_sts_i[k].volt_opp > dvfs_sts_i[k].freq_opp) ? dvfs_sts_i[k].volt_opp :
          dvfs_sts_i[k].freq_opp;
      opp_chg[k] = (opp_in[k] != opp_q[k]);
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      cls_q <= {NUM_PD{EN_CLS_OFF}};
      opp_q <= '0;
    end else begin
      cls_q <= cls_in;
      opp_q <= opp_in;
    end
  end

  for (genvar d = 0; d < NUM_PD; d++) begin : g_chg
    if (PD_DVFS[d] == DVFS_NONE) begin : g_plain
      assign chg[d] = (cls_in[d] != cls_q[d]) || w_wr[d];
    end else begin : g_dv
      localparam int unsigned K = 32'(PD_DVFS[d]);
      assign chg[d] = (cls_in[d] != cls_q[d]) || w_wr[d] || opp_chg[K] || pf_wr[K];
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Scaled-weight update, counters, throttles, register file
  // ----------------------------------------------------------------------------------------------
  logic            [  NUM_PD-1:0][EN_PW_W-1:0] pw;
  logic            [  NUM_PD-1:0]              pend;
  arp_en_cnt_t     [  NUM_PD-1:0]              cnt;
  arp_en_bud_cfg_t [NUM_DVFS-1:0]              bud_cfg;
  arp_en_bud_sts_t [NUM_DVFS-1:0]              bud_sts;
  arp_en_bud_evt_t [NUM_DVFS-1:0]              bud_evt;

  arp_energy_wupd #(
      .NUM_PD  (NUM_PD),
      .NUM_DVFS(NUM_DVFS),
      .NUM_OPP (NUM_OPP),
      .PD_DVFS (PD_DVFS)
  ) u_wupd (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .cls_i     (cls_q),
      .opp_i     (opp_q),
      .chg_i     (chg),
      .w_i       (w),
      .pf_i      (pf),
      .pw_o      (pw),
      .pend_o    (pend)
  );

  arp_energy_acc #(
      .NUM_PD(NUM_PD)
  ) u_acc (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .pw_i      (pw),
      .clr_i     (clr),
      .cnt_o     (cnt)
  );

  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_thr
    arp_energy_thr #(
        .NUM_PD (NUM_PD),
        .NUM_OPP(NUM_OPP)
    ) u_thr (
        .aon_clk_i (aon_clk_i),
        .aon_rst_ni(aon_rst_ni),
        .pw_i      (pw),
        .req_opp_i (req_opp_i[k]),
        .cfg_i     (bud_cfg[k]),
        .sts_o     (bud_sts[k]),
        .evt_o     (bud_evt[k])
    );

    assign cap_o[k] = (th_cap_i[k] < bud_sts[k].cap) ? th_cap_i[k] : bud_sts[k].cap;
  end

  arp_energy_regs #(
      .NUM_PD  (NUM_PD),
      .NUM_DVFS(NUM_DVFS),
      .NUM_OPP (NUM_OPP),
      .GRP_RST (GRP_RST)
  ) u_regs (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .sub_req_i (sub_req_i),
      .sub_rsp_o (sub_rsp_o),
      .w_o       (w),
      .w_wr_o    (w_wr),
      .clr_o     (clr),
      .cnt_i     (cnt),
      .pw_i      (pw),
      .cls_i     (cls_q),
      .pend_i    (pend),
      .pf_o      (pf),
      .pf_wr_o   (pf_wr),
      .bud_cfg_o (bud_cfg),
      .bud_sts_i (bud_sts),
      .bud_evt_i (bud_evt)
  );

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_chk_cap
    `ARP_ASSERT_EXPR(a_cap_low, (cap_o[k] <= th_cap_i[k]) && (cap_o[k] <= bud_sts[k].cap),
                     aon_clk_i, aon_rst_ni)
  end
  `ARP_ASSERT_KNOWN(a_known_out, {sub_rsp_o, cap_o}, aon_clk_i, aon_rst_ni)

  // Status fields other than the settled mode and clock-gated idle bit, and the DVFS status
  // fields other than the two points, are not used here; the point changes and factor writes of a
  // DVFS domain that no power domain belongs to are not used either.
  logic unused_sts;
  assign unused_sts = ^{pd_sts_i, dvfs_sts_i, opp_chg, pf_wr};

endmodule
