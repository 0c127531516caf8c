// Switch sequencer acknowledge waits and fault report.
// Function : decodes, from the ordering stage, what the sequencer waits for (clock state, reset
//            acknowledge, the step engine's segment acknowledges, the fault clear's chains) and
//            the step and code a timeout of that wait reports; drives the shared timeout
//            counter's wait and restart; keeps the fault report (step, code), set when FAULT is
//            entered and cleared when a fault clear reaches OFF. A cancel's undo waits as the
//            stage it reuses, except that its PH_CLK_OPEN with no reset asserted awaits the
//            clocks only and its STEP_ISO delay in PH_EXIT awaits nothing.
// Latency  : wait and restart are combinational (the counter is the timer's); the report is a
//            flop set at the end of the timeout cycle.
// Handshake: none.
module arp_seq_wait
  import arp_pkg::*;
(
    // Clock and reset
    input  logic         aon_clk_i,
    input  logic         aon_rst_ni,       // also sampled by assertions
    // Ordering stages: present and next stage, a cancel's undo
    input  arp_seq_ph_e  ph_i,
    input  arp_seq_ph_e  ph_next_i,
    input  logic         undo_i,
    // What is awaited: clock controller state and deny, reset acknowledge; the reset request
    input  arp_clk_dom_e clk_state_i,
    input  logic         clk_denied_i,
    input  logic         rst_ack_i,
    input  logic         rst_req_i,
    // Step engine: its acknowledge wait, a restart of it, step and code; chains idle
    input  logic         steps_wait_i,
    input  logic         steps_restart_i,
    input  arp_step_e    steps_step_i,
    input  arp_fault_e   steps_code_i,
    input  logic         lgc_idle_i,
    input  logic         ram_idle_i,
    // Shared timeout counter: wait, restart, expiry (FAULT at the end of this cycle)
    output logic         to_wait_o,
    output logic         to_restart_o,
    input  logic         to_expired_i,
    // Fault report
    output arp_step_e    fault_step_o,
    output arp_fault_e   fault_code_o
);

  `include "arp_assert.svh"

  logic       clk_stopped;
  logic       clk_open;
  logic       clk_run;
  arp_step_e  to_step;
  arp_fault_e to_code;

  assign clk_stopped = (clk_state_i == CLKD_STOP);
  assign clk_open    = (clk_state_i == CLKD_OPEN);
  assign clk_run     = (clk_state_i == CLKD_RUN);

  // What each stage waits for, and the fault it reports on a timeout
  always_comb begin : p_wait
    to_wait_o = 1'b0;
    to_step   = STEP_ISO;
    to_code   = FLT_CLK;
    unique case (ph_i)
      PH_CLK_STOP: to_wait_o = !clk_stopped && !clk_denied_i;
      PH_CLK_BACK: to_wait_o = !(clk_run && !clk_denied_i);
      PH_CLK_OPEN: begin
        // Reset release waits for the reset acknowledge high first (four-phase); an undo with
        // no reset asserted waits for the clocks only
        to_wait_o = !(clk_open && (rst_ack_i || !rst_req_i));
        to_code   = clk_open ? FLT_RST : FLT_CLK;
      end
      // A cancel's STEP_ISO delay in PH_EXIT awaits nothing (the RUN wait is PH_CLK_BACK's)
      PH_EXIT:     to_wait_o = !clk_run && !undo_i;
      PH_RUN_WAIT: to_wait_o = !clk_run;
      PH_RST_ON: begin
        to_wait_o = !rst_ack_i;
        to_code   = FLT_RST;
      end
      PH_RST_OFF: begin
        to_wait_o = rst_ack_i;
        to_code   = FLT_RST;
      end
      PH_STEP: begin
        to_wait_o = steps_wait_i;
        to_step   = steps_step_i;
        to_code   = steps_code_i;
      end
      PH_CLR_CLK: begin
        // The clear's switch-off waits for the clocks: reported as that step with a clock code
        to_wait_o = !clk_stopped;
        to_step   = STEP_LGC_OFF;
      end
      PH_CLR: begin
        to_wait_o = !(lgc_idle_i && ram_idle_i);
        to_step   = lgc_idle_i ? STEP_RAM_OFF : STEP_LGC_OFF;
        to_code   = lgc_idle_i ? FLT_SW_RAM : FLT_SW_LGC;
      end
      default:     ;
    endcase
  end

  // Each wait counts from its own start: a stage change, a segment grant or a switch-off
  assign to_restart_o = (ph_next_i != ph_i) || steps_restart_i;

  // Fault report: set at the end of the timeout cycle, cleared when a fault clear reaches OFF
  arp_step_e  fault_step_q;
  arp_step_e  fault_step_d;
  arp_fault_e fault_code_q;
  arp_fault_e fault_code_d;

  always_comb begin : p_report
    fault_step_d = fault_step_q;
    fault_code_d = fault_code_q;
    if (to_expired_i) begin
      fault_step_d = to_step;
      fault_code_d = to_code;
    end else if (ph_i == PH_CLR && ph_next_i == PH_IDLE) begin
      fault_step_d = STEP_NONE;
      fault_code_d = FLT_NONE;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      fault_step_q <= STEP_NONE;
      fault_code_q <= FLT_NONE;
    end else begin
      fault_step_q <= fault_step_d;
      fault_code_q <= fault_code_d;
    end
  end

  assign fault_step_o = fault_step_q;
  assign fault_code_o = fault_code_q;

  // A timeout expires only during a wait, and a report is never FLT_NONE once set by one
  `ARP_ASSERT_EXPR(a_expire_waiting, !to_expired_i || to_wait_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_report_set, to_expired_i |=> fault_code_q != FLT_NONE, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_wait_known, {to_wait_o, to_restart_o, fault_step_q, fault_code_q}, aon_clk_i,
                    aon_rst_ni)

endmodule
