// Formal wrapper of the wake-up timer (arp_wkup_timer), also run in simulation.
// Function : properties of the specification's wake-up timer section ("Timestamp" and
//            "Comparators", rules 1 to 4) against a model of the ports: a 64-bit reference
//            counter T (0 in the first cycle after reset, plus one in every cycle, modulo 2^64),
//            the previous cycle's count TP, and per comparator the hit of rule 1 from TP and the
//            comparator's registers at cfg_i. Every input is free (register values may change in
//            any cycle).
// Latency  : the timestamp pair is checked in its own cycle; match, late and wake pulses in the
//            cycle after the model's hit; the update port in the hit's cycle.
// Handshake: none.
// FV_DEPOSIT (cover_deep task only): the first cycle is not a reset but a deposit of the counter
//            flops (as the unit bench's deposit), so that covers can reach the low half's carry.
module fv_wkup_timer
  import arp_pkg::*;
#(
    parameter int unsigned NUM_WKUP_CMP = 2,
    parameter int unsigned NUM_PD       = 3
) (
    // Clock and reset
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Comparator registers and domain attributes
    input  arp_wkup_cfg_t [NUM_WKUP_CMP-1:0] cfg_i,
    input  logic          [      NUM_PD-1:0] pd_ns_i,
    // Unit outputs
    output arp_wkup_upd_t [NUM_WKUP_CMP-1:0] upd_o,
    output logic          [ WKUP_HALF_W-1:0] ts_lo_o,
    output logic          [ WKUP_HALF_W-1:0] ts_hi_o,
    output logic          [NUM_WKUP_CMP-1:0] wkup_match_o,
    output logic          [NUM_WKUP_CMP-1:0] late_o,
    output logic          [      NUM_PD-1:0] wake_o
);

  `include "fv_prop.svh"

arp_wkup_timer #(
      .NUM_WKUP_CMP(NUM_WKUP_CMP),
      .NUM_PD      (NUM_PD)
  ) u_dut (
      .aon_clk_i   (clk_i),
      .aon_rst_ni  (rst_ni),
      .cfg_i       (cfg_i),
      .upd_o       (upd_o),
      .ts_lo_o     (ts_lo_o),
      .ts_hi_o     (ts_hi_o),
      .pd_ns_i     (pd_ns_i),
      .wkup_match_o(wkup_match_o),
      .late_o      (late_o),
      .wake_o      (wake_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Model: reference counter, previous count, hits of rule 1 and the pulses of rule 2
  // ----------------------------------------------------------------------------------------------
  logic [WKUP_TS_W-1:0] t_q;  // T of this cycle
  logic [WKUP_TS_W-1:0] tp_q;  // T of the previous cycle (0 in the first cycle after reset)
  logic [NUM_WKUP_CMP-1:0] hit;
  logic [NUM_WKUP_CMP-1:0] after;  // TP above the value
  logic [NUM_WKUP_CMP-1:0] m_match_q;
  logic [NUM_WKUP_CMP-1:0] m_late_q;
  logic [NUM_PD-1:0] m_wake;
  logic [NUM_PD-1:0] m_wake_q;
  logic [NUM_WKUP_CMP-1:0][WKUP_TS_W-1:0] adv_val;  // V + max(I, 1), 64 bits

  always_comb begin : p_model
    m_wake = '0;
    for (int unsigned j = 0; j < NUM_WKUP_CMP; j++) begin
      hit[j] = cfg_i[j].en && (tp_q >= cfg_i[j].val);
      after[j] = tp_q > cfg_i[j].val;
      adv_val[j] = cfg_i[j].val +
          WKUP_TS_W'((cfg_i[j].ival == '0) ? WKUP_IVAL_W'(1) : cfg_i[j].ival);
      for (int unsigned d = 0; d < NUM_PD; d++) begin
        if (hit[j] && cfg_i[j].mask[d] && (!cfg_i[j].ns || pd_ns_i[d])) m_wake[d] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_q       <= '0;
      tp_q      <= '0;
      m_match_q <= '0;
      m_late_q  <= '0;
      m_wake_q  <= '0;
    end else begin
      t_q       <= t_q + 1'b1;
      tp_q      <= t_q;
      m_match_q <= hit;
      m_late_q  <= hit & after;
      m_wake_q  <= m_wake;
    end
  end

`ifdef FV_DEPOSIT
  // The deposit: out of reset in the first cycle, the counter flops in a state the count reaches
  // (the low half not zero, so no carry pending, and the previous low half one below it), and
  // the model's counts and pulses equal to them.
  logic fv_first_q = 1'b1;
  logic deposit_ok;

  always_ff @(posedge clk_i) fv_first_q <= 1'b0;

  assign deposit_ok = rst_ni && (u_dut.lo_q != '0) && !u_dut.c_q &&
      (u_dut.lo_p_q == u_dut.lo_q - 1'b1) && (t_q == {u_dut.hi_q, u_dut.lo_q}) &&
      (tp_q == {u_dut.hi_q, u_dut.lo_p_q}) && (m_match_q == wkup_match_o) &&
      (m_late_q == late_o) && (m_wake_q == wake_o);

  m_deposit :
  assume property (@(posedge clk_i) (!fv_first_q || deposit_ok));
`else
  `FV_RESET_FIRST(clk_i, rst_ni)
`endif

  // ----------------------------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------------------------
  // The split timestamp is the reference count in every cycle
  `FV_ASSERT(p_ts, {ts_hi_o, ts_lo_o} == t_q, clk_i, rst_ni)
  // Rule 2: match, late and wake pulses in the cycle after a hit, and only then
  `FV_ASSERT(p_match, wkup_match_o == m_match_q, clk_i, rst_ni)
  `FV_ASSERT(p_late, late_o == m_late_q, clk_i, rst_ni)
  `FV_ASSERT(p_wake, wake_o == m_wake_q, clk_i, rst_ni)

  // Rules 3 and 4: a one-shot hit clears the enable, a periodic hit advances the value
  logic [NUM_WKUP_CMP-1:0] upd_ok;

  always_comb begin : p_upd_ok
    for (int unsigned j = 0; j < NUM_WKUP_CMP; j++) begin
      upd_ok[j] = (upd_o[j].en_clr == (hit[j] && !cfg_i[j].periodic)) &&
          (upd_o[j].adv == (hit[j] && cfg_i[j].periodic)) &&
          (!upd_o[j].adv || (upd_o[j].val == adv_val[j]));
    end
  end

  `FV_ASSERT(p_upd, upd_ok == '1, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Proof lemma: the compare's previous timestamp is the model's (names the unit's registers)
  // ----------------------------------------------------------------------------------------------
  `FV_ASSERT(l_tp, {u_dut.hi_q, u_dut.lo_p_q} == tp_q, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Covers
  // ----------------------------------------------------------------------------------------------
  logic [NUM_WKUP_CMP-1:0] c_masked;  // a hit whose mask names a domain the attribute drops

  always_comb begin : p_cov
    for (int unsigned j = 0; j < NUM_WKUP_CMP; j++) begin
      c_masked[j] = hit[j] && ((cfg_i[j].mask[NUM_PD-1:0] & ~m_wake) != '0);
    end
  end

`ifdef FV_DEPOSIT
  // The low half's carry: the cycle after it wrapped (the high half taking the registered
  // carry), the compare across it, and the wrap of the whole count
  `FV_COVER(c_carry, (ts_lo_o == '0) && u_dut.c_q && (ts_hi_o != '0), clk_i, rst_ni)
  `FV_COVER(c_hit_at_carry, |hit && u_dut.c_q && (tp_q[WKUP_HALF_W-1:0] == '1), clk_i, rst_ni)
  `FV_COVER(c_wrap, t_q == '0, clk_i, rst_ni)
`else
  `FV_COVER(c_oneshot, upd_o[0].en_clr && !after[0], clk_i, rst_ni)
  `FV_COVER(c_periodic_late, upd_o[0].adv && after[0] && wkup_match_o[0], clk_i, rst_ni)
  `FV_COVER(c_two_match, &wkup_match_o, clk_i, rst_ni)
  `FV_COVER(c_wake_masked, |c_masked && |m_wake, clk_i, rst_ni)
  `FV_COVER(c_ts_5, t_q == WKUP_TS_W'(5), clk_i, rst_ni)
`endif

endmodule
