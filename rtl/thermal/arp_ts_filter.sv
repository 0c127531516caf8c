// Thermal sensor filter: averaging and level flags of one sensor.
// Function : accumulates 2^k samples (k from avg_k_i) and shifts the sum right by k (no divider);
//            a change of k restarts the accumulation (a sample in that cycle is the first of the
//            new one). Each new average is compared with the thresholds: a level flag (warm, hot,
//            critical) sets when average >= threshold and clears when average + band <
//            threshold, else holds. The level is the highest flag set. Enter and leave events of
//            warm and hot, critical on its flag rising. Disabled: sum, count, average, flags and
//            valid clear, with no event.
// Latency  : sample_vld_i in cycle c completing an average: average, flags, level, valid and
//            events registered at the end of c (seen in c+1).
// Handshake: none (sample_vld_i is a one-cycle strobe).
module arp_ts_filter
  import arp_pkg::*;
(
    // Clock and reset
    input  logic                      aon_clk_i,
    input  logic                      aon_rst_ni,    // also sampled by assertions
    // Configuration
    input  logic                      en_i,
    input  logic        [AVG_K_W-1:0] avg_k_i,
    input  arp_ts_thr_t               thr_i,
    // Samples from the sampler
    input  logic                      sample_vld_i,
    input  logic        [ TEMP_W-1:0] sample_i,
    // Result
    output logic        [ TEMP_W-1:0] avg_o,
    output arp_tlevel_e               level_o,
    output logic                      valid_o,       // an average completed since the enable
    output logic                      crit_o,        // critical flag
    // One-cycle events
    output logic                      warm_enter_o,
    output logic                      warm_leave_o,
    output logic                      hot_enter_o,
    output logic                      hot_leave_o,
    output logic                      crit_evt_o
);

  `include "arp_assert.svh"

  localparam int unsigned MAX_K = (1 << AVG_K_W) - 1;
  localparam int unsigned CNT_W = MAX_K;  // sample count within an average: 0 to 2^k - 1
  localparam int unsigned SUM_W = TEMP_W + MAX_K;  // sum of up to 2^MAX_K samples
  localparam int unsigned CMP_W = TEMP_W + 1;  // average plus an 8-bit band, no overflow

  if (CMP_W < 9) begin : g_chk_cmp
    $error("arp_ts_filter: TEMP_W too narrow for the band compare");
  end

  logic [  SUM_W-1:0] sum_q;
  logic [  SUM_W-1:0] sum_d;
  logic [  CNT_W-1:0] cnt_q;
  logic [  CNT_W-1:0] cnt_d;
  logic [AVG_K_W-1:0] k_q;  // k of the accumulation in progress
  logic [ TEMP_W-1:0] avg_q;
  logic [ TEMP_W-1:0] avg_d;
  logic               valid_q;
  logic               valid_d;
  logic               warm_q;
  logic               warm_d;
  logic               hot_q;
  logic               hot_d;
  logic               crit_q;
  logic               crit_d;
  logic               restart;  // k changed: drop the partial sum
  logic               last;  // this sample completes an average
  logic [  SUM_W-1:0] sum_new;  // sum including this cycle's sample
  logic [  CNT_W-1:0] cnt_base;
  logic [  CNT_W-1:0] cnt_last;  // 2^k - 1
  logic [ TEMP_W-1:0] avg_new;

  // ----------------------------------------------------------------------------------------------
  // Accumulate and shift
  // ----------------------------------------------------------------------------------------------
  assign restart  = (avg_k_i != k_q);
  assign cnt_base = restart ? '0 : cnt_q;
  assign cnt_last = CNT_W'((1 << avg_k_i) - 1);
  assign sum_new  = (restart ? '0 : sum_q) + SUM_W'(sample_i);
  assign last     = sample_vld_i && (cnt_base == cnt_last);
  assign avg_new  = TEMP_W'(sum_new >> avg_k_i);

  always_comb begin
    sum_d = restart ? '0 : sum_q;
    cnt_d = cnt_base;
    if (!en_i || last) begin
      sum_d = '0;
      cnt_d = '0;
    end else if (sample_vld_i) begin
      sum_d = sum_new;
      cnt_d = cnt_base + 1'b1;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Average and level flags (compared only when a new average completes)
  // ----------------------------------------------------------------------------------------------
  // Flag of one level from the new average: set at or above the threshold, clear below threshold
  // minus band (average + band < threshold, so a band at or above the threshold never clears).
  function automatic logic f_flag(logic cur, logic [TEMP_W-1:0] avg, logic [TEMP_W-1:0] thr,
                                  logic [7:0] band);
    logic [CMP_W-1:0] avg_band;
    avg_band = CMP_W'(avg) + CMP_W'(band);
    if (avg >= thr) return 1'b1;
    if (avg_band < CMP_W'(thr)) return 1'b0;
    return cur;
  endfunction

  always_comb begin
    avg_d   = avg_q;
    valid_d = valid_q;
    warm_d  = warm_q;
    hot_d   = hot_q;
    crit_d  = crit_q;
    if (!en_i) begin
      avg_d   = '0;
      valid_d = 1'b0;
      warm_d  = 1'b0;
      hot_d   = 1'b0;
      crit_d  = 1'b0;
    end else if (last) begin
      avg_d   = avg_new;
      valid_d = 1'b1;
      warm_d  = f_flag(warm_q, avg_new, thr_i.warm, thr_i.warm_band);
      hot_d   = f_flag(hot_q, avg_new, thr_i.hot, thr_i.hot_band);
      crit_d  = f_flag(crit_q, avg_new, thr_i.crit, thr_i.crit_band);
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  logic ev_en;  // events only from a compared average
  assign ev_en = en_i && last;

  // Enables of the datapath registers: the accumulator on a sample, a restart or a disable; the
  // average on a completed average or a disable.
  logic acc_en;
  logic avg_en;
  assign acc_en = !en_i || restart || sample_vld_i;
  assign avg_en = !en_i || last;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      sum_q <= '0;
      cnt_q <= '0;
    end else if (acc_en) begin
      sum_q <= sum_d;
      cnt_q <= cnt_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      avg_q <= '0;
    end else if (avg_en) begin
      avg_q <= avg_d;
    end
  end

  // Control state: k in use, valid, level flags and events
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      k_q          <= '0;
      valid_q      <= 1'b0;
      warm_q       <= 1'b0;
      hot_q        <= 1'b0;
      crit_q       <= 1'b0;
      warm_enter_o <= 1'b0;
      warm_leave_o <= 1'b0;
      hot_enter_o  <= 1'b0;
      hot_leave_o  <= 1'b0;
      crit_evt_o   <= 1'b0;
    end else begin
      k_q          <= avg_k_i;
      valid_q      <= valid_d;
      warm_q       <= warm_d;
      hot_q        <= hot_d;
      crit_q       <= crit_d;
      warm_enter_o <= ev_en && warm_d && !warm_q;
      warm_leave_o <= ev_en && !warm_d && warm_q;
      hot_enter_o  <= ev_en && hot_d && !hot_q;
      hot_leave_o  <= ev_en && !hot_d && hot_q;
      crit_evt_o   <= ev_en && crit_d && !crit_q;
    end
  end

  always_comb begin
    if (crit_q) begin
      level_o = TLVL_CRIT;
    end else if (hot_q) begin
      level_o = TLVL_HOT;
    end else if (warm_q) begin
      level_o = TLVL_WARM;
    end else begin
      level_o = TLVL_NORMAL;
    end
  end

  assign avg_o   = avg_q;
  assign valid_o = valid_q;
  assign crit_o  = crit_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_cnt_in_range, k_q != avg_k_i || cnt_q <= cnt_last, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_disabled_level, !$past(en_i) |-> (level_o == TLVL_NORMAL && !valid_o), aon_clk_i,
              aon_rst_ni)
  `ARP_ASSERT(a_crit_evt_rise, crit_evt_o |-> crit_q, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_level_known, level_o, aon_clk_i, aon_rst_ni)

endmodule
