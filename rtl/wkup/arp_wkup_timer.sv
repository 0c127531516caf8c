// Wake-up timer: free-running 64-bit timestamp and NUM_WKUP_CMP comparators.
// Function : counts aon_clk cycles from reset in a split timestamp (32-bit halves, the carry of
//            the low half registered and taken by the high half a cycle later); each enabled
//            comparator hits when the previous cycle's timestamp is at or above its value, which
//            clears its enable (one-shot) or advances its value by the interval (periodic), and
//            gives a match pulse, a late flag (the timestamp had passed the value) and a wake
//            pulse for every power domain of its mask that its attribute may wake.
// Latency  : the hit is in the cycle after the timestamp reaches the value (the compare uses the
//            previous cycle's timestamp, which needs no adder); wkup_match_o, late_o, wake_o pulse
//            in the cycle after the hit. upd_o is combinational in the hit's cycle, for the
//            register file's update at the same edge. ts_lo_o / ts_hi_o are this cycle's value.
// Handshake: none; wkup_match_o, late_o and wake_o are one-cycle pulses (flops).
module arp_wkup_timer
  import arp_pkg::*;
#(
    parameter int unsigned NUM_WKUP_CMP = 2,
    parameter int unsigned NUM_PD       = 3
) (
    // Always-on clock and reset
    input  logic                             aon_clk_i,
    input  logic                             aon_rst_ni,
    // Register file: comparator registers in, hardware updates out
    input  arp_wkup_cfg_t [NUM_WKUP_CMP-1:0] cfg_i,
    output arp_wkup_upd_t [NUM_WKUP_CMP-1:0] upd_o,
    // Timestamp of this cycle (low word and the true high word) for the register file's reads
    output logic          [ WKUP_HALF_W-1:0] ts_lo_o,
    output logic          [ WKUP_HALF_W-1:0] ts_hi_o,
    // Security split: attribute of each power domain (1: non-secure)
    input  logic          [      NUM_PD-1:0] pd_ns_i,
    // Match, late and wake pulses
    output logic          [NUM_WKUP_CMP-1:0] wkup_match_o,
    output logic          [NUM_WKUP_CMP-1:0] late_o,
    output logic          [      NUM_PD-1:0] wake_o
);

  `include "arp_assert.svh"

  if (NUM_WKUP_CMP < 1 || NUM_WKUP_CMP > MAX_WKUP_CMP) begin : g_chk_num_cmp
    $error("arp_wkup_timer: NUM_WKUP_CMP out of range");
  end
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_wkup_timer: NUM_PD out of range");
  end

  localparam int unsigned HW = WKUP_HALF_W;

  // ----------------------------------------------------------------------------------------------
  // Split timestamp: T = (hi + c) * 2^32 + lo in every cycle
  // ----------------------------------------------------------------------------------------------
  logic [HW-1:0] lo_q;
  logic [HW-1:0] hi_q;
  logic [HW-1:0] hi_d;  // hi + c: the next high half, and the true high word of this cycle
  logic          c_q;  // carry of the low half, taken by the high half in the next cycle
  logic [HW-1:0] lo_p_q;  // the low half of the previous cycle

  assign hi_d = hi_q + HW'(c_q);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      lo_q   <= '0;
      c_q    <= 1'b0;
      hi_q   <= '0;
      lo_p_q <= '0;
    end else begin
      lo_q   <= lo_q + 1'b1;
      c_q    <= &lo_q;
      hi_q   <= hi_d;
      lo_p_q <= lo_q;
    end
  end

  assign ts_lo_o = lo_q;
  assign ts_hi_o = hi_d;

  // The previous cycle's timestamp: hi of this cycle is hi + c of the previous one, its true high
  // word, so {hi, lo delayed} is exact with no adder in front of the comparators.
  logic [WKUP_TS_W-1:0] tp;

  assign tp = {hi_q, lo_p_q};

  // ----------------------------------------------------------------------------------------------
  // Comparators
  // ----------------------------------------------------------------------------------------------
  logic [NUM_WKUP_CMP-1:0]             hit;
  logic [NUM_WKUP_CMP-1:0]             past;  // the compared timestamp is above the value
  logic [NUM_WKUP_CMP-1:0][NUM_PD-1:0] wmask;  // effective wake mask

  for (genvar j = 0; j < NUM_WKUP_CMP; j++) begin : g_cmp
    logic [WKUP_IVAL_W-1:0] step;  // max(interval, 1)
    logic [           HW:0] lo_sum;  // low word plus the step, with its carry
    logic [         HW-1:0] hi_inc;  // high word plus one (carry select)

    assign hit[j]          = cfg_i[j].en && (tp >= cfg_i[j].val);
    assign past[j]         = (tp != cfg_i[j].val);
    assign step            = (cfg_i[j].ival == '0) ? WKUP_IVAL_W'(1) : cfg_i[j].ival;
    assign lo_sum          = {1'b0, cfg_i[j].val[HW-1:0]} + {1'b0, step};
    assign hi_inc          = cfg_i[j].val[WKUP_TS_W-1:HW] + 1'b1;
    // A non-secure comparator wakes only non-secure domains
    assign wmask[j]        = cfg_i[j].mask[NUM_PD-1:0] & (cfg_i[j].ns ? pd_ns_i : '1);

    assign upd_o[j].en_clr = hit[j] && !cfg_i[j].periodic;
    assign upd_o[j].adv    = hit[j] && cfg_i[j].periodic;
    assign upd_o[j].val    = {lo_sum[HW] ? hi_inc : cfg_i[j].val[WKUP_TS_W-1:HW], lo_sum[HW-1:0]};
  end

  // ----------------------------------------------------------------------------------------------
  // Match, late and wake flops
  // ----------------------------------------------------------------------------------------------
  logic [NUM_WKUP_CMP-1:0] match_q;
  logic [NUM_WKUP_CMP-1:0] late_q;
  logic [      NUM_PD-1:0] wake_d;
  logic [      NUM_PD-1:0] wake_q;

  always_comb begin : p_wake
    wake_d = '0;
    for (int unsigned j = 0; j < NUM_WKUP_CMP; j++) begin
      if (hit[j]) wake_d = wake_d | wmask[j];
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      match_q <= '0;
      late_q  <= '0;
      wake_q  <= '0;
    end else begin
      match_q <= hit;
      late_q  <= hit & past;
      wake_q  <= wake_d;
    end
  end

  assign wkup_match_o = match_q;
  assign late_o       = late_q;
  assign wake_o       = wake_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions and cover points
  // ----------------------------------------------------------------------------------------------
`ifdef ARP_CHECKERS
  logic [WKUP_TS_W-1:0] ts_now;  // the timestamp of this cycle

  assign ts_now = {ts_hi_o, ts_lo_o};

  // The timestamp moves by one each cycle and the compare sees the previous cycle's value.
  `ARP_ASSERT(a_ts_step, 1'b1 |=> (ts_now == $past(ts_now) + 1'b1), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_tp_prev, 1'b1 |=> (tp == $past(ts_now)), aon_clk_i, aon_rst_ni)
`endif
  for (genvar j = 0; j < NUM_WKUP_CMP; j++) begin : g_chk_cmp
    // A match follows a hit of an enabled comparator at or past its value.
    `ARP_ASSERT(a_match_hit, match_q[j] |-> $past(cfg_i[j].en && (tp >= cfg_i[j].val)), aon_clk_i,
                aon_rst_ni)
    `ARP_ASSERT_EXPR(a_upd_one, !(upd_o[j].en_clr && upd_o[j].adv), aon_clk_i, aon_rst_ni)
    // A periodic advance moves the value by the interval (0 as 1), modulo 2^64.
    `ARP_ASSERT_EXPR(a_adv_step,
                     !upd_o[j].adv || ((upd_o[j].val - cfg_i[j].val) ==
                     WKUP_TS_W'((cfg_i[j].ival == '0) ? 1 : cfg_i[j].ival)),
                     aon_clk_i, aon_rst_ni)
    // A non-secure comparator never wakes a secure domain.
    `ARP_ASSERT_EXPR(a_ns_mask, !cfg_i[j].ns || ((wmask[j] & ~pd_ns_i) == '0), aon_clk_i,
                     aon_rst_ni)
  end
  // A wake pulse only for a domain some hitting comparator's effective mask names.
  `ARP_ASSERT(a_wake_src, |wake_q |-> ((wake_q & ~$past(wake_d)) == '0) && $past(|hit), aon_clk_i,
              aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {wkup_match_o, late_o, wake_o, upd_o, ts_lo_o, ts_hi_o},
                    aon_clk_i, aon_rst_ni)

`ifdef ARP_CHECKERS
  logic [NUM_WKUP_CMP-1:0] c_masked;  // a mask bit the attribute drops at a hit
  logic [NUM_WKUP_CMP-1:0] c_adv;  // a periodic hit

  for (genvar j = 0; j < NUM_WKUP_CMP; j++) begin : g_cov
    assign c_masked[j] = hit[j] && ((cfg_i[j].mask[NUM_PD-1:0] & ~wmask[j]) != '0);
    assign c_adv[j]    = upd_o[j].adv;
  end

  `ARP_COVER(c_oneshot, |(hit & ~c_adv), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_periodic, |c_adv, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_late, |(hit & past), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_catch_up, |(hit & match_q & c_adv), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_two_match, !`ARP_ONEHOT0(hit), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_wake_masked, |c_masked, aon_clk_i, aon_rst_ni)
`endif

endmodule
