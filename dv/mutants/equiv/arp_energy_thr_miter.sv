// Equivalence miter of the budget throttle against a mutated copy (a deliberate test bug, see the
// mutant table): both instances see the same inputs from a reset in the first cycle, and every
// output must match in every cycle. Read with SYNTHESIS defined, so only these checks are proved,
// and with MUT_M46 or MUT_M61 defined, which selects the strengthening invariants of that mutant.
// Parameters: the Bring-up configuration's.
module arp_energy_thr_miter
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD  = 3,
    parameter int unsigned NUM_OPP = 4
) (
    // Always-on clock and reset
    input logic                                      aon_clk_i,
    input logic                                      aon_rst_ni,
    // Present weights, requested index, configuration
    input logic            [NUM_PD-1:0][EN_PW_W-1:0] pw_i,
    input logic            [ OPP_W-1:0]              req_opp_i,
    input arp_en_bud_cfg_t                           cfg_i
);

  typedef struct packed {
    arp_en_bud_sts_t sts;
    arp_en_bud_evt_t evt;
  } outs_t;

  outs_t gold;
  outs_t gate;

  arp_energy_thr #(
      .NUM_PD (NUM_PD),
      .NUM_OPP(NUM_OPP)
  ) u_gold (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .pw_i      (pw_i),
      .req_opp_i (req_opp_i),
      .cfg_i     (cfg_i),
      .sts_o     (gold.sts),
      .evt_o     (gold.evt)
  );

  arp_energy_thr_mut #(
      .NUM_PD (NUM_PD),
      .NUM_OPP(NUM_OPP)
  ) u_gate (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .pw_i      (pw_i),
      .req_opp_i (req_opp_i),
      .cfg_i     (cfg_i),
      .sts_o     (gate.sts),
      .evt_o     (gate.evt)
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

`ifdef MUT_M61
  // The window energy may differ only from a disabled cycle until the first window after it
  // restarts the sum (f2_q): the gate accumulates while disabled, the gold unit holds
  logic may_differ_q;
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) may_differ_q <= 1'b0;
    else if (!cfg_i.en) may_differ_q <= 1'b1;
    else if (u_gold.f2_q) may_differ_q <= 1'b0;
  end
`endif

  // Strengthening invariants (each proved as well): every register of the two instances agrees,
  // but the mutated one where the invariants of its mutant say when it agrees
  always_comb begin
    if (started) i_run_q : assert (u_gold.run_q == u_gate.run_q);
    if (started) i_rem_q : assert (u_gold.rem_q == u_gate.rem_q);
    if (started) i_w_win_q : assert (u_gold.w_win_q == u_gate.w_win_q);
    if (started) i_part_q : assert (u_gold.part_q == u_gate.part_q);
    if (started) i_sum_q : assert (u_gold.sum_q == u_gate.sum_q);
    if (started) i_f1_q : assert (u_gold.f1_q == u_gate.f1_q);
    if (started) i_l1_q : assert (u_gold.l1_q == u_gate.l1_q);
    if (started) i_f2_q : assert (u_gold.f2_q == u_gate.f2_q);
    if (started) i_l2_q : assert (u_gold.l2_q == u_gate.l2_q);
    if (started) i_w1_q : assert (u_gold.w1_q == u_gate.w1_q);
    if (started) i_w2_q : assert (u_gold.w2_q == u_gate.w2_q);
    if (started) i_last_q : assert (u_gold.last_q == u_gate.last_q);
    if (started) i_w3_q : assert (u_gold.w3_q == u_gate.w3_q);
    if (started) i_dec_q : assert (u_gold.dec_q == u_gate.dec_q);
    if (started) i_cap_q : assert (u_gold.cap_q == u_gate.cap_q);
    if (started) i_rcnt_q : assert (u_gold.rcnt_q == u_gate.rcnt_q);
    if (started) i_over_q : assert (u_gold.over_q == u_gate.over_q);
    if (started) i_under_q : assert (u_gold.under_q == u_gate.under_q);
`ifdef MUT_M46
    // The exponent of a window's last cycle is still the window's in the cycle after it (the
    // next window's first cycle loads a new one only at its end)
    if (started) i_acc_q : assert (u_gold.acc_q == u_gate.acc_q);
    if (started && u_gold.l1_q) i_w1_win : assert (u_gold.w1_q == u_gold.w_win_q);
`endif
`ifdef MUT_M61
    if (started && !may_differ_q) i_acc_q : assert (u_gold.acc_q == u_gate.acc_q);
    // While they may differ no window ends: a restarted window is in its first three cycles
    if (started && may_differ_q) i_no_end : assert (!u_gold.l1_q && !u_gold.l2_q);
    if (started && may_differ_q && u_gold.run_q) i_restart : assert (u_gold.f1_q || u_gold.f2_q);
    if (started && u_gold.f1_q && u_gold.run_q) i_f1_rem : assert (u_gold.rem_q != '0);
`endif
  end

  // Not vacuous: decisions are made, the cap is lowered, the windows restart after a disable
  always_comb begin
    if (started) c_dec : cover (u_gold.dec_q && cfg_i.en);
    if (started) c_lowered : cover (gold.evt.lowered);
    if (started) c_restart : cover (u_gold.f2_q && u_gold.dec_q == 1'b0 && u_gold.acc_q != '0);
`ifdef MUT_M61
    if (started) c_differ : cover (u_gold.acc_q != u_gate.acc_q);
`endif
  end

endmodule
