// Transition trace buffer: a ring of 64-bit records in RAM, read by secure software.
// Function : arp_trace_src forms each source's record (the end of a power domain transition or
//            fault clear, a DVFS point, a PLL lock, loss or relock, a thermal level change, an
//            emergency step, a system move, a sleep entry, a wake, a security violation, a clock
//            monitor fault, a droop throttle); arp_trace_arb captures it into the source's
//            pending flag (a record for a flag still set is counted lost) and grants one source a
//            cycle round robin into arp_trace_buf's FIFO, which the RAM takes one record a cycle
//            (wrap or stop when full, trigger, clear walk after reset); arp_trace_regs serves
//            range 13. Disabled at reset. The trace never holds up a unit.
// Latency  : an event in cycle t is pending from t + 1 and written in t + 2 at the earliest (one
//            cycle more per grant ahead of it and per software fetch in its write cycle).
// Handshake: none towards the units (event pulses and levels in); sub_req_i / sub_rsp_o as
//            every unit range (one-cycle strobes, registered read data, evt[0] the stop pulse).
module arp_trace
  import arp_pkg::*;
  import arp_trace_pkg::*;
#(
    parameter int unsigned NUM_PD     = 3,
    parameter int unsigned NUM_DVFS   = 1,
    parameter int unsigned NUM_PLL    = 2,
    parameter int unsigned NUM_SENSOR = 2,
    parameter int unsigned DEPTH      = 128  // records (TRACE_DEPTH)
) (
    // Always-on clock and reset
    input  logic                                         aon_clk_i,
    input  logic                                         aon_rst_ni,
    // Register block: accesses of range 13, read data and the stop event
    input  arp_sub_req_t                                 sub_req_i,
    output arp_sub_rsp_t                                 sub_rsp_o,
    // Wake-up timer: timestamp bits 31:0
    input  logic          [   TR_TS_W-1:0]               ts_lo_i,
    // Policy units: status and event pulses
    input  arp_pd_sts_t   [    NUM_PD-1:0]               pd_sts_i,
    input  arp_pd_evt_t   [    NUM_PD-1:0]               pd_evt_i,
    // DVFS controllers: status and event pulses
    input  arp_dvfs_sts_t [  NUM_DVFS-1:0]               dvfs_sts_i,
    input  arp_dvfs_evt_t [  NUM_DVFS-1:0]               dvfs_evt_i,
    // PLL manager: status and event pulses per PLL
    input  arp_pll_sts_t  [   NUM_PLL-1:0]               pll_sts_i,
    input  arp_pll_evt_t  [   NUM_PLL-1:0]               pll_evt_i,
    // Thermal manager: sensors and the emergency sequence
    input  arp_ts_sts_t   [NUM_SENSOR-1:0]               ts_sts_i,
    input  arp_ts_evt_t   [NUM_SENSOR-1:0]               ts_evt_i,
    input  arp_emg_sts_t                                 emg_sts_i,
    input  arp_emg_evt_t                                 emg_evt_i,
    // System power-state controller: status and event pulses
    input  arp_sys_sts_t                                 sys_sts_i,
    input  arp_sys_evt_t                                 sys_evt_i,
    // Register block: a security violation executes (pulse), its address and direction
    input  logic                                         viol_i,
    input  logic          [APB_ADDR_W-1:0]               viol_addr_i,
    input  logic                                         viol_write_i,
    // Clock monitors (PLL monitors, then the reference clock's) and droop throttles, one pulse
    // and payload each (tied off until those units are in the block)
    input  logic          [     NUM_PLL:0]               clkmon_evt_i,
    input  logic          [     NUM_PLL:0][TR_PAY_W-1:0] clkmon_info_i,
    input  logic          [  NUM_DVFS-1:0]               droop_evt_i,
    input  logic          [  NUM_DVFS-1:0][TR_PAY_W-1:0] droop_info_i
);

  `include "arp_assert.svh"

  localparam int unsigned N_SRC = tr_num_src(NUM_PD, NUM_DVFS, NUM_PLL, NUM_SENSOR);
  localparam int unsigned AW = $clog2(DEPTH);

  if (DEPTH < 128 || DEPTH > 1024 || (DEPTH & (DEPTH - 1)) != 0) begin : g_chk_depth
    $error("arp_trace: DEPTH must be a power of two from 128 to 1024");
  end

  // ----------------------------------------------------------------------------------------------
  // Sources
  // ----------------------------------------------------------------------------------------------
  logic        [N_SRC-1:0] prod;
  arp_tr_rec_t [N_SRC-1:0] rec;

  arp_trace_src #(
      .NUM_PD    (NUM_PD),
      .NUM_DVFS  (NUM_DVFS),
      .NUM_PLL   (NUM_PLL),
      .NUM_SENSOR(NUM_SENSOR),
      .N_SRC     (N_SRC)
  ) u_src (
      .aon_clk_i    (aon_clk_i),
      .aon_rst_ni   (aon_rst_ni),
      .ts_lo_i      (ts_lo_i),
      .pd_sts_i     (pd_sts_i),
      .pd_evt_i     (pd_evt_i),
      .dvfs_sts_i   (dvfs_sts_i),
      .dvfs_evt_i   (dvfs_evt_i),
      .pll_sts_i    (pll_sts_i),
      .pll_evt_i    (pll_evt_i),
      .ts_sts_i     (ts_sts_i),
      .ts_evt_i     (ts_evt_i),
      .emg_sts_i    (emg_sts_i),
      .emg_evt_i    (emg_evt_i),
      .sys_sts_i    (sys_sts_i),
      .sys_evt_i    (sys_evt_i),
      .viol_i       (viol_i),
      .viol_addr_i  (viol_addr_i),
      .viol_write_i (viol_write_i),
      .clkmon_evt_i (clkmon_evt_i),
      .clkmon_info_i(clkmon_info_i),
      .droop_evt_i  (droop_evt_i),
      .droop_info_i (droop_info_i),
      .prod_o       (prod),
      .rec_o        (rec)
  );

  // ----------------------------------------------------------------------------------------------
  // Capture, pending flags, arbiter, lost count
  // ----------------------------------------------------------------------------------------------
  arp_tr_cfg_t                 cfg;
  logic                        restart;
  logic                        lost_clr;
  logic                        fetch;
  logic        [       AW-1:0] fetch_addr;
  logic                        flush;
  logic                        stopped;
  logic                        stop_evt;
  logic                        room;
  logic                        push;
  arp_tr_rec_t                 push_rec;
  logic        [TR_LOST_W-1:0] lost;
  logic                        init_done;
  logic                        cap_en;

  assign cap_en = cfg.en && init_done && !stopped;

  arp_trace_arb #(
      .NUM_PD(NUM_PD),
      .N_SRC (N_SRC)
  ) u_arb (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .prod_i    (prod),
      .rec_i     (rec),
      .cap_en_i  (cap_en),
      .type_en_i (cfg.type_en),
      .pd_mask_i (cfg.pd_mask[NUM_PD-1:0]),
      .flush_i   (flush),
      .ptr_rst_i (restart),
      .lost_clr_i(lost_clr),
      .room_i    (room),
      .push_o    (push),
      .push_rec_o(push_rec),
      .lost_o    (lost)
  );

  // ----------------------------------------------------------------------------------------------
  // FIFO, RAM, walk, pointers, stop and trigger
  // ----------------------------------------------------------------------------------------------
  logic                        wrap;
  logic                        stop_full;
  logic                        stop_trig;
  arp_tr_trig_e                trig_st;
  logic         [      AW-1:0] wptr;
  logic                        trig_valid;
  logic         [      AW-1:0] trig_pos;
  logic         [TR_REC_W-1:0] rdata;

  arp_trace_buf #(
      .DEPTH(DEPTH),
      .AW   (AW)
  ) u_buf (
      .aon_clk_i   (aon_clk_i),
      .aon_rst_ni  (aon_rst_ni),
      .push_i      (push),
      .push_rec_i  (push_rec),
      .room_o      (room),
      .cfg_i       (cfg),
      .restart_i   (restart),
      .fetch_i     (fetch),
      .fetch_addr_i(fetch_addr),
      .rdata_o     (rdata),
      .flush_o     (flush),
      .stopped_o   (stopped),
      .stop_evt_o  (stop_evt),
      .init_done_o (init_done),
      .wrap_o      (wrap),
      .stop_full_o (stop_full),
      .stop_trig_o (stop_trig),
      .trig_st_o   (trig_st),
      .wptr_o      (wptr),
      .trig_valid_o(trig_valid),
      .trig_pos_o  (trig_pos)
  );

  // ----------------------------------------------------------------------------------------------
  // Register file
  // ----------------------------------------------------------------------------------------------
  arp_tr_sts_t sts;

  always_comb begin : p_sts
    sts            = '0;
    sts.init_done  = init_done;
    sts.wrap       = wrap;
    sts.stop_full  = stop_full;
    sts.stop_trig  = stop_trig;
    sts.trig_st    = trig_st;
    sts.wptr       = TR_PTR_W'(wptr);
    sts.trig_valid = trig_valid;
    sts.trig_pos   = TR_PTR_W'(trig_pos);
    sts.lost       = lost;
  end

  arp_trace_regs #(
      .NUM_PD(NUM_PD),
      .DEPTH (DEPTH),
      .AW    (AW),
      .N_SRC (N_SRC)
  ) u_regs (
      .aon_clk_i   (aon_clk_i),
      .aon_rst_ni  (aon_rst_ni),
      .sub_req_i   (sub_req_i),
      .sub_rsp_o   (sub_rsp_o),
      .cfg_o       (cfg),
      .restart_o   (restart),
      .lost_clr_o  (lost_clr),
      .fetch_o     (fetch),
      .fetch_addr_o(fetch_addr),
      .sts_i       (sts),
      .rdata_i     (rdata),
      .stop_evt_i  (stop_evt)
  );

  // Mask bits past the configured domains
  logic unused_cfg;
  assign unused_cfg = ^cfg.pd_mask;

  `ARP_ASSERT_KNOWN(a_known_rsp, sub_rsp_o.evt, aon_clk_i, aon_rst_ni)

endmodule
