// PLL manager: one state machine (arp_pll_fsm) per PLL.
// Function : brings each PLL up (enable after a minimum off time, lock wait with timeout and
//            retries), monitors its lock (loss filter, saturating loss count), and moves every
//            clock on the PLL to the reference clock (fallback hook of the clock controller)
//            before any enable change of a PLL in use. Serves software requests (PLL_CTRL) and
//            DVFS relock requests, one at a time. A clock monitor fault (mon_fault_i) in LOCKED
//            is a lock loss; judged_o tells each PLL's clock monitor when to judge.
// Latency  : pll_lock_i enters through arp_sync2 (2 to 3 aon_clk edges); see arp_pll_fsm.
// Handshake: per PLL, cfg_req_i / cfg_rsp_o and fb_req_o / fb_ack_i four-phase; sw_req_i.valid,
//            loss_clr_i and mon_fault_i one-cycle pulses; evt_o one-cycle pulses.
module arp_pll_mgr
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PLL = 2
) (
    // Always-on clock and reset
    input  logic                                          aon_clk_i,
    input  logic                                          aon_rst_ni,   // also for assertions
    // Register file: timing, software requests, loss count clears, status, events
    input  arp_pll_timing_t                               timing_i,
    input  arp_pll_sw_req_t  [NUM_PLL-1:0]                sw_req_i,
    input  logic             [NUM_PLL-1:0]                loss_clr_i,
    output arp_pll_sts_t     [NUM_PLL-1:0]                sts_o,
    output arp_pll_evt_t     [NUM_PLL-1:0]                evt_o,
    // DVFS controllers: relock requests (tied low for a PLL no DVFS domain uses), setting in use
    input  arp_pll_cfg_req_t [NUM_PLL-1:0]                cfg_req_i,
    output arp_pll_cfg_rsp_t [NUM_PLL-1:0]                cfg_rsp_o,
    output logic             [NUM_PLL-1:0][PLL_CFG_W-1:0] cfg_cur_o,
    // Clock controller: fallback hooks
    output logic             [NUM_PLL-1:0]                fb_req_o,
    input  logic             [NUM_PLL-1:0]                fb_ack_i,
    // PLL pins (pll_lock_i asynchronous)
    output logic             [NUM_PLL-1:0]                pll_en_o,
    output logic             [NUM_PLL-1:0][PLL_CFG_W-1:0] pll_cfg_o,
    input  logic             [NUM_PLL-1:0]                pll_lock_i,
    // Clock monitors: fault pulse of PLL p's monitor (a lock loss in LOCKED), judged level of PLL
    // p (high while LOCKED)
    input  logic             [NUM_PLL-1:0]                mon_fault_i,
    output logic             [NUM_PLL-1:0]                judged_o
);

  `include "arp_assert.svh"

  if (NUM_PLL < 1 || NUM_PLL > MAX_PLL) begin : g_chk_num_pll
    $error("arp_pll_mgr: NUM_PLL out of range");
  end

  logic [NUM_PLL-1:0] lock_s;  // synchronized lock

  arp_sync2 #(
      .WIDTH    (NUM_PLL),
      .RESET_VAL('0)
  ) u_lock_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (pll_lock_i),
      .q_o   (lock_s)
  );

  for (genvar p = 0; p < NUM_PLL; p++) begin : g_pll
    arp_pll_fsm u_fsm (
        .aon_clk_i  (aon_clk_i),
        .aon_rst_ni (aon_rst_ni),
        .timing_i   (timing_i),
        .sw_req_i   (sw_req_i[p]),
        .loss_clr_i (loss_clr_i[p]),
        .sts_o      (sts_o[p]),
        .evt_o      (evt_o[p]),
        .cfg_req_i  (cfg_req_i[p]),
        .cfg_rsp_o  (cfg_rsp_o[p]),
        .cfg_cur_o  (cfg_cur_o[p]),
        .fb_req_o   (fb_req_o[p]),
        .fb_ack_i   (fb_ack_i[p]),
        .pll_en_o   (pll_en_o[p]),
        .pll_cfg_o  (pll_cfg_o[p]),
        .lock_i     (lock_s[p]),
        .mon_fault_i(mon_fault_i[p]),
        .judged_o   (judged_o[p])
    );
  end

  `ARP_ASSERT_KNOWN(a_known_pins, {pll_en_o, pll_cfg_o, fb_req_o}, aon_clk_i, aon_rst_ni)

endmodule
