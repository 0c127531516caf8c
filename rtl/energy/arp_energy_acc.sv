// Energy counters of the energy unit, one per power domain.
// Function : adds the domain's present weight in every aon_clk cycle to a 48-bit counter that
//            saturates at 2^48 - 1 with a flag, cleared by command. The counter is split at bit
//            24: the low half adds the weight and registers its carry, the high half adds that
//            carry in the next cycle, so the value is (hi + carry) * 2^24 + lo at all times
//            (arp_en_cnt_val forms it for reads). The saturation is seen in the first cycle in
//            which hi is all ones with the carry set, which is the first cycle whose true sum
//            exceeds 2^48 - 1; the counter then holds all ones until cleared.
// Latency  : the weight of cycle t is in the value of cycle t + 1; a clear in cycle t gives 0 in
//            cycle t + 1 (the weight of cycle t is not counted).
// Handshake: clr_i is a one-cycle strobe per domain.
module arp_energy_acc
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD = 3
) (
    // Always-on clock and reset
    input  logic                                  aon_clk_i,
    input  logic                                  aon_rst_ni,
    // Present weights and clear strobes
    input  logic        [NUM_PD-1:0][EN_PW_W-1:0] pw_i,
    input  logic        [NUM_PD-1:0]              clr_i,
    // Counters (split form, for the read path)
    output arp_en_cnt_t [NUM_PD-1:0]              cnt_o
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_energy_acc: NUM_PD out of range");
  end
  if (EN_PW_W > EN_HALF_W || 2 * EN_HALF_W != EN_CNT_W) begin : g_chk_widths
    $error("arp_energy_acc: the present weight must fit the counter's low half");
  end

  arp_en_cnt_t [NUM_PD-1:0] cnt_q;

  for (genvar d = 0; d < NUM_PD; d++) begin : g_cnt
    logic                        sat_now;  // the value of this cycle is saturated
    logic                        upd;  // the counter changes at the end of this cycle
    logic        [  EN_HALF_W:0] lo_sum;  // low half plus the weight, with its carry
    logic        [EN_HALF_W-1:0] hi_sum;
    arp_en_cnt_t                 cnt_d;

    assign sat_now = cnt_q[d].sat || (cnt_q[d].carry && (&cnt_q[d].hi));
    assign lo_sum  = {1'b0, cnt_q[d].lo} + (EN_HALF_W + 1)'(pw_i[d]);
    assign hi_sum  = cnt_q[d].hi + EN_HALF_W'(cnt_q[d].carry);

    always_comb begin : p_next
      if (clr_i[d]) begin
        cnt_d = '0;
      end else if (sat_now) begin
        cnt_d = '{sat: 1'b1, carry: 1'b0, hi: '1, lo: '1};
      end else begin
        cnt_d = '{sat: 1'b0, carry: lo_sum[EN_HALF_W], hi: hi_sum, lo: lo_sum[EN_HALF_W-1:0]};
      end
    end

    // The counter holds while saturated (after the first cycle) or when nothing is added.
    assign upd = clr_i[d] || (sat_now && !cnt_q[d].sat) ||
        (!sat_now && ((|pw_i[d]) || cnt_q[d].carry));

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        cnt_q[d] <= '0;
      end else if (upd) begin
        cnt_q[d] <= cnt_d;
      end
    end
  end

  assign cnt_o = cnt_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions and cover points
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_KNOWN(a_known_out, cnt_o, aon_clk_i, aon_rst_ni)

`ifdef ARP_CHECKERS
  // Checks against the previous cycle's value, weight and clear, held in checker registers.
  for (genvar d = 0; d < NUM_PD; d++) begin : g_chk
    logic [ EN_CNT_W:0] val;  // {saturated, value}
    logic [ EN_CNT_W:0] val_q;
    logic [EN_PW_W-1:0] pw_q;
    logic               clr_q;
    logic               past_q;  // the registers hold a previous cycle out of reset

    assign val = arp_en_cnt_val(cnt_q[d]);

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        val_q  <= '0;
        pw_q   <= '0;
        clr_q  <= 1'b0;
        past_q <= 1'b0;
      end else begin
        val_q  <= val;
        pw_q   <= pw_i[d];
        clr_q  <= clr_i[d];
        past_q <= 1'b1;
      end
    end

    // The value grows by exactly the weight of the cycle before, or saturates, or is cleared; a
    // saturated counter holds all ones until cleared.
    `ARP_ASSERT_EXPR(a_add,
                     !past_q || clr_q || val_q[EN_CNT_W] || val[EN_CNT_W] ||
                     (val[EN_CNT_W-1:0] == val_q[EN_CNT_W-1:0] + EN_CNT_W'(pw_q)),
                     aon_clk_i, aon_rst_ni)
    `ARP_ASSERT_EXPR(a_clr, !past_q || !clr_q || (val == '0), aon_clk_i, aon_rst_ni)
    `ARP_ASSERT_EXPR(a_sat_hold,
                     !past_q || clr_q || !val_q[EN_CNT_W] || (val == {1'b1, {EN_CNT_W{1'b1}}}),
                     aon_clk_i, aon_rst_ni)
  end
`endif

`ifdef ARP_CHECKERS
  logic [NUM_PD-1:0] c_sat_any;

  for (genvar d = 0; d < NUM_PD; d++) begin : g_cov
    assign c_sat_any[d] = cnt_q[d].sat;
  end

  `ARP_COVER(c_saturated, |c_sat_any, aon_clk_i, aon_rst_ni)
`endif

endmodule
