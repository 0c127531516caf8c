// Droop throttle hold of one DVFS domain (aon_clk).
// Function : synchronizes the domain's droop input and keeps the throttle's hold: high from the
//            cycle after a cycle with the throttle enabled and the synchronized input high, until
//            HOLD + 1 cycles after the first cycle with the input low again; cleared at once
//            when the throttle is disabled. Each rise of the hold is a throttle start: an event
//            pulse and a saturating count. The output clock generators of the domain take the
//            enable and the hold (and the raw input, on their own fast path).
// Latency  : the hold rises 3 to 4 aon_clk cycles after droop_i (synchronizer, register);
//            start_o pulses in the cycle in which hold_o first shows high.
// Handshake: none; start_o is a one-cycle pulse.
module arp_droop
  import arp_pkg::*;
(
    // Always-on clock and reset
    input  logic                  aon_clk_i,
    input  logic                  aon_rst_ni,
    // Supply-droop detector input (asynchronous)
    input  logic                  droop_i,
    // Configuration (DVFS_DROOP)
    input  arp_droop_cfg_t        cfg_i,
    // To the domain's clock generators: enable and hold (levels)
    output logic                  en_o,
    output logic                  hold_o,
    // Status: throttle start pulse and count of starts (DVFS_DROOP_CNT)
    output logic                  start_o,
    output logic           [31:0] count_o
);

  `include "arp_assert.svh"

  logic                    droop_s;  // droop_i synchronized to aon_clk
  logic                    hold_q;
  logic                    hold_d;
  logic [DROOP_HOLD_W-1:0] cnt_q;  // cycles of hold left after the input fell
  logic [DROOP_HOLD_W-1:0] cnt_d;
  logic                    start_q;
  logic [            31:0] count_q;

  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (droop_i),
      .q_o   (droop_s)
  );

  // Hold: loaded while the input is high, counted down after it falls; the count reaching zero
  // ends the hold one cycle later, so it lasts HOLD + 1 cycles past the input's fall.
  always_comb begin : p_hold
    hold_d = hold_q;
    cnt_d  = cnt_q;
    if (!cfg_i.en) begin
      hold_d = 1'b0;
      cnt_d  = '0;
    end else if (droop_s) begin
      hold_d = 1'b1;
      cnt_d  = cfg_i.hold;
    end else if (hold_q) begin
      if (cnt_q == '0) hold_d = 1'b0;
      else cnt_d = cnt_q - 1'b1;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      hold_q  <= 1'b0;
      cnt_q   <= '0;
      start_q <= 1'b0;
      count_q <= '0;
    end else begin
      hold_q  <= hold_d;
      cnt_q   <= cnt_d;
      start_q <= hold_d && !hold_q;
      if (hold_d && !hold_q && (count_q != '1)) count_q <= count_q + 1'b1;
    end
  end

  assign en_o    = cfg_i.en;
  assign hold_o  = hold_q;
  assign start_o = start_q;
  assign count_o = count_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // The hold is low while disabled (it clears in the cycle after EN falls)
  `ARP_ASSERT(a_off_when_disabled, !cfg_i.en |=> !hold_q, aon_clk_i, aon_rst_ni)
  // The hold follows a high input
  `ARP_ASSERT(a_hold_follows, cfg_i.en && droop_s |=> hold_q, aon_clk_i, aon_rst_ni)
  // A start is a rise of the hold
  `ARP_ASSERT(a_start_rise, start_q |-> hold_q && !$past(hold_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {hold_o, start_o, count_o}, aon_clk_i, aon_rst_ni)

endmodule
