// Clock probe on every gated output clock gclk_o (bound into the test bench): at each rising edge
// the period since the previous rising edge goes into the shortest and longest period of the
// current interval and the interval's edge count, in arp_pdt_probe_pkg; the unit checker reads and
// clears them once per aon_clk cycle and compares them with the period its models expect. Edge
// times only: no value is taken from the design.
module arp_pdt_clk_probe #(
    parameter int unsigned N = 1
) (
    input logic [N-1:0] gclk
);
  initial begin
    if (N > arp_pdt_probe_pkg::MAXC)
      $fatal(1, "arp_pdt_clk_probe: %0d clocks, at most %0d", N, arp_pdt_probe_pkg::MAXC);
    for (int c = 0; c < arp_pdt_probe_pkg::MAXC; c++) begin
      arp_pdt_probe_pkg::clk_n[c]         = 0;
      arp_pdt_probe_pkg::clk_per_min[c]   = 0.0;
      arp_pdt_probe_pkg::clk_per_max[c]   = 0.0;
      arp_pdt_probe_pkg::clk_last_rise[c] = -1.0;
    end
  end

  for (genvar c = 0; c < N; c++) begin : g_clk
    always @(posedge gclk[c]) begin
      realtime per;
      if (arp_pdt_probe_pkg::clk_last_rise[c] >= 0.0) begin
        per = $realtime - arp_pdt_probe_pkg::clk_last_rise[c];
        if (arp_pdt_probe_pkg::clk_n[c] == 0 || per < arp_pdt_probe_pkg::clk_per_min[c])
          arp_pdt_probe_pkg::clk_per_min[c] = per;
        if (arp_pdt_probe_pkg::clk_n[c] == 0 || per > arp_pdt_probe_pkg::clk_per_max[c])
          arp_pdt_probe_pkg::clk_per_max[c] = per;
        arp_pdt_probe_pkg::clk_n[c]++;
      end
      arp_pdt_probe_pkg::clk_last_rise[c] = $realtime;
    end
  end
endmodule

bind tb_arp_pmu arp_pdt_clk_probe #(
    .N(arp_tb_cfg_pkg::NUM_CLK)
) u_pdt_clk_probe (.gclk(pmu_if.gclk));
