// Device channel slot engine: one P-Channel or Q-Channel handshake at a time for one slot.
// Function : on start_i runs one LPI handshake of the slot's type (kind_i, held stable by the
//            controller for the whole request). Q-Channel: drives QREQn to the requested level
//            and waits for QACCEPTn to follow it; on QDENY (entry) raises QREQn again and waits
//            for QDENY to fall. P-Channel: sets PSTATE, raises PREQ one cycle later (once
//            PACCEPT and PDENY are low), drops PREQ on PACCEPT or PDENY and waits for both to
//            fall; after a deny PSTATE returns to the value the device kept.
// Latency  : outputs change in the cycle after start_i. done_o rises in the cycle the completing
//            (already synchronized) response is seen, so the controller can start the next slot
//            in that same cycle. Q-Channel slot with a device answering at once: 3 cycles from
//            start_i to done_o; P-Channel: 7 cycles.
// Handshake: start_i is a one-cycle pulse, accepted only while busy_o is low; done_o and deny_o
//            are valid for one cycle, in the last busy cycle.
module arp_devch_slot
  import arp_pkg::*;
(
    // Always-on clock and reset
    input logic aon_clk_i,
    input logic aon_rst_ni,
    // Command from the controller
    input arp_slot_e kind_i,  // slot type (absent, P-Channel, Q-Channel)
    input logic start_i,  // one cycle: start a handshake
    input logic exit_i,  // Q-Channel: 1 raise QREQn, 0 drop QREQn (entry)
    input logic back_i,  // P-Channel: return to the PSTATE before the last one
    input logic [PSTATE_W-1:0] pstate_i,  // P-Channel: requested PSTATE when back_i is low
    output logic busy_o,
    output logic done_o,  // the handshake completes in this cycle
    output logic deny_o,  // with done_o: the device denied
    // P-Channel (inputs already synchronized)
    output logic preq_o,
    output logic [PSTATE_W-1:0] pstate_o,
    input logic paccept_i,
    input logic pdeny_i,
    // Q-Channel (inputs already synchronized, or from an aon_clk unit)
    output logic qreqn_o,
    input logic qacceptn_i,
    input logic qdeny_i
);

  `include "arp_assert.svh"

  typedef enum logic [2:0] {
    S_IDLE  = 3'd0,  // no handshake
    S_PSET  = 3'd1,  // PSTATE set; PREQ rises once PACCEPT and PDENY are low
    S_PREQ  = 3'd2,  // PREQ high, waiting for PACCEPT or PDENY
    S_PREL  = 3'd3,  // PREQ low, waiting for PACCEPT and PDENY to fall
    S_QWAIT = 3'd4,  // QREQn driven, waiting for QACCEPTn to follow (or QDENY on entry)
    S_QDENY = 3'd5   // denied: QREQn raised again, waiting for QDENY to fall
  } slot_st_e;

  slot_st_e                state_q;
  slot_st_e                state_d;
  logic                    preq_q;
  logic                    preq_d;
  logic     [PSTATE_W-1:0] pstate_q;
  logic     [PSTATE_W-1:0] pstate_d;
  logic     [PSTATE_W-1:0] prev_q;  // PSTATE before the last change (what a deny keeps)
  logic     [PSTATE_W-1:0] prev_d;
  logic                    pdenied_q;  // the P-Channel handshake was denied
  logic                    pdenied_d;
  logic                    qreqn_q;
  logic                    qreqn_d;

  // ----------------------------------------------------------------------------------------------
  // Handshake state machine
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_fsm
    state_d   = state_q;
    preq_d    = preq_q;
    pstate_d  = pstate_q;
    prev_d    = prev_q;
    pdenied_d = pdenied_q;
    qreqn_d   = qreqn_q;
    done_o    = 1'b0;
    deny_o    = 1'b0;
    unique case (state_q)
      S_IDLE: begin
        if (start_i) begin
          if (kind_i == SLOT_PCH) begin
            pstate_d  = back_i ? prev_q : pstate_i;
            prev_d    = pstate_q;
            pdenied_d = 1'b0;
            state_d   = S_PSET;
          end else if (kind_i == SLOT_QCH) begin
            qreqn_d = exit_i;
            state_d = S_QWAIT;
          end
        end
      end
      S_PSET: begin
        if (!paccept_i && !pdeny_i) begin
          preq_d  = 1'b1;
          state_d = S_PREQ;
        end
      end
      S_PREQ: begin
        if (paccept_i || pdeny_i) begin
          preq_d    = 1'b0;
          pdenied_d = !paccept_i;
          state_d   = S_PREL;
        end
      end
      S_PREL: begin
        if (!paccept_i && !pdeny_i) begin
          done_o = 1'b1;
          deny_o = pdenied_q;
          // The device kept its previous state: PSTATE shows it again (PREQ is low).
          if (pdenied_q) pstate_d = prev_q;
          state_d = S_IDLE;
        end
      end
      S_QWAIT: begin
        if ((qacceptn_i == qreqn_q) && !qdeny_i) begin
          done_o  = 1'b1;
          state_d = S_IDLE;
        end else if (!qreqn_q && qacceptn_i && qdeny_i) begin
          qreqn_d = 1'b1;
          state_d = S_QDENY;
        end
      end
      S_QDENY: begin
        if (!qdeny_i) begin
          done_o  = 1'b1;
          deny_o  = 1'b1;
          state_d = S_IDLE;
        end
      end
      default: state_d = S_IDLE;
    endcase
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      state_q   <= S_IDLE;
      preq_q    <= 1'b0;
      pstate_q  <= PSTATE_OFF;
      prev_q    <= PSTATE_OFF;
      pdenied_q <= 1'b0;
      qreqn_q   <= 1'b0;
    end else begin
      state_q   <= state_d;
      preq_q    <= preq_d;
      pstate_q  <= pstate_d;
      prev_q    <= prev_d;
      pdenied_q <= pdenied_d;
      qreqn_q   <= qreqn_d;
    end
  end

  assign busy_o   = (state_q != S_IDLE);
  assign preq_o   = preq_q;
  assign pstate_o = pstate_q;
  assign qreqn_o  = qreqn_q;

  // ----------------------------------------------------------------------------------------------
  // LPI protocol assertions (pins as this engine drives and sees them)
  // ----------------------------------------------------------------------------------------------
  // P-Channel: PSTATE set before PREQ rises and stable while PREQ is high.
  `ARP_ASSERT(a_pstate_stable, preq_q |-> $stable(pstate_q), aon_clk_i, aon_rst_ni)
  // P-Channel: PREQ rises only with PACCEPT and PDENY low, falls only after one of them rose.
  `ARP_ASSERT(a_preq_rise, $rose(preq_q) |-> $past(!paccept_i && !pdeny_i), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_preq_fall, $fell(preq_q) |-> $past(paccept_i || pdeny_i), aon_clk_i, aon_rst_ni)
  // Q-Channel: QREQn changes only when the previous handshake has completed (QACCEPTn equal to
  // QREQn and QDENY low), or to raise QREQn after a deny.
  `ARP_ASSERT(a_qreqn_change, $changed(qreqn_q) |-> $past
                              (((qacceptn_i == qreqn_q) && !qdeny_i) || (!qreqn_q && qdeny_i)),
              aon_clk_i, aon_rst_ni)
  // Device rules: QDENY never with QACCEPTn low; PACCEPT and PDENY never together.
  `ARP_ASSERT_EXPR(a_q_dev_rule, (kind_i != SLOT_QCH) || !(qdeny_i && !qacceptn_i), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_p_dev_rule, (kind_i != SLOT_PCH) || !(paccept_i && pdeny_i), aon_clk_i,
                   aon_rst_ni)
  // Controller rule: no start while busy; an absent slot is never started.
  `ARP_ASSERT_EXPR(a_start_idle, !start_i || !busy_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_start_present, !start_i || (kind_i == SLOT_PCH) || (kind_i == SLOT_QCH),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {preq_o, pstate_o, qreqn_o, busy_o}, aon_clk_i, aon_rst_ni)

endmodule
