// Q-Channel combiner: N-to-1 fan-in of controller Q-Channels onto one bridge Q-Channel.
// Function : the bridge is held quiescent while any present controller holds it (QACCEPTn low).
//            A controller entry is accepted at once while the bridge is held, otherwise after the
//            bridge has been taken through its own entry; a bridge deny denies every controller
//            waiting for entry. A controller exit completes at once while another controller
//            keeps the bridge held; the last one's exit waits for the bridge exit. QACTIVE of the
//            bridge fans out to every present controller. Ports outside PORT_MASK drive
//            QACCEPTn, QDENY and QACTIVE low and their QREQn is ignored.
// Latency  : controller outputs and the bridge QREQn are flops. Bridge inputs pass arp_sync2
//            (two to three cycles). Entry or exit while another controller holds the bridge:
//            response one cycle after QREQn changes. Entry or exit of the bridge itself, bridge
//            answering at once: response four cycles after the controller's QREQn changes.
// Handshake: Q-Channel on both sides (QREQn / QACCEPTn / QDENY / QACTIVE).
module arp_qch_combiner
  import arp_pkg::*;
#(
    parameter int unsigned                NUM_PORT  = 2,
    parameter logic        [NUM_PORT-1:0] PORT_MASK = '1
) (
    // Always-on clock and reset
    input  logic                aon_clk_i,
    input  logic                aon_rst_ni,
    // Controller-side Q-Channels (aon_clk, from the device channel controllers)
    input  logic [NUM_PORT-1:0] ctl_qreqn_i,
    output logic [NUM_PORT-1:0] ctl_qacceptn_o,
    output logic [NUM_PORT-1:0] ctl_qdeny_o,
    output logic [NUM_PORT-1:0] ctl_qactive_o,
    // Device-side Q-Channel to the bridge (inputs asynchronous)
    output logic                dev_qreqn_o,
    input  logic                dev_qacceptn_i,
    input  logic                dev_qdeny_i,
    input  logic                dev_qactive_i
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (NUM_PORT < 1 || NUM_PORT > MAX_PD) begin : g_chk_port
    $error("arp_qch_combiner: NUM_PORT out of range");
  end
  if (PORT_MASK == '0) begin : g_chk_mask
    $error("arp_qch_combiner: PORT_MASK has no port");
  end

  // Bridge state
  typedef enum logic [2:0] {
    B_QUIET = 3'd0,  // QREQn low, QACCEPTn low: held quiescent by at least one controller
    B_ENTRY = 3'd1,  // QREQn low, waiting for QACCEPTn low or QDENY high
    B_RUN   = 3'd2,  // QREQn high, QACCEPTn high: running, no controller holds it
    B_EXIT  = 3'd3,  // QREQn high, waiting for QACCEPTn high (last holders exiting)
    B_DENY  = 3'd4   // QREQn raised after a deny, waiting for QDENY low
  } brg_st_e;

  // ----------------------------------------------------------------------------------------------
  // Bridge input synchronizers (the bridge resets with QACCEPTn low)
  // ----------------------------------------------------------------------------------------------
  logic qacceptn_s;
  logic qdeny_s;
  logic qactive_s;

  arp_sync2 #(
      .WIDTH    (3),
      .RESET_VAL(3'b000)
  ) u_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   ({dev_qacceptn_i, dev_qdeny_i, dev_qactive_i}),
      .q_o   ({qacceptn_s, qdeny_s, qactive_s})
  );

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  brg_st_e                state_q;
  brg_st_e                state_d;
  logic                   dev_qreqn_q;
  logic                   dev_qreqn_d;
  logic    [NUM_PORT-1:0] acc_n_q;  // QACCEPTn to each controller
  logic    [NUM_PORT-1:0] acc_n_d;
  logic    [NUM_PORT-1:0] deny_q;  // QDENY to each controller
  logic    [NUM_PORT-1:0] deny_d;

  // ----------------------------------------------------------------------------------------------
  // Port conditions (present ports only)
  // ----------------------------------------------------------------------------------------------
  logic    [NUM_PORT-1:0] held;  // QACCEPTn low: the port holds the bridge
  logic    [NUM_PORT-1:0] want_entry;  // QREQn low, not yet answered
  logic    [NUM_PORT-1:0] want_exit;  // QREQn high while still holding
  logic                   brg_quiet;  // the bridge is quiescent in this cycle
  logic    [NUM_PORT-1:0] accept_now;
  logic    [NUM_PORT-1:0] keep;  // ports that hold the bridge after this cycle
  logic    [NUM_PORT-1:0] exit_now;
  logic    [NUM_PORT-1:0] deny_set;
  logic    [NUM_PORT-1:0] deny_clr;
  logic                   brg_exited;  // the bridge exit completes in this cycle
  logic                   brg_deny_low;  // the bridge's QDENY is seen low again

  assign held         = ~acc_n_q & PORT_MASK;
  assign want_entry   = ~ctl_qreqn_i & acc_n_q & ~deny_q & PORT_MASK;
  assign want_exit    = ctl_qreqn_i & ~acc_n_q & PORT_MASK;
  assign brg_quiet    = (state_q == B_QUIET) || ((state_q == B_ENTRY) && !qacceptn_s);
  assign accept_now   = brg_quiet ? want_entry : '0;
  assign keep         = (held & ~want_exit) | accept_now;
  assign brg_exited   = (state_q == B_EXIT) && qacceptn_s;
  // An exit completes at once while another port keeps the bridge held, else with the bridge's.
  assign exit_now     = (((state_q == B_QUIET) && (keep != '0)) || brg_exited) ? want_exit : '0;
  assign deny_set     = ((state_q == B_ENTRY) && qacceptn_s && qdeny_s) ? want_entry : '0;
  assign brg_deny_low = (state_q != B_DENY) || !qdeny_s;
  assign deny_clr     = brg_deny_low ? (deny_q & ctl_qreqn_i) : '0;

  always_comb begin : p_ports
    acc_n_d = ((acc_n_q & ~accept_now) | exit_now) & PORT_MASK;
    deny_d  = ((deny_q | deny_set) & ~deny_clr) & PORT_MASK;
  end

  // ----------------------------------------------------------------------------------------------
  // Bridge state machine
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_bridge
    state_d = state_q;
    unique case (state_q)
      B_QUIET: begin
        if (keep == '0) state_d = B_EXIT;
      end
      B_ENTRY: begin
        if (!qacceptn_s) state_d = B_QUIET;
        else if (qdeny_s) state_d = B_DENY;
      end
      B_RUN: begin
        if (want_entry != '0) state_d = B_ENTRY;
      end
      B_EXIT: begin
        // Requests that arrived during the exit start a new entry once it has completed.
        if (qacceptn_s) state_d = (want_entry != '0) ? B_ENTRY : B_RUN;
      end
      B_DENY: begin
        if (!qdeny_s) state_d = (want_entry != '0) ? B_ENTRY : B_RUN;
      end
      default: state_d = B_QUIET;
    endcase
  end

  assign dev_qreqn_d = (state_d == B_RUN) || (state_d == B_EXIT) || (state_d == B_DENY);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      state_q     <= B_QUIET;
      dev_qreqn_q <= 1'b0;
      acc_n_q     <= '0;
      deny_q      <= '0;
    end else begin
      state_q     <= state_d;
      dev_qreqn_q <= dev_qreqn_d;
      acc_n_q     <= acc_n_d;
      deny_q      <= deny_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------------------------
  assign dev_qreqn_o    = dev_qreqn_q;
  assign ctl_qacceptn_o = acc_n_q;
  assign ctl_qdeny_o    = deny_q;
  assign ctl_qactive_o  = qactive_s ? PORT_MASK : '0;

  logic unused_absent;
  assign unused_absent = ^(ctl_qreqn_i & ~PORT_MASK);

  // ----------------------------------------------------------------------------------------------
  // Invariants, each a single expression (also read by the formal flow)
  // ----------------------------------------------------------------------------------------------
  // A controller sees QACCEPTn low only while the bridge is held quiescent (QREQn low, entry
  // accepted) or is exiting on behalf of its last holders.
  `ARP_ASSERT_EXPR(a_held_quiet,
                   (held == '0) || ((state_q == B_QUIET) && !dev_qreqn_q) || (state_q == B_EXIT),
                   aon_clk_i, aon_rst_ni)
  // The quiescent state always has a holder.
  `ARP_ASSERT_EXPR(a_quiet_holder, (state_q != B_QUIET) || (held != '0), aon_clk_i, aon_rst_ni)
  // The bridge QREQn flop matches the state.
  `ARP_ASSERT_EXPR(
      a_qreqn_state,
      dev_qreqn_q == ((state_q == B_RUN) || (state_q == B_EXIT) || (state_q == B_DENY)), aon_clk_i,
      aon_rst_ni)
  // QDENY and QACCEPTn low are never driven together to a controller.
  `ARP_ASSERT_EXPR(a_no_deny_accept, (deny_q & ~acc_n_q) == '0, aon_clk_i, aon_rst_ni)
  // Ports outside PORT_MASK drive constants.
  `ARP_ASSERT_EXPR(a_absent_const, ((acc_n_q | deny_q) & ~PORT_MASK) == '0, aon_clk_i, aon_rst_ni)
  // While the bridge exits, every holder is exiting (QREQn high).
  `ARP_ASSERT_EXPR(a_exit_holders, (state_q != B_EXIT) || ((held & ~ctl_qreqn_i) == '0), aon_clk_i,
                   aon_rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Protocol assertions
  // ----------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORT; p++) begin : g_chk_port_proto
    if (PORT_MASK[p]) begin : g_on
      // Controller rule: QREQn changes only after the previous handshake completed.
      `ARP_ASSERT(a_ctl_qreqn,
                  $changed(
                      ctl_qreqn_i[p]
                  ) |-> $past(
                      ((ctl_qreqn_i[p] == acc_n_q[p]) && !deny_q[p])
                                                     || (!ctl_qreqn_i[p] && deny_q[p])
                  ),
                  aon_clk_i, aon_rst_ni)
      // Combiner rules: QACCEPTn follows QREQn only; QDENY rises only for a waiting entry and
      // falls only after QREQn rose.
      `ARP_ASSERT(a_ctl_accept, $changed(acc_n_q[p]) |-> $past(ctl_qreqn_i[p] != acc_n_q[p]),
                  aon_clk_i, aon_rst_ni)
      `ARP_ASSERT(a_ctl_deny_rise, $rose(deny_q[p]) |-> $past(!ctl_qreqn_i[p] && acc_n_q[p]),
                  aon_clk_i, aon_rst_ni)
      `ARP_ASSERT(a_ctl_deny_fall, $fell(deny_q[p]) |-> $past(ctl_qreqn_i[p]), aon_clk_i,
                  aon_rst_ni)
    end
  end

  // Bridge side: QREQn changes only after the previous handshake completed (or to raise it after
  // a deny); a compliant bridge never shows QDENY with QACCEPTn low.
  `ARP_ASSERT(a_dev_qreqn, $changed(dev_qreqn_q) |-> $past
                           (((qacceptn_s == dev_qreqn_q) && !qdeny_s) || (!dev_qreqn_q && qdeny_s)),
              aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_dev_rule, !(qdeny_s && !qacceptn_s), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {dev_qreqn_o, ctl_qacceptn_o, ctl_qdeny_o, ctl_qactive_o},
                    aon_clk_i, aon_rst_ni)

endmodule
