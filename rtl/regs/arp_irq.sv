// Interrupt block (aon_clk): IRQ_RAW, IRQ_EN, IRQ_STATUS and the interrupt line.
// Function : a source event pulse sets its IRQ_RAW bit; a write-one-to-clear mask clears bits
//            (an event in the same cycle wins, so no event is lost); IRQ_EN is written whole by the
//            register block (byte enables already merged). IRQ_STATUS = IRQ_RAW & IRQ_EN.
// Latency  : raw_o one cycle after the event; irq_o is a flop loaded from the next-state values,
//            so it rises in the same cycle as the IRQ_RAW bit that causes it and always equals
//            OR(raw_o & en_o).
// Handshake: evt_i, raw_clr_i and en_we_i are single-cycle strobes.
module arp_irq #(
    parameter int unsigned NUM_SRC = 11
) (
    // Always-on clock and reset
    input  logic               aon_clk_i,
    input  logic               aon_rst_ni,
    // Source events (single-cycle pulses)
    input  logic [NUM_SRC-1:0] evt_i,
    // Register writes: IRQ_RAW write-one-to-clear mask, IRQ_EN new value with its strobe
    input  logic [NUM_SRC-1:0] raw_clr_i,
    input  logic               en_we_i,
    input  logic [NUM_SRC-1:0] en_i,
    // Register values
    output logic [NUM_SRC-1:0] raw_o,
    output logic [NUM_SRC-1:0] en_o,
    output logic [NUM_SRC-1:0] status_o,
    // Interrupt line (level, from a flop)
    output logic               irq_o
);

  `include "arp_assert.svh"

  if (NUM_SRC < 1 || NUM_SRC > 32) begin : g_chk_num_src
    $error("arp_irq: NUM_SRC must be 1 to 32");
  end

  logic [NUM_SRC-1:0] raw_q;
  logic [NUM_SRC-1:0] raw_d;
  logic [NUM_SRC-1:0] en_q;
  logic [NUM_SRC-1:0] en_d;
  logic               irq_q;
  logic               irq_d;

  always_comb begin : p_raw_next
    raw_d = (raw_q & ~raw_clr_i) | evt_i;
  end

  always_comb begin : p_en_next
    en_d = en_we_i ? en_i : en_q;
  end

  always_comb begin : p_irq_next
    irq_d = |(raw_d & en_d);
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      raw_q <= '0;
      en_q  <= '0;
      irq_q <= 1'b0;
    end else begin
      raw_q <= raw_d;
      en_q  <= en_d;
      irq_q <= irq_d;
    end
  end

  assign raw_o    = raw_q;
  assign en_o     = en_q;
  assign status_o = raw_q & en_q;
  assign irq_o    = irq_q;

  `ARP_ASSERT_EXPR(a_irq_level, irq_q == |(raw_q & en_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_evt_sets_raw, |evt_i |=> ((raw_q & $past(evt_i)) == $past(evt_i)), aon_clk_i,
              aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_irq_known, irq_o, aon_clk_i, aon_rst_ni)

endmodule
