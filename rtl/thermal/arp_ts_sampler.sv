// Thermal sensor sampler: one sensor's request/acknowledge handshake, period and timeout.
// Function : while enabled, starts a request when the period counter expires (period cycles from
//            the previous request's start, 0 back to back) and the previous handshake has ended;
//            ts_req_o high until the synchronized acknowledge is seen high, ts_data_i captured in
//            that cycle, then ts_req_o low until the acknowledge is seen low. A phase that waits
//            timeout cycles (non-zero) marks the sensor failed; the request is never withdrawn and
//            a late sample is still used. Disabled: no new request (the current handshake ends),
//            failed clears, samples are dropped.
// Latency  : request start decided in cycle c, ts_req_o high from c+1; acknowledge at the pin,
//            2 to 3 cycles to be seen; sample_vld_o the cycle after it is seen. Timeout limit L on
//            a phase that starts in cycle w: failed_o from w+L if the phase still waits in w+L-1.
// Handshake: ts_req_o / ts_ack_i four-phase (the acknowledge follows the request; ts_data_i is
//            stable while the acknowledge is high).
module arp_ts_sampler
  import arp_pkg::*;
(
    // Clock and reset
    input  logic                        aon_clk_i,
    input  logic                        aon_rst_ni,    // also sampled by assertions
    // Configuration
    input  logic                        en_i,          // sensor enable
    input  arp_ts_timing_t              timing_i,
    // Sample and failure to the filter and status
    output logic                        sample_vld_o,  // one cycle: sample_o is new
    output logic           [TEMP_W-1:0] sample_o,
    output logic                        failed_o,      // level, until disabled
    output logic                        fail_evt_o,    // one cycle: failed_o rises
    // Sensor pins
    output logic                        ts_req_o,
    input  logic                        ts_ack_i,      // asynchronous
    input  logic           [TEMP_W-1:0] ts_data_i      // stable while the acknowledge is high
);

  `include "arp_assert.svh"

  localparam logic [TS_PERIOD_W-1:0] PER_MAX = '1;
  localparam logic [TIMEOUT_W-1:0] WAIT_MAX = '1;

  // Handshake phase
  typedef enum logic [1:0] {
    HS_IDLE = 2'd0,  // request low, acknowledge seen low
    HS_REQ  = 2'd1,  // request high, waiting for the acknowledge high
    HS_REL  = 2'd2   // request low, waiting for the acknowledge low
  } hs_e;

  hs_e                    hs_q;
  hs_e                    hs_d;
  logic                   ack_sync;  // synchronized acknowledge
  logic [TS_PERIOD_W-1:0] per_cnt_q;  // cycles since the last request start (saturating)
  logic [TS_PERIOD_W-1:0] per_cnt_d;
  logic [  TIMEOUT_W-1:0] wait_cnt_q;  // cycles of the current phase before this one
  logic [  TIMEOUT_W-1:0] wait_cnt_d;
  logic                   failed_q;
  logic                   failed_d;
  logic                   fail_evt_q;
  logic                   sample_vld_q;
  logic [     TEMP_W-1:0] sample_q;
  logic                   start;  // a request starts: ts_req_o high from the next cycle
  logic                   capture;  // acknowledge seen high: take the sample
  logic                   waiting;  // a phase waits for the acknowledge to follow the request
  logic                   expired;  // this cycle is the timeout-th of the wait

  // ----------------------------------------------------------------------------------------------
  // Acknowledge synchronizer (the data needs none: it is stable while the acknowledge is high,
  // and the acknowledge is seen only two to three cycles after it rose)
  // ----------------------------------------------------------------------------------------------
  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_ack_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (ts_ack_i),
      .q_o   (ack_sync)
  );

  // ----------------------------------------------------------------------------------------------
  // Period: expired once period cycles have passed since the last start (the next request's start
  // cycle is the period-th after it). Held at its maximum while disabled, so the first request
  // after an enable starts at once.
  // ----------------------------------------------------------------------------------------------
  logic per_done;
  assign per_done = (timing_i.period == '0) || (per_cnt_q >= (timing_i.period - 1'b1));

  always_comb begin
    if (!en_i) begin
      per_cnt_d = PER_MAX;
    end else if (start) begin
      per_cnt_d = '0;
    end else if (per_cnt_q != PER_MAX) begin
      per_cnt_d = per_cnt_q + 1'b1;
    end else begin
      per_cnt_d = per_cnt_q;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Handshake: a new request only after the acknowledge is seen low (also straight from the
  // release phase in the cycle it is seen low)
  // ----------------------------------------------------------------------------------------------
  assign start   = en_i && per_done && !ack_sync && (hs_q == HS_IDLE || hs_q == HS_REL);
  assign capture = (hs_q == HS_REQ) && ack_sync;

  always_comb begin
    hs_d = hs_q;
    unique case (hs_q)
      HS_IDLE: if (start) hs_d = HS_REQ;
      HS_REQ:  if (ack_sync) hs_d = HS_REL;
      HS_REL: begin
        if (start) begin
          hs_d = HS_REQ;
        end else if (!ack_sync) begin
          hs_d = HS_IDLE;
        end
      end
      default: hs_d = HS_IDLE;
    endcase
  end

  // ----------------------------------------------------------------------------------------------
  // Timeout of either phase, and the failed flag (kept until the sensor is disabled)
  // ----------------------------------------------------------------------------------------------
  assign waiting = ((hs_q == HS_REQ) && !ack_sync) || ((hs_q == HS_REL) && ack_sync);
  assign expired = waiting && (timing_i.timeout != '0) && (wait_cnt_q >= (timing_i.timeout - 1'b1));

  always_comb begin
    if (!waiting) begin
      wait_cnt_d = '0;
    end else if (wait_cnt_q != WAIT_MAX) begin
      wait_cnt_d = wait_cnt_q + 1'b1;
    end else begin
      wait_cnt_d = wait_cnt_q;
    end
  end

  assign failed_d = en_i && (failed_q || expired);

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      hs_q         <= HS_IDLE;
      per_cnt_q    <= PER_MAX;
      wait_cnt_q   <= '0;
      failed_q     <= 1'b0;
      fail_evt_q   <= 1'b0;
      sample_vld_q <= 1'b0;
    end else begin
      hs_q         <= hs_d;
      per_cnt_q    <= per_cnt_d;
      wait_cnt_q   <= wait_cnt_d;
      failed_q     <= failed_d;
      fail_evt_q   <= failed_d && !failed_q;
      sample_vld_q <= capture && en_i;
    end
  end

  // Sample register: loaded only in the capture cycle, when the pin data has been stable for at
  // least the synchronizer's two cycles.
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      sample_q <= '0;
    end else if (capture && en_i) begin
      sample_q <= ts_data_i;
    end
  end

  assign ts_req_o     = (hs_q == HS_REQ);
  assign sample_vld_o = sample_vld_q;
  assign sample_o     = sample_q;
  assign failed_o     = failed_q;
  assign fail_evt_o   = fail_evt_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions: four-phase rules at the request
  // ----------------------------------------------------------------------------------------------
  // The request is held until the acknowledge is seen high.
  `ARP_ASSERT(a_req_held, ts_req_o && !ack_sync |=> ts_req_o, aon_clk_i, aon_rst_ni)
  // The request falls once the acknowledge is seen high.
  `ARP_ASSERT(a_req_falls, ts_req_o && ack_sync |=> !ts_req_o, aon_clk_i, aon_rst_ni)
  // No new request while the acknowledge of the previous one is still seen high.
  `ARP_ASSERT(a_no_req_before_ack_low, !ts_req_o && ack_sync |=> !ts_req_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_failed_only_enabled, failed_o |-> $past(en_i), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_req_known, ts_req_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_hs_known, hs_q, aon_clk_i, aon_rst_ni)

endmodule
