// Equivalence miter of the DVFS controller against a mutated copy (a deliberate test bug, see the
// mutant table): both instances see the same inputs from a reset in the first cycle, and every
// output must match in every cycle. Read with SYNTHESIS defined, so only these checks are proved.
module arp_dvfs_miter
  import arp_pkg::*;
#(
    parameter int unsigned NUM_OPP = 4
) (
    // Always-on clock and reset
    input logic                             aon_clk_i,
    input logic                             aon_rst_ni,
    // Register file side
    input arp_opp_t         [  NUM_OPP-1:0] opp_i,
    input arp_dvfs_timing_t                 timing_i,
    input logic                             req_valid_i,
    input logic             [    OPP_W-1:0] req_opp_i,
    input logic                             fault_clr_i,
    // AVS unit side
    input logic                             avs_req_i,
    // Thermal manager side
    input logic             [    OPP_W-1:0] cap_i,
    input logic                             emerg_i,
    // PLL manager side
    input arp_pll_cfg_rsp_t                 pll_rsp_i,
    input logic             [PLL_CFG_W-1:0] pll_cfg_cur_i,
    // Clock controller and regulator acknowledges
    input logic                             div_ack_i,
    input logic                             vreg_ack_i,
    // Droop throttle level (status only)
    input logic                             throttle_i
);

  typedef struct packed {
    arp_dvfs_sts_t      sts;
    arp_dvfs_evt_t      evt;
    logic               avs_ack;
    logic               settled;
    logic               emg_done;
    arp_pll_cfg_req_t   pll_req;
    logic               div_req;
    logic [DIV_W-1:0]   div_m1;
    logic               vreg_req;
    logic [VCODE_W-1:0] vreg_code;
  } outs_t;

  outs_t gold;
  outs_t gate;

  arp_dvfs #(
      .NUM_OPP(NUM_OPP)
  ) u_gold (
      .aon_clk_i    (aon_clk_i),
      .aon_rst_ni   (aon_rst_ni),
      .opp_i        (opp_i),
      .timing_i     (timing_i),
      .req_valid_i  (req_valid_i),
      .req_opp_i    (req_opp_i),
      .fault_clr_i  (fault_clr_i),
      .sts_o        (gold.sts),
      .evt_o        (gold.evt),
      .avs_req_i    (avs_req_i),
      .avs_ack_o    (gold.avs_ack),
      .settled_o    (gold.settled),
      .cap_i        (cap_i),
      .emerg_i      (emerg_i),
      .emg_done_o   (gold.emg_done),
      .pll_req_o    (gold.pll_req),
      .pll_rsp_i    (pll_rsp_i),
      .pll_cfg_cur_i(pll_cfg_cur_i),
      .div_req_o    (gold.div_req),
      .div_m1_o     (gold.div_m1),
      .div_ack_i    (div_ack_i),
      .vreg_req_o   (gold.vreg_req),
      .vreg_code_o  (gold.vreg_code),
      .vreg_ack_i   (vreg_ack_i),
      .throttle_i   (throttle_i)
  );

  arp_dvfs_mut #(
      .NUM_OPP(NUM_OPP)
  ) u_gate (
      .aon_clk_i    (aon_clk_i),
      .aon_rst_ni   (aon_rst_ni),
      .opp_i        (opp_i),
      .timing_i     (timing_i),
      .req_valid_i  (req_valid_i),
      .req_opp_i    (req_opp_i),
      .fault_clr_i  (fault_clr_i),
      .sts_o        (gate.sts),
      .evt_o        (gate.evt),
      .avs_req_i    (avs_req_i),
      .avs_ack_o    (gate.avs_ack),
      .settled_o    (gate.settled),
      .cap_i        (cap_i),
      .emerg_i      (emerg_i),
      .emg_done_o   (gate.emg_done),
      .pll_req_o    (gate.pll_req),
      .pll_rsp_i    (pll_rsp_i),
      .pll_cfg_cur_i(pll_cfg_cur_i),
      .div_req_o    (gate.div_req),
      .div_m1_o     (gate.div_m1),
      .div_ack_i    (div_ack_i),
      .vreg_req_o   (gate.vreg_req),
      .vreg_code_o  (gate.vreg_code),
      .vreg_ack_i   (vreg_ack_i),
      .throttle_i   (throttle_i)
  );

  // Reset in the first cycle; afterwards the reset is free (both instances see the same one)
  logic started = 1'b0;
  always_ff @(posedge aon_clk_i) started <= 1'b1;
  always_comb begin
    if (!started) assume (!aon_rst_ni);
  end

  always_comb begin
    if (started) a_equal : assert (gold == gate);
  end

  // Strengthening invariants (each proved as well): every register of the two instances agrees,
  // the regulator phase whenever the controller is in the regulator state
  always_comb begin
    if (started) i_req_q : assert (u_gold.req_q == u_gate.req_q);
    if (started) i_st_q : assert (u_gold.st_q == u_gate.st_q);
    if (started) i_volt_q : assert (u_gold.volt_q == u_gate.volt_q);
    if (started) i_freq_q : assert (u_gold.freq_q == u_gate.freq_q);
    if (started) i_step_q : assert (u_gold.step_q == u_gate.step_q);
    if (started) i_relock_q : assert (u_gold.relock_q == u_gate.relock_q);
    if (started) i_div_first_q : assert (u_gold.div_first_q == u_gate.div_first_q);
    if (started) i_div_done_q : assert (u_gold.div_done_q == u_gate.div_done_q);
    if (started) i_rec_q : assert (u_gold.rec_q == u_gate.rec_q);
    if (started) i_vreq_q : assert (u_gold.vreq_q == u_gate.vreq_q);
    if (started) i_code_q : assert (u_gold.code_q == u_gate.code_q);
    if (started) i_code_ok_q : assert (u_gold.code_ok_q == u_gate.code_ok_q);
    if (started) i_dreq_q : assert (u_gold.dreq_q == u_gate.dreq_q);
    if (started) i_div_q : assert (u_gold.div_q == u_gate.div_q);
    if (started) i_preq_q : assert (u_gold.preq_q == u_gate.preq_q);
    if (started) i_pcfg_q : assert (u_gold.pcfg_q == u_gate.pcfg_q);
    if (started) i_cnt_q : assert (u_gold.cnt_q == u_gate.cnt_q);
    if (started) i_stepped_q : assert (u_gold.stepped_q == u_gate.stepped_q);
    if (started) i_evt_q : assert (u_gold.evt_q == u_gate.evt_q);
    if (started) i_emg_done_q : assert (u_gold.emg_done_q == u_gate.emg_done_q);
    if (started) i_avs_q : assert (u_gold.avs_q == u_gate.avs_q);
    if (started) i_avs_ack_q : assert (u_gold.avs_ack_q == u_gate.avs_ack_q);
    if (started && u_gold.st_q == DVFS_ST_VREG) i_vph : assert (u_gold.vph_q == u_gate.vph_q);
  end

  // Not vacuous: the regulator request rises and the controller reaches FAULT
  always_comb begin
    if (started) c_vreq : cover (gold.vreg_req);
    if (started) c_fault : cover (gold.evt.fault);
  end

endmodule
