// PLL manager state machine of one PLL.
// Function : OFF, OFF_WAIT, LOCKWAIT, FB_EXIT, LOCKED, FB_ENTER, ERROR (arp_pll_st_e): enable with
//            a minimum off time, lock wait with timeout and retries, lock-loss filter, relock,
//            fallback of the PLL's clocks to the reference clock around every enable change,
//            software and DVFS requests held pending (one of each) and served one at a time.
// Latency  : a request pending in OFF, LOCKED or ERROR is taken at the next edge; the relock
//            acknowledge rises at the edge the PLL reaches LOCKED, ERROR or OFF (or at the edge
//            after the request is taken when no relock is needed); events are flops, one cycle
//            after the transition's decision.
// Handshake: cfg_req_i / cfg_rsp_o and fb_req_o / fb_ack_i four-phase (the acknowledge follows
//            the request's level; a request is held until then). sw_req_i.valid and mon_fault_i
//            are one-cycle pulses. lock_i is already synchronized. pll_cfg changes only while
//            enable is low and was low in the previous cycle.
module arp_pll_fsm
  import arp_pkg::*;
(
    // Always-on clock and reset
    input  logic                             aon_clk_i,
    input  logic                             aon_rst_ni,   // also sampled by assertions
    // Registers: timing, software request, lock-loss count clear, status and events
    input  arp_pll_timing_t                  timing_i,
    input  arp_pll_sw_req_t                  sw_req_i,
    input  logic                             loss_clr_i,   // one cycle: clear the loss count
    output arp_pll_sts_t                     sts_o,
    output arp_pll_evt_t                     evt_o,
    // DVFS controller: relock request (four-phase) and the setting in use
    input  arp_pll_cfg_req_t                 cfg_req_i,
    output arp_pll_cfg_rsp_t                 cfg_rsp_o,
    output logic             [PLL_CFG_W-1:0] cfg_cur_o,
    // Clock controller: fallback of the PLL's clocks to the reference clock (four-phase)
    output logic                             fb_req_o,
    input  logic                             fb_ack_i,
    // PLL pins (lock already synchronized)
    output logic                             pll_en_o,
    output logic             [PLL_CFG_W-1:0] pll_cfg_o,
    input  logic                             lock_i,
    // Clock monitor of the PLL: fault pulse (taken as a lock loss in LOCKED) and the judged
    // level (high exactly while LOCKED)
    input  logic                             mon_fault_i,
    output logic                             judged_o
);

  `include "arp_assert.svh"

  localparam int unsigned LF_W = 4;  // lock-loss filter count
  localparam int unsigned RETRY_W = 4;  // retries made in this attempt
  localparam int unsigned OFF_W = 8;  // minimum off time count
  localparam int unsigned LOSS_W = 8;  // saturating lock-loss count
  localparam logic [LOSS_W-1:0] LOSS_MAX = '1;
  localparam logic [LF_W-1:0] LF_MAX = '1;
  localparam logic [TIMEOUT_W-1:0] LK_MAX = '1;

  arp_pll_st_e                 st_q;
  arp_pll_st_e                 st_d;
  logic                        en_q;  // pll_en_o
  logic                        en_d;
  logic        [PLL_CFG_W-1:0] cfg_q;  // pll_cfg_o, the setting in use
  logic        [PLL_CFG_W-1:0] cfg_d;
  logic                        fb_q;  // fallback request
  logic                        fb_d;
  logic        [PLL_CFG_W-1:0] tgt_cfg_q;  // setting of the relock that FB_ENTER prepares
  logic        [PLL_CFG_W-1:0] tgt_cfg_d;
  logic                        tgt_off_q;  // FB_ENTER ends in OFF (software disable)
  logic                        tgt_off_d;
  logic                        cfg_ld_q;  // OFF_WAIT: the new setting is driven in this cycle
  logic                        cfg_ld_d;

  // ----------------------------------------------------------------------------------------------
  // Pending requests: one software request (a later write replaces it), one DVFS request
  // ----------------------------------------------------------------------------------------------
  logic                        sw_pend_q;
  logic                        sw_en_q;
  logic        [PLL_CFG_W-1:0] sw_cfg_q;
  logic                        srv_dv_q;  // a DVFS relock is being served
  logic                        dv_ack_q;
  logic                        dv_ok_q;
  logic                        dv_pend;  // DVFS request waiting to be taken
  logic                        loss_run;  // lock low for the filter length, FB_EXIT or LOCKED
  logic                        loss_fbx_q;  // a loss run completed in FB_EXIT, not yet taken
  logic                        loss;  // a lock loss taken in LOCKED
  logic                        take_st;  // a state that takes requests
  logic                        take_dv;
  logic                        take_sw;
  logic                        abort_sw;  // software disable during an enable attempt

  assign dv_pend = cfg_req_i.req && !dv_ack_q && !srv_dv_q;
  assign take_st = (st_q == PLL_ST_OFF) || (st_q == PLL_ST_LOCKED) || (st_q == PLL_ST_ERROR);
  assign take_dv = take_st && dv_pend && !loss;
  assign take_sw = take_st && sw_pend_q && !dv_pend && !loss;
  assign abort_sw = ((st_q == PLL_ST_OFF_WAIT) || (st_q == PLL_ST_LOCKWAIT)) && sw_pend_q &&
      !sw_en_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      sw_pend_q <= 1'b0;
    end else if (sw_req_i.valid) begin
      sw_pend_q <= 1'b1;
    end else if (take_sw || abort_sw) begin
      sw_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      sw_en_q  <= 1'b0;
      sw_cfg_q <= '0;
    end else if (sw_req_i.valid) begin
      sw_en_q  <= sw_req_i.enable;
      sw_cfg_q <= sw_req_i.cfg;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Counters: minimum off time (down), lock wait (up, from 1), retries, lock-low run
  // ----------------------------------------------------------------------------------------------
  logic [    OFF_W-1:0] off_cnt_q;
  logic [TIMEOUT_W-1:0] lk_cnt_q;
  logic [  RETRY_W-1:0] retry_q;
  logic [     LF_W-1:0] lf_cnt_q;  // consecutive cycles of lock low before this one
  logic                 start_off;  // (re)load the off-time count
  logic                 start_lock;  // LOCKWAIT entered
  logic                 retry_clr;  // a new attempt starts
  logic                 retry_inc;  // a retry starts
  logic [       LF_W:0] lf_len;  // filter length, 0 counts as 1
  logic                 lk_tmo;  // lock wait timed out in this cycle
  logic                 off_done;  // minimum off time elapsed

  assign lf_len = (timing_i.loss_filter == '0) ? (LF_W + 1)'(1) : {1'b0, timing_i.loss_filter};
  assign loss_run = ((st_q == PLL_ST_LOCKED) || (st_q == PLL_ST_FB_EXIT)) && !lock_i &&
      (({1'b0, lf_cnt_q} + 1'b1) >= lf_len);
  // A fault of the PLL's clock monitor in LOCKED is a lock loss like a filtered lock-low run
  assign loss = (st_q == PLL_ST_LOCKED) && (loss_run || loss_fbx_q || mon_fault_i);
  assign lk_tmo = (timing_i.lock_timeout != '0) && (lk_cnt_q >= timing_i.lock_timeout);
  assign off_done = (off_cnt_q == '0);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      off_cnt_q <= '0;
    end else if (start_off) begin
      off_cnt_q <= (timing_i.min_off == '0) ? '0 : timing_i.min_off - 1'b1;
    end else if ((st_q == PLL_ST_OFF_WAIT) && !cfg_ld_q && !off_done) begin
      off_cnt_q <= off_cnt_q - 1'b1;
    end
  end

  // The same count bounds the wait for the previous lock to fall in OFF_WAIT (from each start of
  // the off time) and the lock wait in LOCKWAIT (from enable high).
  logic lk_wait;  // a state whose wait the lock count bounds

  assign lk_wait = (st_q == PLL_ST_LOCKWAIT) || (st_q == PLL_ST_OFF_WAIT);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      lk_cnt_q <= '0;
    end else if (start_lock || start_off) begin
      lk_cnt_q <= TIMEOUT_W'(1);
    end else if (lk_wait && (lk_cnt_q != LK_MAX)) begin
      lk_cnt_q <= lk_cnt_q + 1'b1;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      retry_q <= '0;
    end else if (retry_clr) begin
      retry_q <= '0;
    end else if (retry_inc) begin
      retry_q <= retry_q + 1'b1;
    end
  end

  // The run of lock-low cycles is counted from FB_EXIT on, so a loss that starts while the
  // clocks move back onto the PLL is found in the first LOCKED cycles.
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      lf_cnt_q <= '0;
    end else if (lock_i || ((st_q != PLL_ST_LOCKED) && (st_q != PLL_ST_FB_EXIT))) begin
      lf_cnt_q <= '0;
    end else if (lf_cnt_q != LF_MAX) begin
      lf_cnt_q <= lf_cnt_q + 1'b1;
    end
  end

  // A run of the filter length that ends while the clocks move back onto the PLL (FB_EXIT, the
  // fallback acknowledge still high) is a loss too: it is held until the first LOCKED cycle,
  // since the fallback request may only rise again once the acknowledge has fallen.
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      loss_fbx_q <= 1'b0;
    end else if (st_q == PLL_ST_FB_EXIT) begin
      loss_fbx_q <= loss_fbx_q || loss_run;
    end else begin
      loss_fbx_q <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // State machine
  // ----------------------------------------------------------------------------------------------
  logic dv_fin;  // the DVFS request is answered in this cycle
  logic dv_fin_ok;
  logic srv_set;  // the DVFS request taken in this cycle needs a relock
  logic ev_locked;
  logic ev_loss;
  logic ev_err;

  always_comb begin : p_fsm
    st_d       = st_q;
    en_d       = en_q;
    cfg_d      = cfg_q;
    fb_d       = fb_q;
    tgt_cfg_d  = tgt_cfg_q;
    tgt_off_d  = tgt_off_q;
    cfg_ld_d   = cfg_ld_q;
    start_off  = 1'b0;
    start_lock = 1'b0;
    retry_clr  = 1'b0;
    retry_inc  = 1'b0;
    dv_fin     = 1'b0;
    dv_fin_ok  = 1'b0;
    srv_set    = 1'b0;
    ev_locked  = 1'b0;
    ev_loss    = 1'b0;
    ev_err     = 1'b0;
    unique case (st_q)
      // Enable low, fallback requested. A DVFS setting is stored (driven, enable stays low).
      PLL_ST_OFF, PLL_ST_ERROR: begin
        if (take_dv) begin
          cfg_d     = cfg_req_i.cfg;
          dv_fin    = 1'b1;
          dv_fin_ok = (st_q == PLL_ST_OFF);
        end else if (take_sw && sw_en_q) begin
          cfg_d     = sw_cfg_q;
          st_d      = PLL_ST_OFF_WAIT;
          start_off = 1'b1;
          retry_clr = 1'b1;
        end else if (take_sw) begin
          st_d = PLL_ST_OFF;
        end
      end
      // Enable low. After a relock from FB_ENTER the new setting is driven one cycle after
      // enable fell, then held for the minimum off time. Enable rises only once the lock of
      // the previous enable has fallen, so LOCKWAIT never takes a stale lock. A lock still high
      // after the lock timeout is a failed attempt (a retry, or ERROR), so a PLL that breaks the
      // pin protocol holds no request for ever.
      PLL_ST_OFF_WAIT: begin
        if (abort_sw) begin
          st_d      = PLL_ST_OFF;
          dv_fin    = srv_dv_q;
          dv_fin_ok = 1'b1;
        end else if (cfg_ld_q) begin
          cfg_d     = tgt_cfg_q;
          cfg_ld_d  = 1'b0;
          start_off = 1'b1;
        end else if (off_done && !lock_i) begin
          en_d       = 1'b1;
          st_d       = PLL_ST_LOCKWAIT;
          start_lock = 1'b1;
        end else if (lock_i && lk_tmo) begin
          if (retry_q < timing_i.retries) begin
            retry_inc = 1'b1;
            start_off = 1'b1;
          end else begin
            ev_err    = 1'b1;
            st_d      = PLL_ST_ERROR;
            dv_fin    = srv_dv_q;
            dv_fin_ok = 1'b0;
          end
        end
      end
      // Enable high, fallback requested. The clocks leave the reference clock only once the
      // fallback is acknowledged (four-phase), so a lock seen early waits for it.
      PLL_ST_LOCKWAIT: begin
        if (abort_sw) begin
          en_d      = 1'b0;
          st_d      = PLL_ST_OFF;
          dv_fin    = srv_dv_q;
          dv_fin_ok = 1'b1;
        end else if (lock_i) begin
          if (fb_ack_i) begin
            fb_d = 1'b0;
            st_d = PLL_ST_FB_EXIT;
          end
        end else if (lk_tmo) begin
          en_d = 1'b0;
          if (retry_q < timing_i.retries) begin
            retry_inc = 1'b1;
            start_off = 1'b1;
            st_d      = PLL_ST_OFF_WAIT;
          end else begin
            ev_err    = 1'b1;
            st_d      = PLL_ST_ERROR;
            dv_fin    = srv_dv_q;
            dv_fin_ok = 1'b0;
          end
        end
      end
      PLL_ST_FB_EXIT: begin
        if (!fb_ack_i) begin
          ev_locked = 1'b1;
          st_d      = PLL_ST_LOCKED;
          dv_fin    = srv_dv_q;
          dv_fin_ok = 1'b1;
        end
      end
      // A lock loss (of this cycle, or held from FB_EXIT) goes first; then a DVFS request, then
      // a software request.
      PLL_ST_LOCKED: begin
        if (loss) begin
          ev_loss   = 1'b1;
          fb_d      = 1'b1;
          tgt_cfg_d = cfg_q;
          tgt_off_d = 1'b0;
          st_d      = PLL_ST_FB_ENTER;
        end else if (take_dv && (cfg_req_i.cfg == cfg_q)) begin
          dv_fin    = 1'b1;
          dv_fin_ok = 1'b1;
        end else if (take_dv) begin
          srv_set   = 1'b1;
          fb_d      = 1'b1;
          tgt_cfg_d = cfg_req_i.cfg;
          tgt_off_d = 1'b0;
          st_d      = PLL_ST_FB_ENTER;
        end else if (take_sw && (!sw_en_q || (sw_cfg_q != cfg_q))) begin
          fb_d      = 1'b1;
          tgt_cfg_d = sw_cfg_q;
          tgt_off_d = !sw_en_q;
          st_d      = PLL_ST_FB_ENTER;
        end
      end
      // Enable high until every clock of the PLL runs on the reference clock.
      PLL_ST_FB_ENTER: begin
        if (fb_ack_i) begin
          en_d = 1'b0;
          if (tgt_off_q) begin
            st_d = PLL_ST_OFF;
          end else begin
            cfg_ld_d  = (tgt_cfg_q != cfg_q);
            start_off = 1'b1;
            retry_clr = 1'b1;
            st_d      = PLL_ST_OFF_WAIT;
          end
        end
      end
      default: begin
        en_d = 1'b0;
        fb_d = 1'b1;
        st_d = PLL_ST_ERROR;
      end
    endcase
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      st_q      <= PLL_ST_OFF;
      en_q      <= 1'b0;
      cfg_q     <= '0;
      fb_q      <= 1'b1;
      tgt_off_q <= 1'b0;
      cfg_ld_q  <= 1'b0;
    end else begin
      st_q      <= st_d;
      en_q      <= en_d;
      cfg_q     <= cfg_d;
      fb_q      <= fb_d;
      tgt_off_q <= tgt_off_d;
      cfg_ld_q  <= cfg_ld_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      tgt_cfg_q <= '0;
    end else if (st_d == PLL_ST_FB_ENTER) begin
      tgt_cfg_q <= tgt_cfg_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // DVFS relock response: the acknowledge follows the request's level
  // ----------------------------------------------------------------------------------------------
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      srv_dv_q <= 1'b0;
      dv_ack_q <= 1'b0;
      dv_ok_q  <= 1'b0;
    end else begin
      if (srv_set) srv_dv_q <= 1'b1;
      else if (dv_fin) srv_dv_q <= 1'b0;
      if (dv_fin) begin
        dv_ack_q <= 1'b1;
        dv_ok_q  <= dv_fin_ok;
      end else if (!cfg_req_i.req) begin
        dv_ack_q <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Lock-loss count, events, status
  // ----------------------------------------------------------------------------------------------
  logic         [LOSS_W-1:0] loss_cnt_q;
  arp_pll_evt_t              evt_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      loss_cnt_q <= '0;
    end else if (loss_clr_i) begin
      loss_cnt_q <= ev_loss ? LOSS_W'(1) : '0;
    end else if (ev_loss && (loss_cnt_q != LOSS_MAX)) begin
      loss_cnt_q <= loss_cnt_q + 1'b1;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q.locked   <= ev_locked;
      evt_q.loss     <= ev_loss;
      evt_q.lock_err <= ev_err;
    end
  end

  assign evt_o          = evt_q;
  assign sts_o.loss_cnt = loss_cnt_q;
  assign sts_o.cfg      = cfg_q;
  assign sts_o.pending  = sw_pend_q || dv_pend;
  assign sts_o.error    = (st_q == PLL_ST_ERROR);
  assign sts_o.fallback = fb_ack_i;
  assign sts_o.locked   = lock_i;
  assign sts_o.state    = st_q;
  assign cfg_rsp_o.ack  = dv_ack_q;
  assign cfg_rsp_o.ok   = dv_ok_q;
  assign cfg_cur_o      = cfg_q;
  assign fb_req_o       = fb_q;
  assign pll_en_o       = en_q;
  assign pll_cfg_o      = cfg_q;
  // The clock monitor judges the PLL's clock only while it is locked and monitored
  assign judged_o       = (st_q == PLL_ST_LOCKED);

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // Pin protocol: the setting changes only while enable is low and was low in the cycle before.
  `ARP_ASSERT(a_cfg_en_low, $changed(cfg_q) |-> !en_q && !$past(en_q), aon_clk_i, aon_rst_ni)
  // The PLL output is never removed under a clock that uses it: enable falls only with the
  // fallback requested, and from LOCKED only through FB_ENTER with the fallback acknowledged.
  `ARP_ASSERT(a_en_fall_fb, $fell(en_q) |-> $past(fb_q) && ($past(st_q) != PLL_ST_LOCKED) && ($past
                            (st_q) != PLL_ST_FB_EXIT) && (($past(st_q) != PLL_ST_FB_ENTER) || $past
                            (fb_ack_i)), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_en_locked, (st_q != PLL_ST_LOCKED) || en_q, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_fb_en, fb_q || en_q, aon_clk_i, aon_rst_ni)
  // Fallback hook four-phase: the request changes only once the acknowledge has followed it.
  `ARP_ASSERT(a_fb_hold, (fb_q != fb_ack_i) |=> $stable(fb_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_fb_fall_lock, $fell(fb_q) |-> $past(lock_i && en_q), aon_clk_i, aon_rst_ni)
  // Relock request four-phase: held with its setting until acknowledged; the acknowledge rises
  // only with the request and falls only after it.
  `ARP_ASSERT(a_dv_req_hold, cfg_req_i.req && !dv_ack_q |=> dv_ack_q || (cfg_req_i.req && $stable
                             (cfg_req_i.cfg)), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_dv_ack_rise, $rose(dv_ack_q) |-> $past(cfg_req_i.req), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_dv_ack_fall, $fell(dv_ack_q) |-> !$past(cfg_req_i.req), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_srv_one, !(srv_set && srv_dv_q), aon_clk_i, aon_rst_ni)
  // Lock-loss filter, counted apart from the design's counter: once the synchronized lock has
  // been low for the filter length since it was seen (FB_EXIT or LOCKED), the PLL leaves LOCKED
  // for FB_ENTER at its next LOCKED edge; no such run is dropped.
`ifdef ARP_CHECKERS
  logic [LF_W:0] chk_run_q;  // consecutive lock-low cycles before this one, FB_EXIT or LOCKED
  logic          chk_mon;  // the lock is monitored in this cycle
  logic          chk_lost_q;  // a run of the filter length was seen in FB_EXIT or LOCKED

  assign chk_mon = (st_q == PLL_ST_FB_EXIT) || (st_q == PLL_ST_LOCKED);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      chk_run_q  <= '0;
      chk_lost_q <= 1'b0;
    end else begin
      if (!chk_mon || lock_i) chk_run_q <= '0;
      else if (chk_run_q <= {1'b0, LF_MAX}) chk_run_q <= chk_run_q + 1'b1;
      chk_lost_q <= chk_mon && (chk_lost_q || (!lock_i && ((chk_run_q + 1'b1) >= lf_len)));
    end
  end

  // OFF_WAIT is bounded when the lock timeout is non-zero: at most retries + 1 attempts, each
  // of the off time plus the setting cycle and at most the lock timeout for the lock to fall.
  logic [31:0] chk_offw_q;  // consecutive OFF_WAIT cycles before this one
  logic [31:0] chk_offw_max;  // the bound: every attempt's lock timeout, off time and two cycles

  assign chk_offw_max = (32'(timing_i.retries) + 32'd1) *
      (32'(timing_i.lock_timeout) + 32'(timing_i.min_off) + 32'd2);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      chk_offw_q <= '0;
    end else if (st_q != PLL_ST_OFF_WAIT) begin
      chk_offw_q <= '0;
    end else if (chk_offw_q != '1) begin
      chk_offw_q <= chk_offw_q + 1'b1;
    end
  end

  `ARP_ASSERT(
      a_offwait_bound,
      (st_q == PLL_ST_OFF_WAIT) && (timing_i.lock_timeout != '0) |-> (chk_offw_q <= chk_offw_max),
      aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_loss_taken,
                   !((st_q == PLL_ST_LOCKED) && chk_lost_q) || (st_d == PLL_ST_FB_ENTER),
                   aon_clk_i, aon_rst_ni)
`endif
  // Clock monitor hook: a monitor fault in LOCKED is a lock loss (FB_ENTER at the next edge)
  `ARP_ASSERT_EXPR(
      a_mon_fault_loss,
      !((st_q == PLL_ST_LOCKED) && mon_fault_i) || (ev_loss && (st_d == PLL_ST_FB_ENTER)),
      aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_judged_locked, judged_o == (st_q == PLL_ST_LOCKED), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_st_valid, st_q <= PLL_ST_ERROR, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {pll_en_o, pll_cfg_o, fb_req_o, cfg_rsp_o, evt_o}, aon_clk_i,
                    aon_rst_ni)

endmodule
