// Clock frequency monitor of one clock (a PLL output or the reference clock).
// Function : counts rising edges of mon_clk_i between two sample requests, one at the start of
//            each window of cfg_i.win aon_clk cycles (at least CM_WIN_MIN); the request (a tag)
//            crosses into the monitored clock and its answer (the tag and the count) back, each
//            through arp_hs_cdc. Each window is decided at the next window's start: a judged
//            window without its answer (a stopped clock) is a no-edge fault at once; a count out
//            of [low, high] for cfg_i.run consecutive judged windows is a range fault. A window
//            is judged only if judged_i was high through it and the window before. HAS_FB: a
//            fault with cfg_i.fb_en also pulses mon_fault_o (a lock loss for the PLL manager).
// Latency  : window k is decided in the first cycle of window k + 1; sts_o loads at its end;
//            evt_o and mon_fault_o pulse in the next cycle. The capture edge is the fourth or
//            fifth monitored edge after the request leaves aon_clk.
// Handshake: both crossings four-phase (arp_hs_cdc); every answer is taken at once, and one whose
//            tag is not the current window's is discarded, so a stopped clock never holds the
//            aon side: the window timer runs on aon_clk alone.
// Reset    : aon_rst_ni; the monitored domain's flops by aon_rst_ni through arp_rst_sync in
//            mon_clk_i (held in reset while that clock is stopped). They run on mon_clk_i gated
//            by EN (synchronized there): a disabled monitor's counter does not toggle.
module arp_clk_mon
  import arp_pkg::*;
#(
    parameter bit HAS_FB = 1'b1  // a PLL's monitor: fallback enable and mon_fault_o used
) (
    // Always-on clock and reset
    input  logic        aon_clk_i,
    input  logic        aon_rst_ni,     // also the monitored domain's reset request
    // Monitored clock and the DFT reset bypass
    input  logic        mon_clk_i,
    input  logic        dft_test_en_i,
    // Register file: configuration, status of the last decision, fault pulses
    input  arp_cm_cfg_t cfg_i,
    output arp_cm_sts_t sts_o,
    output arp_cm_evt_t evt_o,
    // PLL manager: judged level (tied high for the reference clock), fault as a lock loss
    input  logic        judged_i,
    output logic        mon_fault_o
);

  `include "arp_assert.svh"

  if (CM_CNT_W < 2 || CM_TAG_W < 2 || CM_WIN_MIN < 2) begin : g_chk_widths
    $error("arp_clk_mon: count or tag too narrow, or window minimum below 2");
  end

  localparam int unsigned ANS_W = CM_TAG_W + CM_CNT_W;
  // The count stops at its most significant bit: at most 2^(CM_CNT_W - 1)
  localparam logic [CM_CNT_W-1:0] CNT_SAT = CM_CNT_W'(1) << (CM_CNT_W - 1);
  localparam logic [CM_WIN_W-1:0] WIN_MIN = CM_WIN_W'(CM_WIN_MIN);

  // ----------------------------------------------------------------------------------------------
  // Window timer (aon_clk)
  // ----------------------------------------------------------------------------------------------
  logic [CM_WIN_W-1:0] win_eff;  // window length in effect
  logic [CM_WIN_W-1:0] win_cnt_q;  // cycles of the window before this one
  logic [CM_WIN_W-1:0] win_cnt_d;
  logic                started_q;  // a window started before this cycle and EN has stayed high
  logic                win_start;  // first cycle of a window
  logic                win_last;  // last cycle of a window
  logic                dec;  // the window before this one is decided in this cycle

  always_comb begin : p_win
    win_eff   = (cfg_i.win < WIN_MIN) ? WIN_MIN : cfg_i.win;
    win_start = cfg_i.en && (win_cnt_q == '0);
    win_last  = cfg_i.en && (win_cnt_q >= (win_eff - 1'b1));
    dec       = win_start && started_q;
    win_cnt_d = (!cfg_i.en || win_last) ? '0 : win_cnt_q + 1'b1;
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      win_cnt_q <= '0;
      started_q <= 1'b0;
    end else begin
      win_cnt_q <= win_cnt_d;
      started_q <= cfg_i.en;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Crossings: sample request (aon -> monitored clock), answer (monitored clock -> aon)
  // ----------------------------------------------------------------------------------------------
  logic                req_ready;  // the request crossing takes a request in this cycle
  logic                req_send;  // the window's sample request is sent
  logic [CM_TAG_W-1:0] tag_q;  // tag of the last request sent
  logic [CM_TAG_W-1:0] tag_next;
  logic                ans_valid;  // an answer arrives in this cycle
  logic [CM_TAG_W-1:0] ans_tag;
  logic [CM_CNT_W-1:0] ans_cnt;
  // Monitored domain
  logic                mon_rst_n;
  logic                mon_rst_rel;  // release acknowledge: nothing waits for it
  logic                mon_en;  // EN synchronized into the monitored clock
  logic                mon_gclk;  // the monitored clock, gated while the monitor is disabled
  logic                smp_valid;  // a sample request presented in the monitored domain
  logic [CM_TAG_W-1:0] smp_tag;
  logic                ans_ready;  // the answer crossing takes an answer (capture edge)
  logic [CM_CNT_W-1:0] mcnt_q;  // edges since the last capture, counting from 1

  assign tag_next = tag_q + 1'b1;
  assign req_send = win_start && req_ready;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      tag_q <= '0;
    end else if (req_send) begin
      tag_q <= tag_next;
    end
  end

  arp_rst_sync u_mon_rst_sync (
      .clk_i     (mon_clk_i),
      .arst_ni   (aon_rst_ni),
      .test_en_i (dft_test_en_i),
      .rst_no    (mon_rst_n),
      .ack_clk_i (aon_clk_i),
      .ack_rst_ni(aon_rst_ni),
      .rel_ack_o (mon_rst_rel)
  );

  // The monitored domain's logic runs only while the monitor is enabled. A handshake in flight at a
  // disable is frozen with its domain and completes after the next enable; its answer's tag is then
  // an earlier window's, so it is discarded.
  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_en_sync (
      .clk_i (mon_clk_i),
      .rst_ni(mon_rst_n),
      .d_i   (cfg_i.en),
      .q_o   (mon_en)
  );

  arp_clk_gate u_mon_gate (
      .clk_i    (mon_clk_i),
      .en_i     (mon_en),
      .test_en_i(dft_test_en_i),
      .clk_o    (mon_gclk)
  );

  arp_hs_cdc #(
      .WIDTH(CM_TAG_W)
  ) u_req_cdc (
      .src_clk_i  (aon_clk_i),
      .src_rst_ni (aon_rst_ni),
      .src_valid_i(win_start),
      .src_ready_o(req_ready),
      .src_data_i (tag_next),
      .dst_clk_i  (mon_gclk),
      .dst_rst_ni (mon_rst_n),
      .dst_valid_o(smp_valid),
      .dst_ready_i(ans_ready),
      .dst_data_o (smp_tag)
  );

  // Capture edge: the request presented and the answer crossing free. The counter's value (edges
  // after the previous capture edge, up to and including this one) goes with the request's tag.
  arp_hs_cdc #(
      .WIDTH(ANS_W)
  ) u_ans_cdc (
      .src_clk_i  (mon_gclk),
      .src_rst_ni (mon_rst_n),
      .src_valid_i(smp_valid),
      .src_ready_o(ans_ready),
      .src_data_i ({smp_tag, mcnt_q}),
      .dst_clk_i  (aon_clk_i),
      .dst_rst_ni (aon_rst_ni),
      .dst_valid_o(ans_valid),
      .dst_ready_i(1'b1),
      .dst_data_o ({ans_tag, ans_cnt})
  );

  // ----------------------------------------------------------------------------------------------
  // Edge counter (monitored clock): restarts at 1 on the capture edge, stops at CNT_SAT. The
  // next value is an increment, a hold on the top bit and a load, from flops only (625 MHz).
  // ----------------------------------------------------------------------------------------------
  logic capture;

  assign capture = smp_valid && ans_ready;

  always_ff @(posedge mon_gclk or negedge mon_rst_n) begin
    if (!mon_rst_n) begin
      mcnt_q <= '0;
    end else if (capture) begin
      mcnt_q <= CM_CNT_W'(1);
    end else if (!mcnt_q[CM_CNT_W-1]) begin
      mcnt_q <= mcnt_q + 1'b1;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Window state (aon_clk): request sent, answer, judged level, the previous window's
  // ----------------------------------------------------------------------------------------------
  logic                sent_q;  // this window's request was sent
  logic                ans_q;  // this window's answer has arrived
  logic [CM_CNT_W-1:0] cnt_q;  // its count
  logic                jdg_cur_q;  // judged_i high in every cycle of this window so far
  logic                jdg_prev_q;  // and in every cycle of the previous window
  logic                ans_prev_q;  // the previous window had its answer
  logic                ans_now;  // this window's answer arrives in this cycle

  // An answer counts for the window in progress only after its first cycle (a request sent in
  // that cycle cannot be answered in it) and only with the tag of the request the window sent
  assign ans_now = ans_valid && !win_start && sent_q && (ans_tag == tag_q);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      sent_q     <= 1'b0;
      ans_q      <= 1'b0;
      jdg_cur_q  <= 1'b0;
      jdg_prev_q <= 1'b0;
      ans_prev_q <= 1'b0;
    end else if (!cfg_i.en) begin
      sent_q     <= 1'b0;
      ans_q      <= 1'b0;
      jdg_cur_q  <= 1'b0;
      jdg_prev_q <= 1'b0;
      ans_prev_q <= 1'b0;
    end else if (win_start) begin
      // Window 0 after an enable is never taken as judged: the monitored domain's clock is
      // ungated only once EN has crossed there, so window 0's capture comes late and window 1's
      // count is short (window 1 is then not judged either, as the window after an unjudged one)
      sent_q     <= req_ready;
      ans_q      <= 1'b0;
      jdg_cur_q  <= judged_i && started_q;
      jdg_prev_q <= started_q && jdg_cur_q;
      ans_prev_q <= started_q && ans_q;
    end else begin
      ans_q     <= ans_q || ans_now;
      jdg_cur_q <= jdg_cur_q && judged_i;
    end
  end

  // Count of the window's answer (datapath)
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      cnt_q <= '0;
    end else if (ans_now) begin
      cnt_q <= ans_cnt;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Decision of the window that ended in the previous cycle
  // ----------------------------------------------------------------------------------------------
  logic        [CM_RUN_W-1:0] run_q;  // consecutive judged windows out of range
  logic        [CM_RUN_W-1:0] run_d;
  logic        [  CM_RUN_W:0] run_inc;
  logic        [  CM_RUN_W:0] run_eff;
  logic                       judge2;  // judged through the window and the one before
  logic                       oor;  // the count is out of range
  logic                       f_range;
  logic                       f_noedge;
  arp_cm_sts_t                sts_q;
  arp_cm_sts_t                sts_d;

  always_comb begin : p_decide
    judge2   = jdg_prev_q && jdg_cur_q;
    oor      = (cnt_q < cfg_i.low) || (cnt_q > cfg_i.high);
    run_inc  = {1'b0, run_q} + 1'b1;
    run_eff  = (cfg_i.run == '0) ? (CM_RUN_W + 1)'(1) : {1'b0, cfg_i.run};
    f_range  = 1'b0;
    f_noedge = 1'b0;
    run_d    = '0;
    sts_d    = sts_q;
    if (dec) begin
      sts_d.count  = ans_q ? cnt_q : '0;
      sts_d.no_ans = !ans_q;
      sts_d.oor    = 1'b0;
      sts_d.judged = 1'b0;
      if (judge2 && !ans_q) begin
        // No answer in a judged window: the monitored clock is stopped (or far too slow)
        f_noedge = 1'b1;
      end else if (judge2 && ans_prev_q) begin
        sts_d.judged = 1'b1;
        sts_d.oor    = oor;
        if (oor && (run_inc >= run_eff)) begin
          f_range = 1'b1;
        end else if (oor) begin
          run_d = run_inc[CM_RUN_W-1:0];
        end
      end
    end else if (cfg_i.en) begin
      run_d = run_q;
    end
    sts_d.run   = run_d;
    sts_d.judge = 1'b0;  // the judged input is shown as it is, not stored
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      run_q <= '0;
      sts_q <= '0;
    end else begin
      run_q <= run_d;
      if (dec) sts_q <= sts_d;
    end
  end

  // Fault pulses (flops): to the register file and, while enabled, to the PLL manager
  arp_cm_evt_t evt_q;
  logic        mon_fault_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      evt_q       <= '0;
      mon_fault_q <= 1'b0;
    end else begin
      evt_q.range   <= f_range;
      evt_q.no_edge <= f_noedge;
      mon_fault_q   <= HAS_FB && cfg_i.fb_en && (f_range || f_noedge);
    end
  end

  always_comb begin : p_sts_out
    sts_o       = sts_q;
    sts_o.judge = judged_i;
  end

  assign evt_o       = evt_q;
  assign mon_fault_o = mon_fault_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // The window counter is zero while disabled and after a window's last cycle
  `ARP_ASSERT(a_win_idle, !cfg_i.en |=> (win_cnt_q == '0), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_win_wrap, win_last |=> (win_cnt_q == '0), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_start_not_last, !(win_start && win_last), aon_clk_i, aon_rst_ni)
  // A fault only from a decision of a window judged with the one before; one kind at a time
  `ARP_ASSERT_EXPR(a_fault_judged, !(f_range || f_noedge) || (dec && judge2), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_fault_one, !(evt_q.range && evt_q.no_edge), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_mon_fault, mon_fault_o |-> (evt_q.range || evt_q.no_edge) && $past(cfg_i.fb_en),
              aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_mon_fault_fb, !mon_fault_o || HAS_FB, aon_clk_i, aon_rst_ni)
  // The window's answer is taken at most once; a window with an answer had its request sent
  `ARP_ASSERT_EXPR(a_ans_once, !(ans_now && ans_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_ans_sent, !ans_q || sent_q, aon_clk_i, aon_rst_ni)
  // Monitored domain: the counter stops at its top bit; a capture takes a known count
  `ARP_ASSERT_EXPR(a_mcnt_sat, mcnt_q <= CNT_SAT, mon_gclk, mon_rst_n)
  `ARP_ASSERT(a_capture_known, capture |-> !$isunknown({smp_tag, mcnt_q}), mon_gclk, mon_rst_n)
`ifdef ARP_CHECKERS
  // Requests sent and answers arrived: at most three answers are owed (one in the answer
  // crossing, one in the request crossing's destination register, one in its source), so a
  // 2-bit tag never takes a late answer for the current window's
  logic [2:0] chk_owed_q;
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      chk_owed_q <= '0;
    end else begin
      chk_owed_q <= chk_owed_q + 3'(req_send) - 3'(ans_valid);
    end
  end
  `ARP_ASSERT_EXPR(a_owed_max, chk_owed_q <= 3'd3, aon_clk_i, aon_rst_ni)
`endif
  `ARP_ASSERT_KNOWN(a_known_out, {sts_o, evt_o, mon_fault_o}, aon_clk_i, aon_rst_ni)

  // Monitors without a fallback do not use fb_en; the reset release acknowledge is not needed
  // (the aon side never waits for the monitored domain)
  logic unused_bits;
  assign unused_bits = ^{mon_rst_rel, cfg_i.fb_en};

endmodule
