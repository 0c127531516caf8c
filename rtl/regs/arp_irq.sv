// Interrupt block (aon_clk): pending bits per source and instance, the secure and non-secure
// banks of IRQ_RAW, IRQ_EN and IRQ_STATUS, and the two interrupt lines.
// Function : an event pulse of source k, instance i sets pending bit (k, i); the bank of a pending
//            bit is the attribute of its instance (ns_i), so an attribute change moves the bit
//            to the other bank and line in the cycle the attribute changes, never lost and never
//            in both. IRQ_RAW of a bank, bit k: OR of source k's pending bits of that bank; a
//            write-one-to-clear of a bank clears only that bank's pending bits of the source (an
//            event in the same cycle wins). IRQ_EN: one register per bank, written whole (byte
//            enables already merged) holding only the sources served (SRC_IMPL); the non-secure
//            bank holds only the sources in NS_SRC.
//            IRQ_STATUS of a bank = its IRQ_RAW & its IRQ_EN.
// Latency  : a pending bit is set one cycle after its event; irq_s_o and irq_ns_o are flops
//            loaded from the next-state pending bits, enables and attributes (ns_next_i), so each
//            rises in the cycle the IRQ_RAW bit of its bank appears and always equals
//            OR(IRQ_STATUS) of its bank.
// Handshake: evt_i, clr_s_i, clr_ns_i, en_s_we_i and en_ns_we_i are single-cycle strobes.
module arp_irq #(
    parameter int unsigned                           NUM_SRC   = 16,
    parameter int unsigned                           INST_W    = 32,  // instances per source
    parameter logic        [NUM_SRC-1:0][INST_W-1:0] INST_MASK = '1,  // instances that exist
    parameter logic        [NUM_SRC-1:0]             NS_SRC    = '1,  // sources with an NS bank
    parameter logic        [NUM_SRC-1:0]             SRC_IMPL  = '1   // sources served (stored)
) (
    // Always-on clock and reset
    input  logic                           aon_clk_i,
    input  logic                           aon_rst_ni,
    // Source events by instance (single-cycle pulses)
    input  logic [NUM_SRC-1:0][INST_W-1:0] evt_i,
    // Attribute of each instance (1: non-secure) in effect, and at the end of this cycle
    input  logic [NUM_SRC-1:0][INST_W-1:0] ns_i,
    input  logic [NUM_SRC-1:0][INST_W-1:0] ns_next_i,
    // Register writes: IRQ_RAW write-one-to-clear masks per bank, IRQ_EN new value and strobes
    input  logic [NUM_SRC-1:0]             clr_s_i,
    input  logic [NUM_SRC-1:0]             clr_ns_i,
    input  logic                           en_s_we_i,
    input  logic                           en_ns_we_i,
    input  logic [NUM_SRC-1:0]             en_i,
    // Register values of both banks
    output logic [NUM_SRC-1:0]             raw_s_o,
    output logic [NUM_SRC-1:0]             raw_ns_o,
    output logic [NUM_SRC-1:0]             en_s_o,
    output logic [NUM_SRC-1:0]             en_ns_o,
    output logic [NUM_SRC-1:0]             status_s_o,
    output logic [NUM_SRC-1:0]             status_ns_o,
    // Interrupt lines (level, from flops)
    output logic                           irq_s_o,
    output logic                           irq_ns_o
);

  `include "arp_assert.svh"

  if (NUM_SRC < 1 || NUM_SRC > 32) begin : g_chk_num_src
    $error("arp_irq: NUM_SRC must be 1 to 32");
  end
  if (INST_W < 1 || INST_W > 32) begin : g_chk_inst_w
    $error("arp_irq: INST_W must be 1 to 32");
  end

  logic [NUM_SRC-1:0][INST_W-1:0] pend_q;
  logic [NUM_SRC-1:0][INST_W-1:0] pend_d;
  logic [NUM_SRC-1:0]             en_s_q;
  logic [NUM_SRC-1:0]             en_s_d;
  logic [NUM_SRC-1:0]             en_ns_q;
  logic [NUM_SRC-1:0]             en_ns_d;
  logic [NUM_SRC-1:0]             raw_s_d;  // banks of the next-state pending bits
  logic [NUM_SRC-1:0]             raw_ns_d;
  logic                           irq_s_q;
  logic                           irq_s_d;
  logic                           irq_ns_q;
  logic                           irq_ns_d;

  // ----------------------------------------------------------------------------------------------
  // Pending bits: a clear takes the bank's instances by the attribute in effect
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_pend_next
    for (int unsigned k = 0; k < NUM_SRC; k++) begin
      logic [INST_W-1:0] clr;
      clr       = ({INST_W{clr_s_i[k]}} & ~ns_i[k]) | ({INST_W{clr_ns_i[k]}} & ns_i[k]);
      pend_d[k] = ((pend_q[k] & ~clr) | evt_i[k]) & INST_MASK[k];
    end
  end

  always_comb begin : p_en_next
    en_s_d  = (en_s_we_i ? en_i : en_s_q) & SRC_IMPL;
    en_ns_d = (en_ns_we_i ? en_i : en_ns_q) & NS_SRC & SRC_IMPL;
  end

  // ----------------------------------------------------------------------------------------------
  // Banks and lines
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_banks
    for (int unsigned k = 0; k < NUM_SRC; k++) begin
      raw_s_o[k]  = |(pend_q[k] & ~ns_i[k]);
      raw_ns_o[k] = |(pend_q[k] & ns_i[k]) && NS_SRC[k];
      raw_s_d[k]  = |(pend_d[k] & ~ns_next_i[k]);
      raw_ns_d[k] = |(pend_d[k] & ns_next_i[k]) && NS_SRC[k];
    end
  end

  always_comb begin : p_irq_next
    irq_s_d  = |(raw_s_d & en_s_d);
    irq_ns_d = |(raw_ns_d & en_ns_d);
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      pend_q   <= '0;
      en_s_q   <= '0;
      en_ns_q  <= '0;
      irq_s_q  <= 1'b0;
      irq_ns_q <= 1'b0;
    end else begin
      pend_q   <= pend_d;
      en_s_q   <= en_s_d;
      en_ns_q  <= en_ns_d;
      irq_s_q  <= irq_s_d;
      irq_ns_q <= irq_ns_d;
    end
  end

  assign en_s_o      = en_s_q;
  assign en_ns_o     = en_ns_q;
  assign status_s_o  = raw_s_o & en_s_q;
  assign status_ns_o = raw_ns_o & en_ns_q;
  assign irq_s_o     = irq_s_q;
  assign irq_ns_o    = irq_ns_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // Each line is the OR of its bank's status in every cycle (also across an attribute change)
  `ARP_ASSERT_EXPR(a_irq_s_level, irq_s_q == |(raw_s_o & en_s_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_irq_ns_level, irq_ns_q == |(raw_ns_o & en_ns_q), aon_clk_i, aon_rst_ni)
  // An event sets its pending bit, and only a clear of the pending bit's own bank removes it
  `ARP_ASSERT(a_evt_sets_pend, |evt_i |=> ((pend_q & $past(evt_i & INST_MASK)) == $past
                               (evt_i & INST_MASK)), aon_clk_i, aon_rst_ni)
  // The attribute of a source with no non-secure bank never marks an instance non-secure
  for (genvar k = 0; k < NUM_SRC; k++) begin : g_chk_src
    if (!NS_SRC[k]) begin : g_secure_only
      `ARP_ASSERT_EXPR(a_secure_only, (ns_i[k] == '0) && (ns_next_i[k] == '0), aon_clk_i,
                       aon_rst_ni)
    end
  end
  `ARP_ASSERT_KNOWN(a_irq_known, {irq_s_o, irq_ns_o}, aon_clk_i, aon_rst_ni)

endmodule
