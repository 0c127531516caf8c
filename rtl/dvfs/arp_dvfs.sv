// DVFS controller of one DVFS domain.
// Function : moves the domain's operating point (voltage point volt_opp, frequency point
//            freq_opp) towards the effective target emerg ? 0 : min(requested, cap), one step at
//            a time: voltage up (regulator handshake), else frequency (divider hook of the clock
//            controller, relock of the domain's PLL through the PLL manager when the PLL setting
//            differs, the divider first when its ratio grows), else voltage down. Regulator
//            timeout or a relock ending in ERROR: FAULT until software clears it, then the
//            request is released and the frequency point is re-applied, voltage first. The
//            table's voltage codes are the AVS unit's effective codes; an AVS request at the
//            target re-applies the code of the point in use (AVS step).
// Latency  : a step starts at the edge after the cycle in which the target differs; the step
//            ends at the edge after the acknowledge that completes it is seen (the status and the
//            done event show it from that edge: one cycle after the divider hook's acknowledge);
//            vreg_ack_i enters through arp_sync2 (2 to 3 edges).
// Handshake: div_req_o / div_ack_i, pll_req_o / pll_rsp_i and vreg_req_o / vreg_ack_i
//            four-phase: data set before the request rises and held while the request or the
//            acknowledge is high; one request in flight at a time. avs_req_i / avs_ack_o
//            four-phase. req_valid_i and fault_clr_i are one-cycle pulses; evt_o one-cycle
//            pulses; emg_done_o a level (flop).
module arp_dvfs
  import arp_pkg::*;
#(
    parameter int unsigned NUM_OPP = 4
) (
    // Always-on clock and reset
    input  logic                             aon_clk_i,
    input  logic                             aon_rst_ni,     // also sampled by assertions
    // Register file: operating points, timing, requests, fault clear, status, events
    input  arp_opp_t         [  NUM_OPP-1:0] opp_i,
    input  arp_dvfs_timing_t                 timing_i,
    input  logic                             req_valid_i,    // one cycle: DVFS_REQ written
    input  logic             [    OPP_W-1:0] req_opp_i,
    input  logic                             fault_clr_i,    // one cycle: DVFS_CMD bit 0
    output arp_dvfs_sts_t                    sts_o,
    output arp_dvfs_evt_t                    evt_o,
    // AVS unit: AVS step request, settled at the target
    input  logic                             avs_req_i,
    output logic                             avs_ack_o,
    output logic                             settled_o,
    // Thermal manager: cap, emergency, emergency done
    input  logic             [    OPP_W-1:0] cap_i,
    input  logic                             emerg_i,
    output logic                             emg_done_o,
    // PLL manager: relock request of the domain's PLL, setting in use
    output arp_pll_cfg_req_t                 pll_req_o,
    input  arp_pll_cfg_rsp_t                 pll_rsp_i,
    input  logic             [PLL_CFG_W-1:0] pll_cfg_cur_i,
    // Clock controller: ratio of every clock of the domain
    output logic                             div_req_o,
    output logic             [    DIV_W-1:0] div_m1_o,
    input  logic                             div_ack_i,
    // Regulator pins (vreg_ack_i asynchronous)
    output logic                             vreg_req_o,
    output logic             [  VCODE_W-1:0] vreg_code_o,
    input  logic                             vreg_ack_i,
    // Droop throttle of the domain's clocks (level, shown in the status only)
    input  logic                             throttle_i
);

  `include "arp_assert.svh"

  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_chk_num_opp
    $error("arp_dvfs: NUM_OPP out of range");
  end

  localparam int unsigned CNT_W = 16;  // regulator timeout and settle count
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic [CNT_W-1:0] REL_MIN = 16'd4;  // release: synchronizer latency plus one

  // Regulator handshake phase inside DVFS_ST_VREG.
  typedef enum logic [1:0] {
    VPH_SET = 2'd0,  // code driven, the request rises at the next edge
    VPH_HI  = 2'd1,  // request high, waiting for the acknowledge
    VPH_LO  = 2'd2   // request low, waiting for the acknowledge to fall
  } vph_e;

  // Entry of the table at an index (AND-OR mux; indices beyond the table give entry 0).
  function automatic arp_opp_t f_opp(arp_opp_t [NUM_OPP-1:0] tab, logic [OPP_W-1:0] idx);
    arp_opp_t e;
    e = tab[0];
    for (int unsigned i = 1; i < NUM_OPP; i++) begin
      if (32'(idx) == i) e = tab[i];
    end
    return e;
  endfunction

  function automatic logic [VCODE_W-1:0] f_vcode(arp_opp_t [NUM_OPP-1:0] tab,
                                                 logic [OPP_W-1:0] idx);
    logic [VCODE_W-1:0] v;
    v = tab[0].vcode;
    for (int unsigned i = 1; i < NUM_OPP; i++) begin
      if (32'(idx) == i) v = tab[i].vcode;
    end
    return v;
  endfunction

  logic ack_s;  // synchronized regulator acknowledge

  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_ack_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (vreg_ack_i),
      .q_o   (ack_s)
  );

  // ----------------------------------------------------------------------------------------------
  // Requested index and effective target
  // ----------------------------------------------------------------------------------------------
  logic [OPP_W-1:0] req_q;
  logic [OPP_W-1:0] tgt;  // effective target

  // An index at or above NUM_OPP is refused in apb_clk (PSLVERR); it is ignored here too.
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      req_q <= '0;
    end else if (req_valid_i && (32'(req_opp_i) < NUM_OPP)) begin
      req_q <= req_opp_i;
    end
  end

  assign tgt = emerg_i ? '0 : ((cap_i < req_q) ? cap_i : req_q);

  // ----------------------------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------------------------
  arp_dvfs_st_e                 st_q;
  arp_dvfs_st_e                 st_d;
  vph_e                         vph_q;
  vph_e                         vph_d;
  logic         [    OPP_W-1:0] volt_q;  // volt_opp
  logic         [    OPP_W-1:0] volt_d;
  logic         [    OPP_W-1:0] freq_q;  // freq_opp
  logic         [    OPP_W-1:0] freq_d;
  logic         [    OPP_W-1:0] step_q;  // target point of the step in flight
  logic                         relock_q;  // frequency step: the PLL relocks
  logic                         div_first_q;  // frequency step: divider before the relock
  logic                         div_done_q;  // frequency step: divider part done
  logic                         div_done_d;
  logic                         rec_q;  // re-applying the frequency point after a fault clear
  logic                         rec_d;
  logic                         avs_q;  // the step in flight is an AVS step
  logic                         avs_d;
  logic                         avs_ack_q;  // avs_ack_o
  logic                         avs_ack_d;
  logic                         vreq_q;  // vreg_req_o
  logic                         vreq_d;
  logic         [  VCODE_W-1:0] code_q;  // vreg_code_o
  logic                         code_ok_q;  // a code has been acknowledged since reset
  logic                         code_ok_d;
  logic                         dreq_q;  // div_req_o
  logic                         dreq_d;
  logic         [    DIV_W-1:0] div_q;  // div_m1_o
  logic                         preq_q;  // pll_req_o.req
  logic                         preq_d;
  logic         [PLL_CFG_W-1:0] pcfg_q;  // pll_req_o.cfg
  logic         [    CNT_W-1:0] cnt_q;  // cycles in the current phase, from 1
  logic                         cnt_rst;  // restart the count at 1

  // ----------------------------------------------------------------------------------------------
  // Table reads for the step decision
  // ----------------------------------------------------------------------------------------------
  arp_opp_t                     e_tgt;  // entry of the effective target
  arp_opp_t                     e_freq;  // entry of the frequency point
  logic         [  VCODE_W-1:0] vc_volt;  // voltage code of the voltage point
  logic         [  VCODE_W-1:0] vc_pins;  // code at the pins, or vc_volt while none is known
  logic         [  VCODE_W-1:0] vc_step;  // voltage code of the step's target
  logic                         at_tgt;  // voltage and frequency point at the effective target
  logic                         avs_pend;  // an AVS request waits for service
  logic                         tmo;  // the current regulator phase waited the timeout
  logic                         settled;  // the settle time has passed

  assign e_tgt    = f_opp(opp_i, tgt);
  assign e_freq   = f_opp(opp_i, freq_q);
  assign vc_volt  = f_vcode(opp_i, volt_q);
  assign vc_step  = f_vcode(opp_i, step_q);
  // The code last acknowledged at the pins is what the rail carries, even after software has
  // rewritten the table entry of the voltage point; with no code acknowledged (after reset or a
  // regulator timeout) the table entry of the voltage point stands for it.
  assign vc_pins  = code_ok_q ? code_q : vc_volt;
  assign at_tgt   = (volt_q == tgt) && (freq_q == tgt);
  assign avs_pend = avs_req_i && !avs_ack_q;
  assign tmo      = (timing_i.timeout != '0) && (cnt_q >= timing_i.timeout);
  assign settled  = (cnt_q >= timing_i.settle);

  // ----------------------------------------------------------------------------------------------
  // Step state machine
  // ----------------------------------------------------------------------------------------------
  logic                 step_start;  // a step starts (or a voltage point is taken directly)
  logic                 ev_fault;
  logic                 go_volt;  // start a regulator handshake to the point go_pt
  logic                 go_freq;  // start a frequency step to the point go_pt
  logic                 go_fend;  // end the frequency step in flight
  logic                 go_rec;  // a re-apply starts a step: its point is the frequency point
  logic     [OPP_W-1:0] go_pt;
  arp_opp_t             e_go;  // entry of go_pt, read when the step starts
  logic                 relock_go;  // a frequency step to go_pt relocks the PLL
  logic                 div_first_go;  // ... with the divider first (its ratio grows)
  logic                 fend_volt;  // the step's voltage code is already at the pins

  // From flops only (not from the state machine's outputs), so the entry read has no loop
  // through the next-state logic.
  assign go_rec       = ((st_q == DVFS_ST_SETTLE) && rec_q) || (st_q == DVFS_ST_RECOVER);
  assign go_pt        = go_rec ? freq_q : tgt;
  assign e_go         = go_rec ? e_freq : e_tgt;
  assign relock_go    = (e_go.pll_cfg != pll_cfg_cur_i);
  assign div_first_go = relock_go && (e_go.div_m1 > e_freq.div_m1);
  // A voltage point whose code is already at the pins is taken at the end of the frequency
  // step, in the same edge and with no handshake, so a change at fixed voltage ends with the
  // divider's acknowledge.
  assign fend_volt    = (step_q == tgt) && code_ok_q && (vc_step == code_q);

  always_comb begin : p_fsm
    st_d       = st_q;
    vph_d      = vph_q;
    volt_d     = volt_q;
    freq_d     = freq_q;
    div_done_d = div_done_q;
    rec_d      = rec_q;
    avs_d      = avs_q;
    avs_ack_d  = avs_ack_q && avs_req_i;
    vreq_d     = vreq_q;
    code_ok_d  = code_ok_q;
    dreq_d     = dreq_q;
    preq_d     = preq_q;
    cnt_rst    = 1'b0;
    step_start = 1'b0;
    ev_fault   = 1'b0;
    go_volt    = 1'b0;
    go_freq    = 1'b0;
    go_fend    = 1'b0;
    unique case (st_q)
      // Step selection: voltage up (the target's code above the code at the pins), else
      // frequency, else voltage down. A voltage step to the code last acknowledged at the pins
      // is taken at once, with no handshake.
      // At the target, an AVS request re-applies the code of the point in use: with no
      // handshake when the pins already carry it or in an emergency (acknowledged at once),
      // else by a regulator handshake (AVS step, acknowledged at its end). It is no transition:
      // no step_start, so no done event.
      DVFS_ST_IDLE: begin
        if (!at_tgt) begin
          step_start = 1'b1;
          if ((e_tgt.vcode <= vc_pins) && (freq_q != tgt)) begin
            go_freq = 1'b1;
          end else if (code_ok_q && (e_tgt.vcode == code_q)) begin
            volt_d = tgt;
          end else begin
            go_volt = 1'b1;
          end
        end else if (avs_pend) begin
          if (emerg_i || (code_ok_q && (e_tgt.vcode == code_q))) begin
            avs_ack_d = 1'b1;
          end else begin
            go_volt = 1'b1;
            avs_d   = 1'b1;
          end
        end
      end
      // Regulator four-phase handshake; each phase has the timeout.
      DVFS_ST_VREG: begin
        unique case (vph_q)
          VPH_SET: begin
            vreq_d  = 1'b1;
            vph_d   = VPH_HI;
            cnt_rst = 1'b1;
          end
          VPH_HI: begin
            if (ack_s) begin
              vreq_d  = 1'b0;
              vph_d   = VPH_LO;
              cnt_rst = 1'b1;
            end else if (tmo) begin
              ev_fault  = 1'b1;
              code_ok_d = 1'b0;
              st_d      = DVFS_ST_FAULT;
            end
          end
          default: begin
            if (!ack_s) begin
              cnt_rst = 1'b1;
              st_d    = DVFS_ST_SETTLE;
            end else if (tmo) begin
              ev_fault  = 1'b1;
              code_ok_d = 1'b0;
              st_d      = DVFS_ST_FAULT;
            end
          end
        endcase
      end
      // Settle time; then the voltage point is the step's. A re-apply goes on with the
      // frequency step to the same point.
      DVFS_ST_SETTLE: begin
        if (settled) begin
          volt_d    = step_q;
          code_ok_d = 1'b1;
          if (rec_q) begin
            go_freq = 1'b1;
          end else begin
            st_d = DVFS_ST_IDLE;
          end
          if (avs_q) begin
            avs_d     = 1'b0;
            avs_ack_d = 1'b1;
          end
        end
      end
      // Relock of the domain's PLL (the clocks run on the reference clock meanwhile).
      DVFS_ST_PLL: begin
        if (preq_q && pll_rsp_i.ack) begin
          preq_d = 1'b0;
          if (!pll_rsp_i.ok) begin
            ev_fault = 1'b1;
            st_d     = DVFS_ST_FAULT;
          end else if (div_done_q) begin
            go_fend = 1'b1;
          end else begin
            st_d = DVFS_ST_DIV;
          end
        end else if (!preq_q && !pll_rsp_i.ack) begin
          preq_d = 1'b1;
        end
      end
      // Divider hook; the request rises once the previous acknowledge has fallen.
      DVFS_ST_DIV: begin
        if (dreq_q && div_ack_i) begin
          dreq_d     = 1'b0;
          div_done_d = 1'b1;
          if (relock_q && div_first_q) st_d = DVFS_ST_PLL;
          else go_fend = 1'b1;
        end else if (!dreq_q && !div_ack_i) begin
          dreq_d = 1'b1;
        end
      end
      // Requests and code hold (a four-phase request is not withdrawn); a clear releases the
      // regulator request.
      // A pending AVS request is acknowledged with no step.
      DVFS_ST_FAULT: begin
        avs_d = 1'b0;
        if (avs_pend) avs_ack_d = 1'b1;
        if (fault_clr_i) begin
          vreq_d  = 1'b0;
          cnt_rst = 1'b1;
          st_d    = DVFS_ST_RECOVER;
        end
      end
      // Released: once the acknowledge is low, re-apply the frequency point, voltage first.
      // The first REL_MIN cycles are waited in any case, so an acknowledge that rose at the pin
      // before the release has passed the synchronizer and is waited for too.
      DVFS_ST_RECOVER: begin
        if (!ack_s && (cnt_q >= REL_MIN)) begin
          rec_d   = 1'b1;
          go_volt = 1'b1;
        end else if (tmo) begin
          ev_fault  = 1'b1;
          code_ok_d = 1'b0;
          st_d      = DVFS_ST_FAULT;
        end
      end
      default: st_d = DVFS_ST_FAULT;
    endcase
    // A regulator timeout ends an AVS step too.
    if (st_d == DVFS_ST_FAULT) avs_d = 1'b0;
    // Step starts and the end of a frequency step.
    if (go_volt) begin
      vph_d = VPH_SET;
      st_d  = DVFS_ST_VREG;
    end
    if (go_freq) begin
      div_done_d = 1'b0;
      st_d       = (relock_go && !div_first_go) ? DVFS_ST_PLL : DVFS_ST_DIV;
    end
    if (go_fend) begin
      freq_d = step_q;
      rec_d  = 1'b0;
      st_d   = DVFS_ST_IDLE;
      if (fend_volt) volt_d = step_q;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      st_q       <= DVFS_ST_IDLE;
      vph_q      <= VPH_SET;
      volt_q     <= '0;
      freq_q     <= '0;
      rec_q      <= 1'b0;
      avs_q      <= 1'b0;
      avs_ack_q  <= 1'b0;
      div_done_q <= 1'b0;
      vreq_q     <= 1'b0;
      code_ok_q  <= 1'b0;
      dreq_q     <= 1'b0;
      preq_q     <= 1'b0;
    end else begin
      st_q       <= st_d;
      vph_q      <= vph_d;
      volt_q     <= volt_d;
      freq_q     <= freq_d;
      rec_q      <= rec_d;
      avs_q      <= avs_d;
      avs_ack_q  <= avs_ack_d;
      div_done_q <= div_done_d;
      vreq_q     <= vreq_d;
      code_ok_q  <= code_ok_d;
      dreq_q     <= dreq_d;
      preq_q     <= preq_d;
    end
  end

  // Step data: loaded when a step starts, while every request of the domain is low.
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      step_q <= '0;
    end else if (go_volt || go_freq) begin
      step_q <= go_pt;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      code_q <= '0;
    end else if (go_volt) begin
      code_q <= e_go.vcode;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      div_q       <= '0;
      pcfg_q      <= '0;
      relock_q    <= 1'b0;
      div_first_q <= 1'b0;
    end else if (go_freq) begin
      div_q       <= e_go.div_m1;
      pcfg_q      <= e_go.pll_cfg;
      relock_q    <= relock_go;
      div_first_q <= div_first_go;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      cnt_q <= '0;
    end else if (cnt_rst) begin
      cnt_q <= CNT_W'(1);
    end else if (cnt_q != CNT_MAX) begin
      cnt_q <= cnt_q + 1'b1;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Events, emergency done, status
  // ----------------------------------------------------------------------------------------------
  logic          stepped_q;  // a step was made since the last done event
  logic          done_d;
  arp_dvfs_evt_t evt_q;
  logic          emg_done_q;

  assign done_d = (st_d == DVFS_ST_IDLE) && (volt_d == tgt) && (freq_d == tgt) &&
      (stepped_q || step_start);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      stepped_q  <= 1'b0;
      evt_q      <= '0;
      emg_done_q <= 1'b0;
    end else begin
      stepped_q <= !done_d && (stepped_q || step_start || rec_d);
      evt_q.done <= done_d;
      evt_q.fault <= ev_fault;
      emg_done_q <= emerg_i && ((st_d == DVFS_ST_FAULT) ||
                                ((st_d == DVFS_ST_IDLE) && (volt_d == '0) && (freq_d == '0)));
    end
  end

  // Status: the points and busy show the end of a step in the cycle its completing acknowledge
  // is seen (the values the points take at the next edge), so the status follows the clock
  // controller's divider acknowledge with no cycle of its own. Only step ends are looked ahead
  // (a short path from the acknowledges and the step flops); the step field, the fault flag,
  // the done event and every register stay as they are.
  logic             end_idle;  // the step in flight ends at the next edge, back to IDLE
  logic [OPP_W-1:0] sts_volt;
  logic [OPP_W-1:0] sts_freq;
  logic             sts_busy;

  assign end_idle = go_fend || ((st_q == DVFS_ST_SETTLE) && settled && !rec_q);
  assign sts_freq = go_fend ? step_q : freq_q;
  assign sts_volt = ((go_fend && fend_volt) || ((st_q == DVFS_ST_SETTLE) && settled)) ? step_q :
      volt_q;
  assign sts_busy = (st_q != DVFS_ST_FAULT) &&
      !(((st_q == DVFS_ST_IDLE) || end_idle) && (sts_volt == tgt) && (sts_freq == tgt));

  assign evt_o = evt_q;
  assign emg_done_o = emg_done_q;
  assign sts_o.throttle = throttle_i;
  assign sts_o.avs = avs_q;
  assign sts_o.state = st_q;
  assign sts_o.emergency = emerg_i;
  assign sts_o.capped = (tgt < req_q);
  assign sts_o.fault = (st_q == DVFS_ST_FAULT);
  assign sts_o.busy = sts_busy;
  assign sts_o.req_opp = req_q;
  assign sts_o.tgt_opp = tgt;
  assign sts_o.volt_opp = sts_volt;
  assign sts_o.freq_opp = sts_freq;
  assign pll_req_o.req = preq_q;
  assign pll_req_o.cfg = pcfg_q;
  assign div_req_o = dreq_q;
  assign div_m1_o = div_q;
  assign vreg_req_o = vreq_q;
  assign vreg_code_o = code_q;
  assign avs_ack_o = avs_ack_q;
  // Settled at the target: IDLE, both points at T, no emergency (the AVS loop runs only then).
  assign settled_o = (st_q == DVFS_ST_IDLE) && at_tgt && !emerg_i;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // At most one step in flight: one request at a time, each only in its own states.
  `ARP_ASSERT_EXPR(a_one_req, $onehot0({vreq_q, dreq_q, preq_q}), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_dreq_st, !dreq_q || (st_q == DVFS_ST_DIV), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_preq_st, !preq_q || (st_q == DVFS_ST_PLL), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_vreq_st, !vreq_q || (st_q == DVFS_ST_VREG) || (st_q == DVFS_ST_FAULT),
                   aon_clk_i, aon_rst_ni)
  // Regulator pins: the code is stable while the request or the synchronized acknowledge is
  // high; the request rises only with the acknowledge low and falls only after it rose, or on
  // a fault clear.
  `ARP_ASSERT(a_code_stable, $changed(code_q) |-> !$past(vreq_q) && !$past(ack_s), aon_clk_i,
              aon_rst_ni)
  `ARP_ASSERT(a_code_req, vreq_q || ack_s |-> $stable(code_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_vreq_rise, $rose(vreq_q) |-> !$past(ack_s), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_vreq_fall, $fell(vreq_q) |-> $past(ack_s) || ($past(st_q) == DVFS_ST_FAULT),
              aon_clk_i, aon_rst_ni)
  // Divider hook and relock request four-phase: data held while the request is high; the
  // request rises only with the acknowledge low and falls only after it rose.
  `ARP_ASSERT(a_div_stable, dreq_q |-> $stable(div_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_dreq_rise, $rose(dreq_q) |-> !$past(div_ack_i), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_dreq_fall, $fell(dreq_q) |-> $past(div_ack_i), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_pcfg_stable, preq_q |-> $stable(pcfg_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_preq_rise, $rose(preq_q) |-> !$past(pll_rsp_i.ack), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_preq_fall, $fell(preq_q) |-> $past(pll_rsp_i.ack), aon_clk_i, aon_rst_ni)
  // Voltage before frequency at the pins: a frequency step starts only to a point whose code is
  // at or below the code acknowledged at the pins (when one is).
  `ARP_ASSERT_EXPR(a_vf_pins, !go_freq || !code_ok_q || (e_go.vcode <= code_q), aon_clk_i,
                   aon_rst_ni)
  // The status shows the points the registers hold one edge later (the voltage point taken at
  // once in IDLE, with no handshake, shows from that edge).
  `ARP_ASSERT(a_sts_ahead, 1'b1 |=> (freq_q == $past(sts_freq)) && ((volt_q == $past(sts_volt)
                           ) || ($past(st_q) == DVFS_ST_IDLE)), aon_clk_i, aon_rst_ni)
  // Requested index in range (checked in apb_clk); points always inside the table.
  `ARP_ASSERT_EXPR(a_req_range, !req_valid_i || (32'(req_opp_i) < NUM_OPP), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_pt_range,
                   (32'(volt_q) < NUM_OPP) && (32'(freq_q) < NUM_OPP) && (32'(step_q) < NUM_OPP),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_st_valid, st_q <= DVFS_ST_RECOVER, aon_clk_i, aon_rst_ni)
  // AVS request four-phase: the acknowledge rises only while the request is high and follows
  // its fall; an AVS step is a voltage step at the target, the regulator handshake of its state.
  `ARP_ASSERT(a_avs_ack_rise, $rose(avs_ack_q) |-> $past(avs_req_i), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_avs_ack_fall, $fell(avs_ack_q) |-> !$past(avs_req_i), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_avs_req_held, avs_req_i && !avs_ack_q |=> avs_req_i, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_avs_step_st, !avs_q || (st_q == DVFS_ST_VREG) || (st_q == DVFS_ST_SETTLE),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_avs_step_pt, !avs_q || ((step_q == volt_q) && (step_q == freq_q)), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {vreg_req_o, vreg_code_o, div_req_o, div_m1_o, pll_req_o, evt_o,
                                  emg_done_o, avs_ack_o, settled_o}, aon_clk_i, aon_rst_ni)

  `ARP_COVER(c_avs_step, (st_q == DVFS_ST_IDLE) && go_volt && avs_d, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_avs_at_pins, (st_q == DVFS_ST_IDLE) && avs_pend && avs_ack_d && !emerg_i, aon_clk_i,
             aon_rst_ni)
  `ARP_COVER(c_avs_emerg, (st_q == DVFS_ST_IDLE) && avs_pend && emerg_i, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_avs_fault, (st_q == DVFS_ST_FAULT) && avs_pend, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_avs_wait_step, (st_q == DVFS_ST_IDLE) && avs_pend && !at_tgt, aon_clk_i, aon_rst_ni)

endmodule
