// Equivalence miter of the cluster unit against a mutated copy (a deliberate test bug, see the
// mutant table): both instances see the same inputs from a reset in the first cycle, and every
// output must match in every cycle. Read with SYNTHESIS defined, so only these checks are proved.
// Parameters: the Bring-up configuration's.
module arp_cluster_miter
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD     = 3,
    parameter int unsigned NUM_MEMBER = 2
) (
    // Always-on clock and reset
    input logic                                 aon_clk_i,
    input logic                                 aon_rst_ni,
    // Configuration, the cluster domain's shared flag
    input arp_cl_cfg_t                          cfg_i,
    input logic                                 shared_i,
    // Policy units and the dependency matrix
    input logic        [NUM_PD-1:0]             need_on_i,
    input arp_pd_sts_t [NUM_PD-1:0]             pd_sts_i,
    input arp_pd_evt_t [NUM_PD-1:0]             pd_evt_i,
    input logic        [NUM_PD-1:0][NUM_PD-1:0] dep_row_i
);

  typedef struct packed {
    logic              hold;
    arp_mode_e         hold_mode;
    logic [NUM_PD-1:0] hold_dom;
    arp_cl_sts_t       sts;
    arp_cl_evt_t       evt;
  } outs_t;

  outs_t gold;
  outs_t gate;

  arp_cluster #(
      .NUM_PD    (NUM_PD),
      .NUM_MEMBER(NUM_MEMBER)
  ) u_gold (
      .aon_clk_i  (aon_clk_i),
      .aon_rst_ni (aon_rst_ni),
      .cfg_i      (cfg_i),
      .shared_i   (shared_i),
      .need_on_i  (need_on_i),
      .pd_sts_i   (pd_sts_i),
      .pd_evt_i   (pd_evt_i),
      .dep_row_i  (dep_row_i),
      .hold_o     (gold.hold),
      .hold_mode_o(gold.hold_mode),
      .hold_dom_o (gold.hold_dom),
      .sts_o      (gold.sts),
      .evt_o      (gold.evt)
  );

  arp_cluster_mut #(
      .NUM_PD    (NUM_PD),
      .NUM_MEMBER(NUM_MEMBER)
  ) u_gate (
      .aon_clk_i  (aon_clk_i),
      .aon_rst_ni (aon_rst_ni),
      .cfg_i      (cfg_i),
      .shared_i   (shared_i),
      .need_on_i  (need_on_i),
      .pd_sts_i   (pd_sts_i),
      .pd_evt_i   (pd_evt_i),
      .dep_row_i  (dep_row_i),
      .hold_o     (gate.hold),
      .hold_mode_o(gate.hold_mode),
      .hold_dom_o (gate.hold_dom),
      .sts_o      (gate.sts),
      .evt_o      (gate.evt)
  );

  // Reset in the first cycle; afterwards the reset is free (both instances see the same one)
  logic started = 1'b0;
  always_ff @(posedge aon_clk_i) started <= 1'b1;
  always_comb begin
    if (!started) assume (!aon_rst_ni);
  end

  // The first cycle after a reset
  logic after_rst_q;
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) after_rst_q <= 1'b1;
    else after_rst_q <= 1'b0;
  end

  always_comb begin
    if (started) a_equal : assert (gold == gate);
  end

  // Strengthening invariants (each proved as well): every register of the two instances agrees,
  // the previous-cycle error flag from the second cycle after a reset; in the first cycle after
  // a reset the causes are still at their reset value (so no error is presented)
  always_comb begin
    if (started) i_all_down_q : assert (u_gold.all_down_q == u_gate.all_down_q);
    if (started) i_any_up_q : assert (u_gold.any_up_q == u_gate.any_up_q);
    if (started) i_cause_pres_q : assert (u_gold.cause_pres_q == u_gate.cause_pres_q);
    if (started) i_cause_q : assert (u_gold.cause_q == u_gate.cause_q);
    if (started) i_cd_abort_q : assert (u_gold.cd_abort_q == u_gate.cd_abort_q);
    if (started) i_cd_busy_q : assert (u_gold.cd_busy_q == u_gate.cd_busy_q);
    if (started) i_cd_cur_q : assert (u_gold.cd_cur_q == u_gate.cd_cur_q);
    if (started) i_cd_denied_q : assert (u_gold.cd_denied_q == u_gate.cd_denied_q);
    if (started) i_cd_fault_q : assert (u_gold.cd_fault_q == u_gate.cd_fault_q);
    if (started) i_cd_flt_evt_q : assert (u_gold.cd_flt_evt_q == u_gate.cd_flt_evt_q);
    if (started) i_cd_prev_q : assert (u_gold.cd_prev_q == u_gate.cd_prev_q);
    if (started) i_cfg_new_q : assert (u_gold.cfg_new_q == u_gate.cfg_new_q);
    if (started) i_chg_q : assert (u_gold.chg_q == u_gate.chg_q);
    if (started) i_child_q : assert (u_gold.child_q == u_gate.child_q);
    if (started) i_cnt_bad_q : assert (u_gold.cnt_bad_q == u_gate.cnt_bad_q);
    if (started) i_cnt_q : assert (u_gold.cnt_q == u_gate.cnt_q);
    if (started) i_dom_bad_q : assert (u_gold.dom_bad_q == u_gate.dom_bad_q);
    if (started) i_dom_new2_q : assert (u_gold.dom_new2_q == u_gate.dom_new2_q);
    if (started) i_dom_new_q : assert (u_gold.dom_new_q == u_gate.dom_new_q);
    if (started) i_dom_q : assert (u_gold.dom_q == u_gate.dom_q);
    if (started) i_en_new2_q : assert (u_gold.en_new2_q == u_gate.en_new2_q);
    if (started) i_en_new_q : assert (u_gold.en_new_q == u_gate.en_new_q);
    if (started) i_en_q : assert (u_gold.en_q == u_gate.en_q);
    if (started) i_evt_q : assert (u_gold.evt_q == u_gate.evt_q);
    if (started) i_mdown_q : assert (u_gold.mdown_q == u_gate.mdown_q);
    if (started) i_mem_q : assert (u_gold.mem_q == u_gate.mem_q);
    if (started) i_mode_bad_q : assert (u_gold.mode_bad_q == u_gate.mode_bad_q);
    if (started) i_mode_q : assert (u_gold.mode_q == u_gate.mode_q);
    if (started) i_mup_q : assert (u_gold.mup_q == u_gate.mup_q);
    if (started) i_shared_q : assert (u_gold.shared_q == u_gate.shared_q);
    if (started) i_st_q : assert (u_gold.st_q == u_gate.st_q);
    if (started && !after_rst_q) i_err_q : assert (u_gold.err_q == u_gate.err_q);
    if (started && after_rst_q)
      i_first : assert ((u_gold.cause_q == '0) && (u_gold.cause_pres_q == '0));
  end

  // Not vacuous: a configuration error event, the hold, and the cycle after a reset with the
  // cluster enabled
  always_comb begin
    if (started) c_cfg_err : cover (gold.evt.cfg_err);
    if (started) c_hold : cover (gold.hold);
    if (started) c_first_en : cover (after_rst_q && cfg_i.enable);
  end

endmodule
