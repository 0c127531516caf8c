// Formal wrapper of the Q-Channel combiner (arp_qch_combiner), also run in simulation.
// Function : the Q-Channel rules of a controller (each present controller port) and of a device
//            (the bridge) are environment rules (FV_ASSUME); the combiner's rules are properties
//            (FV_ASSERT): the Q-Channel device rules on every controller port, the controller
//            rules on the bridge port, and the N-to-1 rules of the specification's Q-Channel
//            combiner section. The bridge pins change at aon_clk edges in this model (any delay
//            of an asynchronous bridge is a delay of a synchronous one).
// Latency  : the checks use the wrapper's registered copy of every port of the previous cycle.
// Handshake: Q-Channel (QREQn / QACCEPTn / QDENY / QACTIVE) on both sides.
module fv_qch #(
    parameter int unsigned                NUM_PORT  = 4,
    parameter logic        [NUM_PORT-1:0] PORT_MASK = 4'b1011
) (
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Controller-side Q-Channels
    input  logic [NUM_PORT-1:0] ctl_qreqn_i,
    output logic [NUM_PORT-1:0] ctl_qacceptn_o,
    output logic [NUM_PORT-1:0] ctl_qdeny_o,
    output logic [NUM_PORT-1:0] ctl_qactive_o,
    // Bridge Q-Channel
    output logic                dev_qreqn_o,
    input  logic                dev_qacceptn_i,
    input  logic                dev_qdeny_i,
    input  logic                dev_qactive_i
);

  `include "fv_prop.svh"

arp_qch_combiner #(
      .NUM_PORT (NUM_PORT),
      .PORT_MASK(PORT_MASK)
  ) u_dut (
      .aon_clk_i     (clk_i),
      .aon_rst_ni    (rst_ni),
      .ctl_qreqn_i   (ctl_qreqn_i),
      .ctl_qacceptn_o(ctl_qacceptn_o),
      .ctl_qdeny_o   (ctl_qdeny_o),
      .ctl_qactive_o (ctl_qactive_o),
      .dev_qreqn_o   (dev_qreqn_o),
      .dev_qacceptn_i(dev_qacceptn_i),
      .dev_qdeny_i   (dev_qdeny_i),
      .dev_qactive_i (dev_qactive_i)
  );

  // ----------------------------------------------------------------------------------------------
  // Previous cycle of every port (reset values: every channel quiescent, QREQn and QACCEPTn low)
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PORT-1:0] c_req_q;  // controller QREQn
  logic [NUM_PORT-1:0] c_acc_q;  // controller QACCEPTn
  logic [NUM_PORT-1:0] c_deny_q;  // controller QDENY
  logic                d_req_q;  // bridge QREQn
  logic                d_acc_q;  // bridge QACCEPTn
  logic                d_deny_q;  // bridge QDENY
  logic [         2:0] d_act_q;  // bridge QACTIVE, 1 to 3 cycles ago

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_req_q  <= '0;
      c_acc_q  <= '0;
      c_deny_q <= '0;
      d_req_q  <= 1'b0;
      d_acc_q  <= 1'b0;
      d_deny_q <= 1'b0;
      d_act_q  <= '0;
    end else begin
      c_req_q  <= ctl_qreqn_i;
      c_acc_q  <= ctl_qacceptn_o;
      c_deny_q <= ctl_qdeny_o;
      d_req_q  <= dev_qreqn_o;
      d_acc_q  <= dev_qacceptn_i;
      d_deny_q <= dev_qdeny_i;
      d_act_q  <= {d_act_q[1:0], dev_qactive_i};
    end
  end

  // Q-Channel states of each controller port, now and in the previous cycle
  logic [NUM_PORT-1:0] stopped;  // QREQn low, QACCEPTn low
  logic [NUM_PORT-1:0] request_q;  // QREQn low, QACCEPTn high, QDENY low
  logic [NUM_PORT-1:0] stopped_q;
  logic [NUM_PORT-1:0] exit_q;  // QREQn high, QACCEPTn low
  logic [NUM_PORT-1:0] done_q;  // handshake complete: QREQn may change
  logic                brg_stopped;  // bridge QREQn low, QACCEPTn low, QDENY low

  assign stopped     = ~ctl_qreqn_i & ~ctl_qacceptn_o & PORT_MASK;
  assign request_q   = ~c_req_q & c_acc_q & ~c_deny_q & PORT_MASK;
  assign stopped_q   = ~c_req_q & ~c_acc_q & PORT_MASK;
  assign exit_q      = c_req_q & ~c_acc_q & PORT_MASK;
  assign done_q      = ((c_req_q ~^ c_acc_q) & ~c_deny_q) | (~c_req_q & c_deny_q);
  assign brg_stopped = !dev_qreqn_o && !dev_qacceptn_i && !dev_qdeny_i;

  // ----------------------------------------------------------------------------------------------
  // Environment: controller and bridge Q-Channel rules, reset state
  // ----------------------------------------------------------------------------------------------
  `FV_RESET_FIRST(clk_i, rst_ni)
  // In reset every channel is quiescent: controllers hold QREQn low, the bridge QACCEPTn low.
  `FV_ASSUME_IN_RESET(m_ctl_reset, (ctl_qreqn_i & PORT_MASK) == '0, clk_i, rst_ni)
  `FV_ASSUME_IN_RESET(m_brg_reset, !dev_qacceptn_i && !dev_qdeny_i, clk_i, rst_ni)
  // A controller changes QREQn only once its handshake is complete, or to raise it after a deny
  `FV_ASSUME(m_ctl_qreqn, ((ctl_qreqn_i ^ c_req_q) & ~done_q & PORT_MASK) == '0, clk_i, rst_ni)
  // The bridge's QACCEPTn falls only on a request (QREQn low) and rises only on QREQn high
  `FV_ASSUME(m_brg_acc_fall, !(d_acc_q && !dev_qacceptn_i) || (!d_req_q && !d_deny_q), clk_i,
             rst_ni)
  `FV_ASSUME(m_brg_acc_rise, !(!d_acc_q && dev_qacceptn_i) || d_req_q, clk_i, rst_ni)
  // The bridge's QDENY rises only on a request not accepted and falls only on QREQn high
  `FV_ASSUME(m_brg_deny_rise, !(!d_deny_q && dev_qdeny_i) || (!d_req_q && d_acc_q), clk_i, rst_ni)
  `FV_ASSUME(m_brg_deny_fall, !(d_deny_q && !dev_qdeny_i) || d_req_q, clk_i, rst_ni)
  // The bridge never shows QDENY with QACCEPTn low
  `FV_ASSUME(m_brg_deny_acc, !(dev_qdeny_i && !dev_qacceptn_i), clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Controller side: the combiner keeps the Q-Channel device rules on every present port
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PORT-1:0] acc_fell;
  logic [NUM_PORT-1:0] acc_rose;
  logic [NUM_PORT-1:0] deny_rose;
  logic [NUM_PORT-1:0] deny_fell;

  assign acc_fell  = c_acc_q & ~ctl_qacceptn_o;
  assign acc_rose  = ~c_acc_q & ctl_qacceptn_o;
  assign deny_rose = ~c_deny_q & ctl_qdeny_o;
  assign deny_fell = c_deny_q & ~ctl_qdeny_o;

  // QACCEPTn falls only on a request (QREQn low, no deny) and rises only on QREQn high
  `FV_ASSERT(p_ctl_acc_fall, (acc_fell & ~(~c_req_q & ~c_deny_q)) == '0, clk_i, rst_ni)
  `FV_ASSERT(p_ctl_acc_rise, (acc_rose & ~c_req_q) == '0, clk_i, rst_ni)
  // QDENY rises only on a request not accepted and falls only on QREQn high
  `FV_ASSERT(p_ctl_deny_rise, (deny_rose & ~(~c_req_q & c_acc_q)) == '0, clk_i, rst_ni)
  `FV_ASSERT(p_ctl_deny_fall, (deny_fell & ~c_req_q) == '0, clk_i, rst_ni)
  // Never QDENY with QACCEPTn low
  `FV_ASSERT(p_ctl_deny_acc, (ctl_qdeny_o & ~ctl_qacceptn_o) == '0, clk_i, rst_ni)
  // Ports outside the mask answer nothing
  `FV_ASSERT(p_absent, ((ctl_qacceptn_o | ctl_qdeny_o | ctl_qactive_o) & ~PORT_MASK) == '0, clk_i,
             rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Bridge side: the combiner keeps the Q-Channel controller rule
  // ----------------------------------------------------------------------------------------------
  `FV_ASSERT(
      p_brg_qreqn,
      (dev_qreqn_o == d_req_q) || ((d_req_q == d_acc_q) && !d_deny_q) || (!d_req_q && d_deny_q),
      clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // N-to-1 rules
  // ----------------------------------------------------------------------------------------------
  // The bridge is quiescent (QREQn low, accepted) while any present controller is stopped
  `FV_ASSERT(p_held_quiet, (stopped == '0) || brg_stopped, clk_i, rst_ni)
  // The bridge's entry starts only for a controller request
  `FV_ASSERT(p_brg_entry_cause, !(d_req_q && !dev_qreqn_o) || (request_q != '0), clk_i, rst_ni)
  // The last controller to exit sees QACCEPTn rise only after the bridge's QACCEPTn rose (a
  // new bridge entry may already have started in the same cycle)
  `FV_ASSERT(p_last_exit,
             (acc_rose == '0) || ((~ctl_qacceptn_o & PORT_MASK) != '0) || dev_qacceptn_i, clk_i,
             rst_ni)
  // A controller is denied only after the bridge denied, and every controller then requesting
  // is denied with it
  `FV_ASSERT(p_deny_cause, (deny_rose == '0) || d_deny_q, clk_i, rst_ni)
  `FV_ASSERT(p_deny_all, (deny_rose == '0) || ((request_q & ~ctl_qdeny_o) == '0), clk_i, rst_ni)
  // A denied controller's QDENY falls only after the bridge's QDENY fell (since this controller
  // was denied; the bridge may already deny a later entry)
  logic [NUM_PORT-1:0] brg_deny_low_q;  // the bridge's QDENY was low since the port's QDENY rose

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      brg_deny_low_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORT; p++) begin
        if (deny_rose[p]) brg_deny_low_q[p] <= !dev_qdeny_i;
        else if (!dev_qdeny_i) brg_deny_low_q[p] <= 1'b1;
      end
    end
  end

  `FV_ASSERT(p_deny_end, (deny_fell & ~brg_deny_low_q) == '0, clk_i, rst_ni)
  // While another controller is stopped, an entry is accepted and an exit completed at once
  for (genvar p = 0; p < NUM_PORT; p++) begin : g_port
    if (PORT_MASK[p]) begin : g_on
      logic other_stopped_q;
      assign other_stopped_q = ((stopped_q & ~(NUM_PORT'(1) << p)) != '0);
      `FV_ASSERT(p_entry_held, !(request_q[p] && other_stopped_q) || !ctl_qacceptn_o[p], clk_i,
                 rst_ni)
      `FV_ASSERT(p_exit_held, !(exit_q[p] && other_stopped_q) || ctl_qacceptn_o[p], clk_i, rst_ni)
      // QACTIVE of the bridge, through the synchronizer (two to three cycles)
      `FV_ASSERT(p_qactive, (ctl_qactive_o[p] == d_act_q[1]) || (ctl_qactive_o[p] == d_act_q[2]),
                 clk_i, rst_ni)
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Covers
  // ----------------------------------------------------------------------------------------------
  // The two lowest present ports
  function automatic logic [NUM_PORT-1:0] two_lowest_f();
    logic        [NUM_PORT-1:0] m;
    int unsigned                n;
    m = '0;
    n = 0;
    for (int unsigned p = 0; p < NUM_PORT; p++) begin
      if (PORT_MASK[p] && n < 2) begin
        m[p] = 1'b1;
        n++;
      end
    end
    return m;
  endfunction

  localparam logic [NUM_PORT-1:0] TWO_LOWEST = two_lowest_f();

  logic brg_ran_q;  // the bridge has run (QACCEPTn high) since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) brg_ran_q <= 1'b0;
    else if (dev_qacceptn_i) brg_ran_q <= 1'b1;
  end

  // Every present controller stopped at once, after the bridge ran and entered again
  `FV_COVER(c_all_stopped, brg_ran_q && (stopped == PORT_MASK), clk_i, rst_ni)
  // An entry accepted while another controller holds the bridge
  `FV_COVER(c_entry_held, (acc_fell != '0) && ((stopped_q & ~acc_fell) != '0), clk_i, rst_ni)
  // The last exit, after the bridge ran
  `FV_COVER(c_last_exit, (acc_rose != '0) && ((~ctl_qacceptn_o & PORT_MASK) == '0), clk_i, rst_ni)
  // A bridge deny passed to two controllers at once
  `FV_COVER(c_deny_two, (deny_rose & TWO_LOWEST) == TWO_LOWEST, clk_i, rst_ni)
  // A denied controller completes (QDENY falls)
  `FV_COVER(c_deny_end, deny_fell != '0, clk_i, rst_ni)
  // A controller request while the bridge is still exiting (it waits for the exit)
  `FV_COVER(c_req_during_exit, (request_q != '0) && d_req_q && !d_acc_q, clk_i, rst_ni)

endmodule
