// Equivalence miter of the system power-state controller against a mutated copy (a deliberate
// test bug, see the mutant table): both instances see the same inputs from a reset in the first
// cycle, and every output must match in every cycle. Read with SYNTHESIS defined, so only these
// checks are proved. Parameters: the Bring-up configuration's.
module arp_sys_state_miter
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD       = 3,
    parameter int unsigned NUM_DVFS     = 1,
    parameter int unsigned NUM_OPP      = 4,
    parameter int unsigned NUM_WAKE     = 4,
    parameter int unsigned NUM_WKUP_CMP = 2,
    parameter int unsigned NUM_SYS_ROW  = 4
) (
    // Always-on clock and reset
    input logic                            aon_clk_i,
    input logic                            aon_rst_ni,
    // Register file side
    input arp_sys_cfg_t                    cfg_i,
    input arp_sys_row_t [ NUM_SYS_ROW-1:0] row_i,
    input arp_sys_cmd_t                    cmd_i,
    // Sleep request, wake sources
    input logic                            sleep_req_i,
    input logic         [    NUM_WAKE-1:0] wake_sync_i,
    input logic         [NUM_WKUP_CMP-1:0] wkup_match_i,
    input logic                            irq_s_i,
    input logic                            irq_ns_i,
    // Policy units and the thermal manager
    input arp_pd_sts_t  [      NUM_PD-1:0] pd_sts_i,
    input logic         [      NUM_PD-1:0] sys_drop_i,
    input logic         [      NUM_PD-1:0] emerg_off_i,
    input logic                            frozen_i
);

  typedef struct packed {
    arp_sys_sts_t                   sts;
    arp_sys_evt_t                   evt;
    logic                           sleep_ack;
    arp_sys_tgt_t [NUM_PD-1:0]      sys_tgt;
    logic [NUM_DVFS-1:0]            dvfs_v;
    logic [NUM_DVFS-1:0][OPP_W-1:0] dvfs_opp;
  } outs_t;

  outs_t gold;
  outs_t gate;

  arp_sys_state #(
      .NUM_PD      (NUM_PD),
      .NUM_DVFS    (NUM_DVFS),
      .NUM_OPP     (NUM_OPP),
      .NUM_WAKE    (NUM_WAKE),
      .NUM_WKUP_CMP(NUM_WKUP_CMP),
      .NUM_SYS_ROW (NUM_SYS_ROW)
  ) u_gold (
      .aon_clk_i       (aon_clk_i),
      .aon_rst_ni      (aon_rst_ni),
      .cfg_i           (cfg_i),
      .row_i           (row_i),
      .cmd_i           (cmd_i),
      .sts_o           (gold.sts),
      .evt_o           (gold.evt),
      .sleep_req_i     (sleep_req_i),
      .sleep_ack_o     (gold.sleep_ack),
      .wake_sync_i     (wake_sync_i),
      .wkup_match_i    (wkup_match_i),
      .irq_s_i         (irq_s_i),
      .irq_ns_i        (irq_ns_i),
      .pd_sts_i        (pd_sts_i),
      .sys_drop_i      (sys_drop_i),
      .sys_tgt_o       (gold.sys_tgt),
      .emerg_off_i     (emerg_off_i),
      .frozen_i        (frozen_i),
      .dvfs_req_valid_o(gold.dvfs_v),
      .dvfs_req_opp_o  (gold.dvfs_opp)
  );

  arp_sys_state_mut #(
      .NUM_PD      (NUM_PD),
      .NUM_DVFS    (NUM_DVFS),
      .NUM_OPP     (NUM_OPP),
      .NUM_WAKE    (NUM_WAKE),
      .NUM_WKUP_CMP(NUM_WKUP_CMP),
      .NUM_SYS_ROW (NUM_SYS_ROW)
  ) u_gate (
      .aon_clk_i       (aon_clk_i),
      .aon_rst_ni      (aon_rst_ni),
      .cfg_i           (cfg_i),
      .row_i           (row_i),
      .cmd_i           (cmd_i),
      .sts_o           (gate.sts),
      .evt_o           (gate.evt),
      .sleep_req_i     (sleep_req_i),
      .sleep_ack_o     (gate.sleep_ack),
      .wake_sync_i     (wake_sync_i),
      .wkup_match_i    (wkup_match_i),
      .irq_s_i         (irq_s_i),
      .irq_ns_i        (irq_ns_i),
      .pd_sts_i        (pd_sts_i),
      .sys_drop_i      (sys_drop_i),
      .sys_tgt_o       (gate.sys_tgt),
      .emerg_off_i     (emerg_off_i),
      .frozen_i        (frozen_i),
      .dvfs_req_valid_o(gate.dvfs_v),
      .dvfs_req_opp_o  (gate.dvfs_opp)
  );

  // Reset in the first cycle; afterwards the reset is free (both instances see the same one)
  logic started = 1'b0;
  always_ff @(posedge aon_clk_i) started <= 1'b1;
  always_comb begin
    if (!started) assume (!aon_rst_ni);
  end

  // Row indices in range, as the register file keeps them (a row field write past NUM_SYS_ROW
  // is ignored): an index out of range would read an undefined row, free in each instance
  always_comb begin
    a_sleep_row : assume (32'(cfg_i.sleep_row) < NUM_SYS_ROW);
    for (int unsigned r = 0; r < NUM_SYS_ROW; r++) begin
      assume (32'(row_i[r].wake_row) < NUM_SYS_ROW);
    end
  end

  always_comb begin
    if (started) a_equal : assert (gold == gate);
  end

  // Strengthening invariants (each proved as well): every register of the two instances agrees,
  // the hold flag whenever the controller is not idle (st_q 0: ST_IDLE, 1: ST_MOVE), the row
  // indices in range and the state one of the five
  always_comb begin
    if (started) i_meta_q : assert (u_gold.u_req_sync.meta_q == u_gate.u_req_sync.meta_q);
    if (started) i_sync_q : assert (u_gold.u_req_sync.sync_q == u_gate.u_req_sync.sync_q);
    if (started) i_st_q : assert (u_gold.st_q == u_gate.st_q);
    if (started) i_cur_row_q : assert (u_gold.cur_row_q == u_gate.cur_row_q);
    if (started) i_tgt_row_q : assert (u_gold.tgt_row_q == u_gate.tgt_row_q);
    if (started) i_ret_q : assert (u_gold.ret_q == u_gate.ret_q);
    if (started) i_drop_q : assert (u_gold.drop_q == u_gate.drop_q);
    if (started) i_ack_q : assert (u_gold.ack_q == u_gate.ack_q);
    if (started) i_served_q : assert (u_gold.served_q == u_gate.served_q);
    if (started) i_cause_q : assert (u_gold.cause_q == u_gate.cause_q);
    if (started) i_act_q : assert (u_gold.act_q == u_gate.act_q);
    if (started) i_ld_q : assert (u_gold.ld_q == u_gate.ld_q);
    if (started) i_tgt_q : assert (u_gold.tgt_q == u_gate.tgt_q);
    if (started) i_part_q : assert (u_gold.part_q == u_gate.part_q);
    if (started) i_evt_q : assert (u_gold.evt_q == u_gate.evt_q);
    if (started) i_dvfs_v_q : assert (u_gold.dvfs_v_q == u_gate.dvfs_v_q);
    if (started) i_dvfs_opp_q : assert (u_gold.dvfs_opp_q == u_gate.dvfs_opp_q);
    if (started) i_sleep_cnt_q : assert (u_gold.sleep_cnt_q == u_gate.sleep_cnt_q);
    if (started) i_part_cnt_q : assert (u_gold.part_cnt_q == u_gate.part_cnt_q);
    if (started)
      i_rows :
      assert ((32'(u_gold.tgt_row_q) < NUM_SYS_ROW) && (32'(u_gold.cur_row_q) < NUM_SYS_ROW));
    if (started) i_state : assert (u_gold.st_q <= 3'd4);
    if (started && (u_gold.st_q != 3'd0)) i_hold : assert (u_gold.hold_q == u_gate.hold_q);
  end

  // Not vacuous: a release command in a move, a held move, and a sleep entry are reached
  always_comb begin
    if (started) c_rel_move : cover (cmd_i.valid && cmd_i.rel && (u_gold.st_q == 3'd1));
    if (started) c_held : cover ((u_gold.st_q == 3'd0) && u_gold.hold_q);
    if (started) c_sleep : cover (gold.sleep_ack);
    if (started) c_differ : cover (u_gold.hold_q != u_gate.hold_q);
  end

endmodule
