// Switch sequencer controls: the clock request, reset request, isolation and retention strobes.
// Function : each control is a flop that changes at the ordering-stage boundary the
//            specification orders: CLKD_STOP entering the clock stop, CLKD_OPEN at the first RAM
//            step of an up leg (or the end of its steps) and entering a cancel's PH_CLK_OPEN,
//            CLKD_RUN at the reset release (or, in an undo with no reset, at the clocks' OPEN)
//            and entering PH_CLK_BACK; isolation on entering PH_ISO, off at the reset release
//            (zero STEP_ISO delay), at the end of that delay, or entering PH_CLK_BACK; a strobe
//            high for its whole stage; reset on entering PH_RST_ON, off entering PH_RST_OFF.
//            FAULT holds everything but isolation (forced on); a fault clear requests isolation,
//            reset and CLKD_STOP.
// Latency  : every control changes at the end of the cycle its stage boundary is decided.
// Handshake: none (the clock and reset waits are the ordering stages').
module arp_seq_ctrl
  import arp_pkg::*;
(
    // Clock and reset
    input  logic         aon_clk_i,
    input  logic         aon_rst_ni,      // also sampled by assertions
    // Ordering stages: present and next stage, and what the transition is doing
    input  arp_seq_ph_e  ph_i,
    input  arp_seq_ph_e  ph_next_i,
    input  logic         leg_up_i,        // the current leg ends in ON
    input  logic         undo_i,          // a cancel was taken: its undo runs
    input  logic         ram_go_i,        // the step engine starts a RAM step now
    input  logic         flt_i,           // enter FAULT at the end of this cycle
    input  logic         clr_i,           // fault clear starts in this cycle
    // Isolation delay and the shared delay counter, reset acknowledge
    input  logic         dly_iso_zero_i,
    input  logic         dly_done_i,
    input  logic         rst_ack_i,
    // Controls (flops)
    output logic         iso_o,
    output logic         save_o,
    output logic         restore_o,
    output logic         rst_req_o,
    output arp_clk_dom_e clk_req_o
);

  `include "arp_assert.svh"

  logic         iso_q;
  logic         iso_d;
  logic         save_q;
  logic         save_d;
  logic         restore_q;
  logic         restore_d;
  logic         rst_req_q;
  logic         rst_req_d;
  arp_clk_dom_e clk_req_q;
  arp_clk_dom_e clk_req_d;

  // Clocks: stop entering PH_CLK_STOP; back to RUN entering PH_CLK_BACK (after a deny or at the
  // end of a cancel's undo); an up leg opens them once the logic is powered, at the start of the
  // first RAM step (reset held, isolation on), or at the end of the steps at the latest, and runs
  // them once the reset release is seen. A cancel's undo opens them entering PH_CLK_OPEN (the
  // logic stayed powered; reset held if asserted) and runs them once its reset release is seen,
  // or once they are open when no reset was asserted: the reset synchronizers run on the
  // ungated clocks, so a release must find the gates open.
  always_comb begin : p_clk
    clk_req_d = clk_req_q;
    if (ph_i != PH_CLK_STOP && ph_next_i == PH_CLK_STOP) begin
      clk_req_d = CLKD_STOP;
    end
    if (ph_next_i == PH_CLK_BACK) begin
      clk_req_d = CLKD_RUN;
    end
    if ((leg_up_i || undo_i) && ph_i != PH_IDLE && clk_req_q == CLKD_STOP &&
        (ram_go_i || (ph_i != PH_CLK_OPEN && ph_next_i == PH_CLK_OPEN))) begin
      clk_req_d = CLKD_OPEN;
    end
    if (ph_i == PH_RST_OFF && ph_next_i != PH_RST_OFF) begin
      clk_req_d = CLKD_RUN;
    end
    if (ph_i == PH_CLK_OPEN && ph_next_i == PH_EXIT) begin
      clk_req_d = CLKD_RUN;
    end
    if (flt_i) begin
      clk_req_d = clk_req_q;
    end
    if (clr_i) begin
      clk_req_d = CLKD_STOP;
    end
  end

  // Isolation: on entering PH_ISO; off when the reset release is seen (zero STEP_ISO delay), at
  // the end of the STEP_ISO delay that starts then, or entering PH_CLK_BACK (a cancel's undo with
  // a zero delay; after a deny it is off already). Forced on in FAULT and by a fault clear.
  always_comb begin : p_iso
    iso_d = iso_q;
    if (ph_next_i == PH_ISO) begin
      iso_d = 1'b1;
    end
    if (ph_i == PH_RST_OFF && !rst_ack_i && dly_iso_zero_i) begin
      iso_d = 1'b0;
    end
    if (ph_i == PH_EXIT && iso_q && dly_done_i) begin
      iso_d = 1'b0;
    end
    if (ph_next_i == PH_CLK_BACK) begin
      iso_d = 1'b0;
    end
    if (flt_i || clr_i) begin
      iso_d = 1'b1;
    end
  end

  // Retention strobes: high for the whole stage (a cancel in PH_SAVE ends the save strobe at the
  // end of that cycle); held in FAULT, low from a fault clear
  always_comb begin : p_strobe
    save_d    = (ph_next_i == PH_SAVE);
    restore_d = (ph_next_i == PH_RESTORE);
    if (flt_i || ph_i == PH_FAULT) begin
      save_d    = save_q;
      restore_d = restore_q;
    end
    if (clr_i) begin
      save_d    = 1'b0;
      restore_d = 1'b0;
    end
  end

  // Reset: asserted on entering PH_RST_ON, released on entering PH_RST_OFF; held in FAULT,
  // requested by a fault clear
  always_comb begin : p_rst
    rst_req_d = rst_req_q;
    if (ph_next_i == PH_RST_ON) begin
      rst_req_d = 1'b1;
    end
    if (ph_next_i == PH_RST_OFF) begin
      rst_req_d = 1'b0;
    end
    if (flt_i) begin
      rst_req_d = rst_req_q;
    end
    if (clr_i) begin
      rst_req_d = 1'b1;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      iso_q     <= 1'b1;
      save_q    <= 1'b0;
      restore_q <= 1'b0;
      rst_req_q <= 1'b1;
      clk_req_q <= CLKD_STOP;
    end else begin
      iso_q     <= iso_d;
      save_q    <= save_d;
      restore_q <= restore_d;
      rst_req_q <= rst_req_d;
      clk_req_q <= clk_req_d;
    end
  end

  assign iso_o     = iso_q;
  assign save_o    = save_q;
  assign restore_o = restore_q;
  assign rst_req_o = rst_req_q;
  assign clk_req_o = clk_req_q;

  // Retention strobes: never both; save with clocks stopped and isolation on; restore with
  // clocks open, reset held and isolation on
  `ARP_ASSERT_EXPR(a_strobe_excl, !(save_q && restore_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_save_stopped, !save_q || (clk_req_q == CLKD_STOP && iso_q), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_restore_open, !restore_q || (clk_req_q == CLKD_OPEN && rst_req_q && iso_q),
                   aon_clk_i, aon_rst_ni)
  // Clocks requested RUN only with the reset released; the reset release decided only with the
  // clocks requested OPEN (the release waits for the reported OPEN, checked at the pins)
  `ARP_ASSERT_EXPR(a_run_rst_released, !rst_req_q || (clk_req_q != CLKD_RUN), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rel_req_open, !(rst_req_q && !rst_req_d) || (clk_req_q == CLKD_OPEN),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_ctrl_known, {iso_q, save_q, restore_q, rst_req_q, clk_req_q}, aon_clk_i,
                    aon_rst_ni)

endmodule
