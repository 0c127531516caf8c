// Formal wrapper of the energy counters (arp_energy_acc), also run in simulation.
// Function : properties of the specification's energy unit section ("Cycle behaviour of the
//            counters", rule 7, and the counters' split form of its microarchitecture) against a
//            model of the ports: per domain a 48-bit saturating reference counter E and its
//            saturation flag S. The split form (sat, carry, hi, lo) is read as the specification
//            gives it: saturated when sat is set or hi is all ones with the carry set (the value
//            then 2^48 - 1), otherwise (hi + carry) x 2^24 + lo. Every input is free.
// Latency  : the weight of cycle t and a clear of cycle t are checked in the value of cycle t + 1.
// Handshake: none.
// FV_DEPOSIT (cover_deep task only): the first cycle is not a reset but a deposit of the counter
//            flops (any value, no carry pending, not saturated), so that covers reach saturation.
module fv_energy_acc
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD = 2
) (
    // Clock and reset
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Present weights and clear strobes
    input  logic        [NUM_PD-1:0][EN_PW_W-1:0] pw_i,
    input  logic        [NUM_PD-1:0]              clr_i,
    // Counters (split form)
    output arp_en_cnt_t [NUM_PD-1:0]              cnt_o
);

  `include "fv_prop.svh"

  localparam logic [EN_CNT_W-1:0] E_MAX = '1;

  arp_energy_acc #(
      .NUM_PD(NUM_PD)
  ) u_dut (
      .aon_clk_i (clk_i),
      .aon_rst_ni(rst_ni),
      .pw_i      (pw_i),
      .clr_i     (clr_i),
      .cnt_o     (cnt_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Model: rule 7 per domain
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0][EN_CNT_W-1:0] e_q;
  logic [NUM_PD-1:0]               s_q;
  logic [NUM_PD-1:0][  EN_CNT_W:0] sum;  // E + pw, 49 bits

  always_comb begin : p_sum
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      sum[d] = {1'b0, e_q[d]} + (EN_CNT_W + 1)'(pw_i[d]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_q <= '0;
      s_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NUM_PD; d++) begin
        if (clr_i[d]) begin
          e_q[d] <= '0;
          s_q[d] <= 1'b0;
        end else begin
          e_q[d] <= sum[d][EN_CNT_W] ? E_MAX : sum[d][EN_CNT_W-1:0];
          s_q[d] <= s_q[d] || sum[d][EN_CNT_W];
        end
      end
    end
  end

  // ----------------------------------------------------------------------------------------------
  // The split form read as the specification gives it
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0]               v_sat;
  logic [NUM_PD-1:0][EN_CNT_W-1:0] v_val;
  logic [NUM_PD-1:0]               ok;
  logic [NUM_PD-1:0]               ok_fn;  // the package's read form agrees

  always_comb begin : p_view
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      logic [EN_HALF_W:0] hi_c;  // hi + carry, 25 bits
      hi_c     = {1'b0, cnt_o[d].hi} + (EN_HALF_W + 1)'(cnt_o[d].carry);
      v_sat[d] = cnt_o[d].sat || hi_c[EN_HALF_W];
      v_val[d] = v_sat[d] ? E_MAX : {hi_c[EN_HALF_W-1:0], cnt_o[d].lo};
      ok[d]    = (v_sat[d] == s_q[d]) && (v_val[d] == e_q[d]);
      ok_fn[d] = arp_en_cnt_val(cnt_o[d]) == {v_sat[d], v_val[d]};
    end
  end

`ifdef FV_DEPOSIT
  logic              fv_first_q = 1'b1;
  logic [NUM_PD-1:0] dep_ok;

  always_ff @(posedge clk_i) fv_first_q <= 1'b0;

  always_comb begin : p_deposit
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      dep_ok[d] = !cnt_o[d].sat && !cnt_o[d].carry && !s_q[d] &&
          (e_q[d] == {cnt_o[d].hi, cnt_o[d].lo});
    end
  end

  // The unit's checker registers start with no previous cycle, as after a reset
  m_deposit :
  assume property (@(posedge clk_i) (!fv_first_q || (rst_ni && (dep_ok == '1) &&
      !u_dut.g_chk[0].past_q && !u_dut.g_chk[1].past_q)));
`else
  `FV_RESET_FIRST(clk_i, rst_ni)
`endif

  // ----------------------------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------------------------
  // The split form equals the saturating reference counter and its flag in every cycle
  `FV_ASSERT(p_cnt, ok == '1, clk_i, rst_ni)
  `FV_ASSERT(p_cnt_fn, ok_fn == '1, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Covers
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0] pw_q;  // a weight was added in the previous cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pw_q <= '0;
    else for (int unsigned d = 0; d < NUM_PD; d++) pw_q[d] <= (pw_i[d] != '0) && !clr_i[d];
  end

`ifdef FV_DEPOSIT
  // Saturation seen from the pending carry, held, and cleared
  `FV_COVER(c_sat_carry, cnt_o[0].carry && (&cnt_o[0].hi) && !cnt_o[0].sat, clk_i, rst_ni)
  `FV_COVER(c_sat_held, cnt_o[0].sat && s_q[0] && pw_q[0], clk_i, rst_ni)
  `FV_COVER(c_sat_clear, clr_i[1] && s_q[1], clk_i, rst_ni)
  `FV_COVER(c_sat_both, s_q == '1, clk_i, rst_ni)
`else
  // A carry into the high half, a count above the low half, a clear with a carry pending
  `FV_COVER(c_carry, cnt_o[0].carry && (e_q[0] > EN_CNT_W'(1 << EN_HALF_W)), clk_i, rst_ni)
  `FV_COVER(c_clr_carry, clr_i[1] && cnt_o[1].carry, clk_i, rst_ni)
  `FV_COVER(c_two_carry, (cnt_o[0].hi >= EN_HALF_W'(2)) && !cnt_o[0].carry, clk_i, rst_ni)
`endif

endmodule
