// Integrated clock gate (technology wrapper).
// Function : the enable (en_i OR test_en_i) is captured by a latch that is transparent while
//            clk_i is low; clk_o = clk_i AND the latched enable, so the enable changes only in
//            the low phase and clk_o carries only whole high phases of clk_i. With SYNTHESIS
//            defined the cell is the ASAP7 integrated clock gate ICGx1_ASAP7_75t_R (CLK = clk_i,
//            ENA = en_i, SE = test_en_i, GCLK = clk_o); otherwise a behavioural model of it. This
//            is the only place that chooses.
// Latency  : an enable change present before a rising edge of clk_i (setup to the cell) decides
//            that edge: the first gated-off high phase is the one starting at that edge.
// Handshake: none. test_en_i forces the clock on (scan).
module arp_clk_gate (
    // Clock in, enables, gated clock out
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  `include "arp_assert.svh"

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic en_latch;  // enable held through the high phase of clk_i

  always_latch begin
    if (!clk_i) begin
      en_latch = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latch;
`endif

  // The enable is known when the clock rises (an unknown enable would make the clock unknown).
  `ARP_ASSERT_KNOWN(a_en_known, en_i | test_en_i, clk_i, 1'b1)

endmodule
