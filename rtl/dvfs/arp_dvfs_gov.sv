// Hardware DVFS governor of one DVFS domain.
// Function : counts the synchronized busy inputs over windows of 2^w aon_clk cycles; at each
//            window's end takes the utilization as a shift of the count (0 to 256), keeps the
//            runs of windows above the up threshold and below the down threshold and, when a run
//            reaches its programmed length, decides one step down, or up by one step or to the
//            up point (jump mode), bounded by the minimum and maximum points. While selected it
//            drives the DVFS controller's request path (software's DVFS_REQ pulses are dropped);
//            otherwise the path carries DVFS_REQ unchanged. No decision while the controller is
//            in FAULT.
// Latency  : busy_i enters through arp_sync2 (2 to 3 edges). The edge after a window's last
//            cycle loads its count; the next edge loads the utilization and the decision and
//            raises req_valid_o (in the second cycle after the window's last cycle). The software
//            path passes through with no added cycle.
// Handshake: sw_req_valid_i, req_valid_o, restart_i, dec_clr_i and evt_o are one-cycle pulses.
module arp_dvfs_gov
  import arp_pkg::*;
#(
    parameter int unsigned NUM_OPP  = 4,
    parameter int unsigned NUM_BUSY = 2
) (
    // Always-on clock and reset
    input  logic                          aon_clk_i,
    input  logic                          aon_rst_ni,      // also sampled by assertions
    // Register file: configuration, window restart, decision count clear, status, event
    input  arp_gov_cfg_t                  cfg_i,
    input  logic                          restart_i,       // one cycle: GOV_CTRL written
    input  logic                          dec_clr_i,       // one cycle: GOV_CMD bit 0
    output arp_gov_sts_t                  sts_o,
    output logic         [GOV_BUSY_W-1:0] busy_cnt_o,      // count of the window in progress
    output logic         [ GOV_DEC_W-1:0] up_decs_o,
    output logic         [ GOV_DEC_W-1:0] down_decs_o,
    output logic                          evt_req_o,       // one cycle: a request was made
    // Request path: DVFS_REQ pulses in, the DVFS controller's request input out
    input  logic                          sw_req_valid_i,
    input  logic         [     OPP_W-1:0] sw_req_opp_i,
    output logic                          req_valid_o,
    output logic         [     OPP_W-1:0] req_opp_o,
    // DVFS controller status: requested index, FAULT
    input  logic         [     OPP_W-1:0] cur_opp_i,
    input  logic                          fault_i,
    // Busy inputs of the domain's cores (asynchronous levels)
    input  logic         [  NUM_BUSY-1:0] busy_i
);

  `include "arp_assert.svh"

  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_chk_num_opp
    $error("arp_dvfs_gov: NUM_OPP out of range");
  end
  if (NUM_BUSY != 1 && NUM_BUSY != 2 && NUM_BUSY != 4 && NUM_BUSY != MAX_BUSY) begin : g_chk_busy
    $error("arp_dvfs_gov: NUM_BUSY must be 1, 2, 4 or 8 (utilization is a shift)");
  end

  localparam int unsigned BUSY_LOG2 = $clog2(NUM_BUSY);  // the count's extra bits per cycle
  localparam int unsigned WIN_W = GOV_WIN_MIN + (2 ** GOV_WEXP_W) - 1;  // longest window, log2
  localparam int unsigned POP_W = $clog2(MAX_BUSY + 1);  // busy inputs high in one cycle
  localparam int unsigned SH_W = 5;  // shift of the utilization: wexp + BUSY_LOG2 (0 to 18)
  localparam int unsigned PT_W = OPP_W + 1;  // a point plus one, before bounding
  localparam logic [OPP_W-1:0] TOP_PT = OPP_W'(NUM_OPP - 1);

  // ----------------------------------------------------------------------------------------------
  // Busy count over the window
  // ----------------------------------------------------------------------------------------------
  logic [NUM_BUSY-1:0] busy_s;  // synchronized busy levels

  arp_sync2 #(
      .WIDTH    (NUM_BUSY),
      .RESET_VAL('0)
  ) u_busy_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (busy_i),
      .q_o   (busy_s)
  );

  logic [     POP_W-1:0] pop;  // busy inputs high in this cycle
  logic [     WIN_W-1:0] wmask;  // 2^w - 1
  logic [     WIN_W-1:0] wcnt_q;  // cycle of the window, from 0
  logic                  win_last;  // last cycle of the window
  logic                  clr;  // restart the windowing
  logic [GOV_BUSY_W-1:0] acc_q;  // busy count of the window in progress
  logic [GOV_BUSY_W-1:0] acc_d;
  logic [GOV_BUSY_W-1:0] last_q;  // busy count of the last window
  logic                  wend_q;  // the last window ended at the previous edge

  always_comb begin
    pop = '0;
    for (int unsigned b = 0; b < NUM_BUSY; b++) pop = pop + POP_W'(busy_s[b]);
  end

  assign wmask    = ~(WIN_W'('1) << (GOV_WIN_MIN + 32'(cfg_i.wexp)));
  assign win_last = cfg_i.en && (wcnt_q == wmask);
  assign clr      = restart_i || !cfg_i.en;
  assign acc_d    = acc_q + GOV_BUSY_W'(pop);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      wcnt_q <= '0;
      acc_q  <= '0;
    end else if (clr || win_last) begin
      wcnt_q <= '0;
      acc_q  <= '0;
    end else begin
      wcnt_q <= wcnt_q + 1'b1;
      acc_q  <= acc_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      last_q <= '0;
    end else if (win_last && !clr) begin
      last_q <= acc_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      wend_q <= 1'b0;
    end else begin
      wend_q <= win_last && !clr;
    end
  end

  assign busy_cnt_o = acc_q;

  // ----------------------------------------------------------------------------------------------
  // Decision, in the cycle after the window's end
  // ----------------------------------------------------------------------------------------------
  logic [      SH_W-1:0] sh;
  logic [GOV_UTIL_W-1:0] util;
  logic                  hold;  // the controller is in FAULT
  logic                  active;  // decisions are made at this window's end
  logic                  above;
  logic                  below;
  logic [ GOV_RUN_W-1:0] up_run_q;
  logic [ GOV_RUN_W-1:0] dn_run_q;
  logic [ GOV_RUN_W-1:0] up_run_d;
  logic [ GOV_RUN_W-1:0] dn_run_d;
  logic                  up_dec;
  logic                  dn_dec;
  logic [     OPP_W-1:0] cur;  // requested index of the controller
  logic [     OPP_W-1:0] min_c;  // bounds and up point, each at most NUM_OPP - 1
  logic [     OPP_W-1:0] max_c;
  logic [     OPP_W-1:0] up_c;
  logic [      PT_W-1:0] pt_up;
  logic [      PT_W-1:0] pt_dn;
  logic [      PT_W-1:0] pt_raw;
  logic [      PT_W-1:0] pt_lo;  // raised to the minimum
  logic [     OPP_W-1:0] pt;  // bounded point
  logic                  req;  // a request of pt

  function automatic logic [OPP_W-1:0] f_top(logic [OPP_W-1:0] p);
    return (PT_W'(p) > PT_W'(TOP_PT)) ? TOP_PT : p;
  endfunction

  function automatic logic [GOV_RUN_W-1:0] f_need(logic [GOV_RUN_W-1:0] n);
    return (n == '0) ? GOV_RUN_W'(1) : n;
  endfunction

  assign sh     = SH_W'(cfg_i.wexp) + SH_W'(BUSY_LOG2);
  assign util   = GOV_UTIL_W'(last_q >> sh);
  assign hold   = fault_i;
  assign active = wend_q && !clr && cfg_i.sel && !hold;
  assign above  = (util > cfg_i.up_thr);
  assign below  = (util < cfg_i.down_thr);
  assign up_dec = active && above && ((up_run_q + 1'b1) >= f_need(cfg_i.up_n));
  assign dn_dec = active && !above && below && ((dn_run_q + 1'b1) >= f_need(cfg_i.down_n));

  always_comb begin : p_runs
    up_run_d = up_run_q;
    dn_run_d = dn_run_q;
    if (clr || !cfg_i.sel) begin
      up_run_d = '0;
      dn_run_d = '0;
    end else if (wend_q) begin
      up_run_d = '0;
      dn_run_d = '0;
      if (active && above) begin
        up_run_d = up_dec ? '0 : (up_run_q + 1'b1);
      end else if (active && below) begin
        dn_run_d = dn_dec ? '0 : (dn_run_q + 1'b1);
      end
    end
  end

  assign cur    = cur_opp_i;
  assign min_c  = f_top(cfg_i.min_pt);
  assign max_c  = f_top(cfg_i.max_pt);
  assign up_c   = f_top(cfg_i.up_pt);
  assign pt_up  = (cfg_i.jump && (up_c > cur)) ? PT_W'(up_c) : (PT_W'(cur) + 1'b1);
  assign pt_dn  = (cur == '0) ? '0 : PT_W'(cur - 1'b1);
  assign pt_raw = up_dec ? pt_up : pt_dn;
  assign pt_lo  = (pt_raw < PT_W'(min_c)) ? PT_W'(min_c) : pt_raw;
  assign pt     = (pt_lo > PT_W'(max_c)) ? max_c : pt_lo[OPP_W-1:0];
  assign req    = (up_dec || dn_dec) && (pt != cur);

  // ----------------------------------------------------------------------------------------------
  // Registers of the decision: request, status, counts
  // ----------------------------------------------------------------------------------------------
  logic                  greq_q;  // request pulse to the controller
  logic [     OPP_W-1:0] gopp_q;
  logic [GOV_UTIL_W-1:0] util_q;
  logic                  valid_q;
  logic                  hold_q;
  logic [     OPP_W-1:0] last_pt_q;
  logic [ GOV_DEC_W-1:0] up_decs_q;
  logic [ GOV_DEC_W-1:0] dn_decs_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      up_run_q <= '0;
      dn_run_q <= '0;
      greq_q   <= 1'b0;
      valid_q  <= 1'b0;
      hold_q   <= 1'b0;
    end else begin
      up_run_q <= up_run_d;
      dn_run_q <= dn_run_d;
      greq_q   <= req;
      if (clr) begin
        valid_q <= 1'b0;
        hold_q  <= 1'b0;
      end else if (wend_q) begin
        valid_q <= 1'b1;
        hold_q  <= hold;
      end
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      util_q <= '0;
    end else if (wend_q && !clr) begin
      util_q <= util;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      gopp_q    <= '0;
      last_pt_q <= '0;
    end else if (req) begin
      gopp_q    <= pt;
      last_pt_q <= pt;
    end
  end

  // Decision counts saturate; a clear in the cycle of a decision wins.
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      up_decs_q <= '0;
      dn_decs_q <= '0;
    end else if (dec_clr_i) begin
      up_decs_q <= '0;
      dn_decs_q <= '0;
    end else begin
      if (up_dec && (up_decs_q != '1)) up_decs_q <= up_decs_q + 1'b1;
      if (dn_dec && (dn_decs_q != '1)) dn_decs_q <= dn_decs_q + 1'b1;
    end
  end

  // The selection is a mux on the request path: with the governor deselected DVFS_REQ reaches
  // the controller as before, in the same cycle.
  assign req_valid_o = cfg_i.sel ? greq_q : sw_req_valid_i;
  assign req_opp_o   = cfg_i.sel ? gopp_q : sw_req_opp_i;
  assign evt_req_o   = greq_q;
  assign up_decs_o   = up_decs_q;
  assign down_decs_o = dn_decs_q;

  always_comb begin
    sts_o          = '0;
    sts_o.util     = util_q;
    sts_o.valid    = valid_q;
    sts_o.hold     = hold_q;
    sts_o.last_pt  = last_pt_q;
    sts_o.up_run   = up_run_q;
    sts_o.down_run = dn_run_q;
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions and cover points
  // ----------------------------------------------------------------------------------------------
  // The utilization of a window never exceeds every input busy in every cycle.
  `ARP_ASSERT_EXPR(a_util_max, !wend_q || (util <= GOV_UTIL_W'(256)), aon_clk_i, aon_rst_ni)
  // A request is a one-cycle pulse, in the cycle after a decision, to a point inside the table,
  // the bounds and different from the requested index it was decided from.
  `ARP_ASSERT(a_req_pulse, greq_q |=> !greq_q, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_req_dec, greq_q |-> $past(up_dec || dn_dec), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(
      a_req_range,
      !req || ((32'(pt) < NUM_OPP) && (pt <= max_c) && ((pt >= min_c) || (min_c > max_c))),
      aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_one_dec, !(up_dec && dn_dec), aon_clk_i, aon_rst_ni)
  // No decision while the controller is in FAULT or the governor is deselected.
  `ARP_ASSERT_EXPR(a_hold, !(up_dec || dn_dec) || (!hold && cfg_i.sel), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_sw_path,
                   cfg_i.sel || ((req_valid_o == sw_req_valid_i) && (req_opp_o == sw_req_opp_i)),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_out_range, !req_valid_o || (32'(req_opp_o) < NUM_OPP), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {req_valid_o, req_opp_o, evt_req_o, sts_o}, aon_clk_i, aon_rst_ni)

  `ARP_COVER(c_up_step, req && up_dec && !cfg_i.jump, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_up_jump, req && up_dec && cfg_i.jump && (up_c > cur), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_down, req && dn_dec, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_at_max, up_dec && !req, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_at_min, dn_dec && !req, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_up_run, wend_q && active && above && !up_dec, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_down_run, wend_q && active && !above && below && !dn_dec, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_hold, wend_q && cfg_i.sel && hold, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_sw_dropped, cfg_i.sel && sw_req_valid_i, aon_clk_i, aon_rst_ni)

endmodule
