// Probe on the clock controller's DVFS divider hook and PLL fallback hook: records the levels
// and edge times in arp_pdt_probe_pkg for the unit checker. Bound into every arp_clk_ctrl. It
// drives nothing in the design.
module arp_pdt_hook_probe #(
    parameter int unsigned NUM_DVFS = 1,
    parameter int unsigned NUM_PLL  = 2
) (
    input logic                     aon_clk,
    input logic [NUM_DVFS-1:0]      div_req,
    input logic [NUM_DVFS-1:0][3:0] div_m1,
    input logic [NUM_DVFS-1:0]      div_ack,
    input logic [ NUM_PLL-1:0]      fb_req,
    input logic [ NUM_PLL-1:0]      fb_ack
);
  import arp_pdt_probe_pkg::*;

  initial begin
    present = 1'b1;
    for (int k = 0; k < MAXK; k++) begin
      n_div_req[k]      = 0;
      div_req_rise_t[k] = -1.0;
      div_ack_rise_t[k] = -1.0;
    end
    for (int p = 0; p < MAXP; p++) begin
      n_fb_req[p]      = 0;
      fb_req_rise_t[p] = -1.0;
      fb_ack_fall_t[p] = -1.0;
    end
  end

  // Sampled at each rising edge of aon_clk: a change seen here was made by the flop at the
  // previous edge, so the recorded edge time is one aon_clk period earlier
  realtime                t_prev;
  logic    [NUM_DVFS-1:0] div_req_q;
  logic    [NUM_DVFS-1:0] div_ack_q;
  logic    [ NUM_PLL-1:0] fb_req_q;
  logic    [ NUM_PLL-1:0] fb_ack_q;
  initial t_prev = 0.0;

  always @(posedge aon_clk) begin
    for (int k = 0; k < NUM_DVFS; k++) begin
      if (div_req[k] === 1'b1 && div_req_q[k] !== 1'b1) begin
        div_req_rise_t[k] = t_prev;
        n_div_req[k]++;
      end
      if (div_ack[k] === 1'b1 && div_ack_q[k] !== 1'b1) div_ack_rise_t[k] = t_prev;
    end
    for (int p = 0; p < NUM_PLL; p++) begin
      if (fb_req[p] === 1'b1 && fb_req_q[p] !== 1'b1) begin
        fb_req_rise_t[p] = t_prev;
        n_fb_req[p]++;
      end
      if (fb_ack[p] !== 1'b1 && fb_ack_q[p] === 1'b1) fb_ack_fall_t[p] = t_prev;
    end
    div_req_q = div_req;
    div_ack_q = div_ack;
    fb_req_q  = fb_req;
    fb_ack_q  = fb_ack;
    for (int k = 0; k < NUM_DVFS; k++) begin
      arp_pdt_probe_pkg::div_req[k] = div_req[k];
      arp_pdt_probe_pkg::div_m1[k]  = div_m1[k];
      arp_pdt_probe_pkg::div_ack[k] = div_ack[k];
    end
    for (int p = 0; p < NUM_PLL; p++) begin
      arp_pdt_probe_pkg::fb_req[p] = fb_req[p];
      arp_pdt_probe_pkg::fb_ack[p] = fb_ack[p];
    end
    t_prev = $realtime;
  end

endmodule

bind arp_clk_ctrl arp_pdt_hook_probe #(
    .NUM_DVFS(NUM_DVFS),
    .NUM_PLL (NUM_PLL)
) u_pdt_hook_probe (
    .aon_clk(aon_clk_i),
    .div_req(dvfs_div_req_i),
    .div_m1 (dvfs_div_m1_i),
    .div_ack(dvfs_div_ack_o),
    .fb_req (pll_fallback_req_i),
    .fb_ack (pll_fallback_ack_o)
);
