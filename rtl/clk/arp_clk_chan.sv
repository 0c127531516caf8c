// Clock controller channel: the aon_clk control machine of one gated clock.
// Function : Q-Channel to the clock's device (QACCEPTn, QDENY, QACTIVE through arp_sync2) and the
//            aon side of the clock generator. States RUN, STOPPING, STOPPED, OPENING, OPEN,
//            EXITING: stop lowers QREQn and raises gate_arm together (the generator closes the
//            gate itself once QACCEPTn is low); a deny drops gate_arm and raises QREQn; open
//            drops gate_arm and waits for the gate reported open; exit raises QREQn only with
//            the gate reported open. Idle auto-gating while the domain requests RUN. Source and
//            ratio: sent to the generator whenever the target differs from what it uses.
//            force_rel after ack_timeout_i cycles of sw_busy: a timeout only, which the
//            generator acts on only for a source it sees stopped (any value is safe).
// Latency  : a domain request change moves QREQn / gate_arm at the next edge; STOPPING ends 2 to
//            3 cycles after QACCEPTn falls (synchronizer) once the gate is reported closed.
// Handshake: Q-Channel (QREQn changes only after the previous handshake completed);
//            gen cfg_valid / cfg_ready valid/ready, the change complete when cfg_ready returns.
module arp_clk_chan
  import arp_pkg::*;
(
    // Always-on clock and reset
    input logic aon_clk_i,
    input logic aon_rst_ni,  // also sampled by assertions (disable)
    // Request of this clock's power domain
    input arp_clk_dom_e dom_req_i,
    // Idle auto-gating configuration
    input logic autogate_en_i,
    input logic [CLK_HYST_W-1:0] hyst_i,
    // Target source (in range) and ratio, after the DVFS and PLL overrides
    input logic [SRC_W-1:0] tgt_src_i,
    input logic [DIV_W-1:0] tgt_div_m1_i,
    // Forced release timeout (0: never)
    input logic [TIMEOUT_W-1:0] ack_timeout_i,
    // Progress towards the domain request and the hooks
    output logic at_stop_o,  // STOPPED: QREQn low, gate closed
    output logic at_open_o,  // OPEN: gate open, QREQn low
    output logic at_run_o,  // RUN, or idle-gated while the domain runs
    output logic denied_o,  // device denied the domain's stop
    output logic idle_o,  // stopped by idle auto-gating
    output logic settled_o,  // generator uses the target configuration
    output arp_clk_sts_t sts_o,
    // Q-Channel to the clock's device (inputs asynchronous)
    output logic qreqn_o,
    input logic qacceptn_i,
    input logic qdeny_i,
    input logic qactive_i,
    // Clock generator (aon side)
    output arp_clkgen_ctl_t gen_ctl_o,
    input arp_clkgen_sts_t gen_sts_i
);

  `include "arp_assert.svh"

  typedef enum logic [2:0] {
    CS_RUN      = 3'd0,  // gate open, QREQn high
    CS_STOPPING = 3'd1,  // QREQn low, gate armed, waiting for QACCEPTn low or QDENY
    CS_STOPPED  = 3'd2,  // QREQn low, gate closed
    CS_OPENING  = 3'd3,  // QREQn low, gate disarmed, waiting for the gate reported open
    CS_OPEN     = 3'd4,  // gate open, QREQn low
    CS_EXITING  = 3'd5   // QREQn high, waiting for QACCEPTn high and QDENY low
  } chan_state_e;

  typedef enum logic [1:0] {
    CF_IDLE  = 2'd0,  // generator uses cur_*; a differing target starts an offer
    CF_OFFER = 2'd1,  // cfg_valid high until cfg_ready
    CF_BUSY  = 2'd2   // taken, waiting for cfg_ready to return
  } cfg_state_e;

  // ----------------------------------------------------------------------------------------------
  // Q-Channel input synchronizers (devices reset with QACCEPTn low)
  // ----------------------------------------------------------------------------------------------
  logic qacc_s;
  logic qdeny_s;
  logic qactive_s;

  arp_sync2 #(
      .WIDTH    (3),
      .RESET_VAL(3'b000)
  ) u_q_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   ({qactive_i, qdeny_i, qacceptn_i}),
      .q_o   ({qactive_s, qdeny_s, qacc_s})
  );

  // ----------------------------------------------------------------------------------------------
  // Control machine
  // ----------------------------------------------------------------------------------------------
  chan_state_e                  st_q;
  chan_state_e                  st_d;
  logic                         qreqn_q;
  logic                         qreqn_d;
  logic                         arm_q;
  logic                         arm_d;
  logic                         idle_q;  // the stop in progress or held is an idle auto-gate
  logic                         idle_d;
  logic                         denied_q;  // a domain stop was denied; cleared by a RUN request
  logic                         denied_d;
  logic        [CLK_HYST_W-1:0] idle_cnt_q;  // consecutive cycles of QACTIVE low in RUN
  logic        [CLK_HYST_W-1:0] idle_cnt_d;
  logic                         req_run;
  logic                         req_open;
  logic                         req_stop;
  logic                         idle_count;  // QACTIVE low counts towards an idle stop
  logic                         idle_start;  // hysteresis expired: start an idle stop
  logic                         gate_open;

  assign req_stop   = (dom_req_i == CLKD_STOP);
  assign req_open   = (dom_req_i == CLKD_OPEN);
  assign req_run    = !req_stop && !req_open;  // CLKD_RUN (an unused encoding acts as RUN)
  assign gate_open  = gen_sts_i.gate_open;
  assign idle_count = (st_q == CS_RUN) && req_run && autogate_en_i && !qactive_s;
  assign idle_start = idle_count && (idle_cnt_q >= hyst_i);

  always_comb begin
    idle_cnt_d = '0;
    if (idle_count && (idle_cnt_q != '1)) idle_cnt_d = idle_cnt_q + CLK_HYST_W'(1);
    else if (idle_count) idle_cnt_d = idle_cnt_q;
  end

  // State transitions. Every QREQn change waits for the previous handshake to complete.
  always_comb begin
    st_d = st_q;
    unique case (st_q)
      CS_RUN: begin
        if (!req_run && !denied_q) st_d = CS_STOPPING;
        else if (idle_start) st_d = CS_STOPPING;
      end
      CS_STOPPING: begin
        if (qdeny_s) st_d = CS_EXITING;
        else if (!qacc_s && !gate_open) st_d = CS_STOPPED;
      end
      CS_STOPPED: begin
        // Open for OPEN, or for RUN unless held by idle auto-gating that is still idle
        if (req_open || (req_run && (!idle_q || qactive_s || !autogate_en_i))) st_d = CS_OPENING;
      end
      CS_OPENING: begin
        // Completes even if the request turns to STOP meanwhile: a short disarm pulse might
        // or might not reach the generator, so the gate state is known again before re-arming.
        if (gate_open) st_d = CS_OPEN;
      end
      CS_OPEN: begin
        if (req_stop) st_d = CS_STOPPING;
        else if (req_run) st_d = CS_EXITING;
      end
      CS_EXITING: begin
        if (qacc_s && !qdeny_s) st_d = CS_RUN;
      end
      default: st_d = CS_STOPPED;
    endcase
  end

  // QREQn low and gate armed in STOPPING and STOPPED; QREQn high in RUN and EXITING
  always_comb begin
    qreqn_d = (st_d == CS_RUN) || (st_d == CS_EXITING);
    arm_d   = (st_d == CS_STOPPING) || (st_d == CS_STOPPED);
  end

  // Idle and deny flags
  always_comb begin
    idle_d   = idle_q;
    denied_d = denied_q;
    if ((st_q == CS_RUN) && idle_start && (st_d == CS_STOPPING)) idle_d = 1'b1;
    if (!req_run || (st_d == CS_RUN)) idle_d = 1'b0;
    if ((st_q == CS_STOPPING) && qdeny_s && !idle_q && !req_run) denied_d = 1'b1;
    if (req_run) denied_d = 1'b0;
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      st_q       <= CS_STOPPED;
      qreqn_q    <= 1'b0;
      arm_q      <= 1'b1;
      idle_q     <= 1'b0;
      denied_q   <= 1'b0;
      idle_cnt_q <= '0;
    end else begin
      st_q       <= st_d;
      qreqn_q    <= qreqn_d;
      arm_q      <= arm_d;
      idle_q     <= idle_d;
      denied_q   <= denied_d;
      idle_cnt_q <= idle_cnt_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Source and ratio
  // ----------------------------------------------------------------------------------------------
  cfg_state_e             cf_q;
  cfg_state_e             cf_d;
  logic       [SRC_W-1:0] cur_src_q;  // in use by the generator
  logic       [DIV_W-1:0] cur_div_q;
  logic       [SRC_W-1:0] snd_src_q;  // offered / in flight
  logic       [DIV_W-1:0] snd_div_q;
  logic                   mismatch;

  assign mismatch = (tgt_src_i != cur_src_q) || (tgt_div_m1_i != cur_div_q);

  always_comb begin
    cf_d = cf_q;
    unique case (cf_q)
      CF_IDLE:  if (mismatch && gen_sts_i.cfg_ready) cf_d = CF_OFFER;
      CF_OFFER: if (gen_sts_i.cfg_ready) cf_d = CF_BUSY;
      CF_BUSY:  if (gen_sts_i.cfg_ready) cf_d = CF_IDLE;
      default:  cf_d = CF_IDLE;
    endcase
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      cf_q <= CF_IDLE;
    end else begin
      cf_q <= cf_d;
    end
  end

  // The offer's data is captured with the offer and held until it is taken
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      snd_src_q <= '0;
      snd_div_q <= '0;
    end else if ((cf_q == CF_IDLE) && (cf_d == CF_OFFER)) begin
      snd_src_q <= tgt_src_i;
      snd_div_q <= tgt_div_m1_i;
    end
  end

  // Generator reset state: reference clock, ratio 1 (the register reset value)
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      cur_src_q <= '0;
      cur_div_q <= '0;
    end else if ((cf_q == CF_BUSY) && gen_sts_i.cfg_ready) begin
      cur_src_q <= snd_src_q;
      cur_div_q <= snd_div_q;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Forced release timeout: the generator acts on it only with the source it waits for seen
  // stopped, so a slow running source is never released, whatever the timeout
  // ----------------------------------------------------------------------------------------------
  logic [TIMEOUT_W-1:0] sw_cnt_q;  // consecutive cycles of sw_busy
  logic [TIMEOUT_W-1:0] sw_cnt_d;
  logic                 force_q;
  logic                 force_d;

  always_comb begin
    sw_cnt_d = '0;
    if (gen_sts_i.sw_busy) sw_cnt_d = (sw_cnt_q == '1) ? sw_cnt_q : sw_cnt_q + TIMEOUT_W'(1);
    force_d = gen_sts_i.sw_busy && (ack_timeout_i != '0) &&
        (force_q || (sw_cnt_q >= ack_timeout_i));
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      sw_cnt_q <= '0;
      force_q  <= 1'b0;
    end else begin
      sw_cnt_q <= sw_cnt_d;
      force_q  <= force_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------------------------
  assign qreqn_o   = qreqn_q;
  assign at_stop_o = (st_q == CS_STOPPED);
  assign at_open_o = (st_q == CS_OPEN);
  assign at_run_o  = (st_q == CS_RUN) || idle_q;
  assign denied_o  = denied_q;
  assign idle_o    = idle_q && (st_q == CS_STOPPED);
  assign settled_o = (cf_q == CF_IDLE) && !mismatch;

  always_comb begin
    gen_ctl_o           = '0;
    gen_ctl_o.gate_arm  = arm_q;
    gen_ctl_o.cfg_valid = (cf_q == CF_OFFER);
    gen_ctl_o.src       = snd_src_q;
    gen_ctl_o.div_m1    = snd_div_q;
    gen_ctl_o.force_rel = force_q;
  end

  always_comb begin
    sts_o           = '0;
    sts_o.gate_open = gate_open;
    sts_o.qreqn     = qreqn_q;
    // A change in flight, or a target not yet offered (the cycle in which an earlier change ends
    // and the next is still to be offered counts: a status read never misses a written change)
    sts_o.cfg_busy  = (cf_q != CF_IDLE) || mismatch;
    sts_o.src       = cur_src_q;
    sts_o.div_m1    = cur_div_q;
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // Q-Channel: QREQn falls only from a completed exit (QACCEPTn high, QDENY low) ...
  `ARP_ASSERT(a_qreqn_fall, $fell(qreqn_q) |-> $past(qacc_s && !qdeny_s), aon_clk_i, aon_rst_ni)
  // ... and rises only from a completed entry (QACCEPTn low) or after a deny.
  `ARP_ASSERT(a_qreqn_rise, $rose(qreqn_q) |-> $past(!qacc_s || qdeny_s), aon_clk_i, aon_rst_ni)
  // QREQn rises only with the gate open, or on a deny (the gate never closed).
  `ARP_ASSERT(a_exit_gate_open, $rose(qreqn_q) |-> $past(gate_open || qdeny_s), aon_clk_i,
              aon_rst_ni)
  // QREQn and gate_arm fall and rise together on a stop.
  `ARP_ASSERT(a_stop_arms, $fell(qreqn_q) |-> arm_q, aon_clk_i, aon_rst_ni)
  // A compliant device never shows QDENY with QACCEPTn low.
  `ARP_ASSERT(a_qdeny_accept, !(qdeny_s && !qacc_s && (st_q == CS_STOPPING)), aon_clk_i, aon_rst_ni)
  // The generator offer holds until taken.
  `ARP_ASSERT(a_offer_hold,
              (cf_q == CF_OFFER) && !gen_sts_i.cfg_ready |=> (cf_q == CF_OFFER) && $stable
              ({snd_src_q, snd_div_q}), aon_clk_i, aon_rst_ni)
  // The source sent is in range (the controller maps it).
  `ARP_ASSERT(a_src_range, (cf_q == CF_OFFER) |-> 32'(snd_src_q) <= MAX_PLL, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_out_known, {qreqn_q, arm_q, cf_q, force_q}, aon_clk_i, aon_rst_ni)

  // Bounded progress of a change: with a non-zero timeout T every wait of the generator ends by
  // itself (sources running at 12.5 MHz or faster: within CHG_MIN cycles) or, once T has passed
  // and its source is seen stopped (at most 136 cycles after the stop), is forced or given up;
  // a change has at most seven such waits in sequence (ratio request and wait, the switch, a
  // transfer left in flight, the ratio sent again and applied), so the generator is ready again
  // within 8 max(T, CHG_MIN) plus a margin of hand-off cycles. (A timeout reprogrammed during a
  // change is not covered.)
`ifdef ARP_CHECKERS
  logic [TIMEOUT_W+4:0] busy_cyc_q;  // consecutive cycles of CF_BUSY (checking only)
  logic [TIMEOUT_W+4:0] busy_max;  // 8 timeouts (at least CHG_MIN each) plus the hand-off margin
  logic [TIMEOUT_W-1:0] t_eff;  // the timeout, at least CHG_MIN

  localparam int unsigned CHG_MIN = 1024;  // longest wait on running sources, stop decision

  assign t_eff    = (32'(ack_timeout_i) < CHG_MIN) ? TIMEOUT_W'(CHG_MIN) : ack_timeout_i;
  assign busy_max = {2'b00, t_eff, 3'b000} + (TIMEOUT_W + 5)'(64);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      busy_cyc_q <= '0;
    end else if ((cf_q == CF_BUSY) && !gen_sts_i.cfg_ready) begin
      busy_cyc_q <= (busy_cyc_q == '1) ? busy_cyc_q : busy_cyc_q + 1'b1;
    end else begin
      busy_cyc_q <= '0;
    end
  end

  `ARP_ASSERT_EXPR(a_change_bounded, (ack_timeout_i == '0) || (busy_cyc_q <= busy_max), aon_clk_i,
                   aon_rst_ni)
`endif

endmodule
