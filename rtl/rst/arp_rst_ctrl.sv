// Reset controller (aon_clk, with one release synchronizer per reset domain in its target clock).
// Function : system reset (warm and watchdog pins through arp_sync2, software system reset
//            pulse, thermal trip) asserts every reset domain, records its causes in the reset
//            reason register (replacing the previous value; reset only by power-on) and lasts
//            until MIN_HOLD aon_clk cycles after the last cause. Reset domain r is held by the
//            system reset, its software bit or its power domain's sequencer request; an aon
//            flop drives the asynchronous clear of its arp_rst_sync (ANDed with por_ni), so
//            assertion needs no target clock. Release rule: r releases when not held and every
//            lower-stage reset domain that is not held is released and acknowledged.
// Latency  : assertion at the edge after the cause (pins: after their synchronizer); release of
//            a stage at the edge after the lower stages are acknowledged, rst_no 2 target clock
//            edges later, acknowledged 2 to 3 aon_clk edges after that.
// Handshake: pd_rst_req_i / pd_rst_ack_o four-phase per power domain: the acknowledge rises
//            once every reset domain of d is asserted and falls once each is released and
//            acknowledged; a power domain with no reset domain answers in the next cycle.
module arp_rst_ctrl
  import arp_pkg::*;
#(
    parameter int unsigned                             NUM_PD   = 3,
    parameter int unsigned                             NUM_RST  = 4,
    parameter logic        [MAX_RST-1:0][PD_IDX_W-1:0] RST_PD   = '0,  // power domain of a reset
    parameter int unsigned                             MIN_HOLD = 32   // system reset, aon cycles
) (
    // Always-on clock and reset (power-on, released in aon_clk)
    input  logic                         aon_clk_i,
    input  logic                         aon_rst_ni,      // also sampled by assertions (disable)
    // Power-on reset pin: clears every release synchronizer directly
    input  logic                         por_ni,
    // DFT: reset synchronizers bypassed
    input  logic                         test_en_i,
    // Reset pins (asynchronous, active low)
    input  logic                         warm_rst_ni,
    input  logic                         wdog_rst_ni,
    // Software system reset (single-cycle pulse) and thermal trip (level)
    input  logic                         sys_rst_req_i,
    input  logic                         thermal_trip_i,
    // Registers: per reset domain configuration, status, reset reason
    input  arp_rst_cfg_t   [NUM_RST-1:0] cfg_i,
    output logic           [NUM_RST-1:0] released_o,
    output arp_rst_cause_t               reason_o,
    // Switch sequencers: reset of each power domain's reset domains (four-phase)
    input  logic           [ NUM_PD-1:0] pd_rst_req_i,
    output logic           [ NUM_PD-1:0] pd_rst_ack_o,
    // Reset domain outputs, released synchronously to each target clock
    input  logic           [NUM_RST-1:0] tgt_clk_i,
    output logic           [NUM_RST-1:0] rst_no
);

  `include "arp_assert.svh"

  localparam int unsigned HOLD_W = $clog2(MIN_HOLD + 1);

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_1
    $error("arp_rst_ctrl: NUM_PD out of range");
  end
  if (NUM_RST < 1 || NUM_RST > MAX_RST) begin : g_chk_2
    $error("arp_rst_ctrl: NUM_RST out of range");
  end
  if (MIN_HOLD < 1 || MIN_HOLD > 1024) begin : g_chk_3
    $error("arp_rst_ctrl: MIN_HOLD out of range");
  end
  for (genvar r = 0; r < NUM_RST; r++) begin : g_chk_rst
    if (32'(RST_PD[r]) >= NUM_PD) begin : g_chk_4
      $error("arp_rst_ctrl: RST_PD entry out of range");
    end
  end

  function automatic logic [NUM_PD-1:0][NUM_RST-1:0] f_pd_mask();
    logic [NUM_PD-1:0][NUM_RST-1:0] m;
    m = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      for (int unsigned r = 0; r < NUM_RST; r++) m[d][r] = (32'(RST_PD[r]) == d);
    end
    return m;
  endfunction

  localparam logic [NUM_PD-1:0][NUM_RST-1:0] PD_MASK = f_pd_mask();

  // ----------------------------------------------------------------------------------------------
  // System reset
  // ----------------------------------------------------------------------------------------------
  logic                        warm_s;  // pins synchronized (high: inactive)
  logic                        wdog_s;
  arp_rst_cause_t              cause;  // causes seen this cycle
  logic                        any_cause;
  logic                        sys_q;  // system reset in progress (hold running)
  logic           [HOLD_W-1:0] hold_q;  // hold cycles left after the last cause
  logic           [HOLD_W-1:0] hold_d;
  logic                        sys_act;  // system reset asserts every reset domain
  arp_rst_cause_t              reason_q;
  arp_rst_cause_t              reason_d;

  arp_sync2 #(
      .WIDTH    (2),
      .RESET_VAL(2'b11)
  ) u_pin_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   ({wdog_rst_ni, warm_rst_ni}),
      .q_o   ({wdog_s, warm_s})
  );

  always_comb begin
    cause         = '0;
    cause.warm    = !warm_s;
    cause.wdog    = !wdog_s;
    cause.sw_sys  = sys_rst_req_i;
    cause.thermal = thermal_trip_i;
    any_cause     = |cause;
    sys_act       = sys_q || any_cause;
  end

  // The hold restarts at every cause, so it ends MIN_HOLD cycles after the last one.
  always_comb begin
    hold_d = hold_q;
    if (any_cause) hold_d = HOLD_W'(MIN_HOLD - 1);
    else if (hold_q != '0) hold_d = hold_q - HOLD_W'(1);
  end

  // A new system reset replaces the reason; causes during the same reset are added to it.
  always_comb begin
    reason_d = reason_q;
    if (any_cause && !sys_q) reason_d = cause;
    else if (any_cause) reason_d = reason_q | cause;
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      sys_q    <= 1'b0;
      hold_q   <= '0;
      reason_q <= '{por: 1'b1, default: 1'b0};
    end else begin
      sys_q    <= any_cause || (sys_q && (hold_q != '0));
      hold_q   <= hold_d;
      reason_q <= reason_d;
    end
  end

  assign reason_o = reason_q;

  // ----------------------------------------------------------------------------------------------
  // Reset domains: hold, staged release, release synchronizers
  // ----------------------------------------------------------------------------------------------
  logic [  NUM_RST-1:0] held;  // reset domain must be asserted
  logic [  NUM_RST-1:0] assert_q;  // aon flop driving the synchronizer's asynchronous clear
  logic [  NUM_RST-1:0] assert_d;
  logic [  NUM_RST-1:0] arst_n;  // asynchronous clear of the release synchronizer
  logic [  NUM_RST-1:0] rel_ack;  // release acknowledge, synchronized to aon_clk
  logic [  NUM_RST-1:0] rel_ok;  // released and acknowledged
  logic [  NUM_RST-1:0] released_q;
  logic [NUM_STAGE-1:0] stage_done;  // every reset domain of the stage is held or released
  logic [NUM_STAGE-1:0] lower_ok;  // every lower stage is done
  logic [  NUM_RST-1:0] may_release;  // release rule met

  for (genvar r = 0; r < NUM_RST; r++) begin : g_rst
    localparam int unsigned PD = 32'(RST_PD[r]);

    assign held[r]   = sys_act || cfg_i[r].sw_assert || pd_rst_req_i[PD];
    // The AND cannot glitch high: por_ni low also resets assert_q (through aon_rst_ni), and
    // assert_q falls only from a flop edge.
    assign arst_n[r] = !assert_q[r] && por_ni;
    assign rel_ok[r] = !assert_q[r] && rel_ack[r];

    arp_rst_sync u_rst_sync (
        .clk_i     (tgt_clk_i[r]),
        .arst_ni   (arst_n[r]),
        .test_en_i (test_en_i),
        .rst_no    (rst_no[r]),
        .ack_clk_i (aon_clk_i),
        .ack_rst_ni(aon_rst_ni),
        .rel_ack_o (rel_ack[r])
    );
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_STAGE; s++) begin
      stage_done[s] = 1'b1;
      for (int unsigned r = 0; r < NUM_RST; r++) begin
        if (32'(cfg_i[r].stage) == s && !held[r] && !rel_ok[r]) stage_done[s] = 1'b0;
      end
    end
  end

  always_comb begin
    logic ok;
    ok = 1'b1;
    for (int unsigned s = 0; s < NUM_STAGE; s++) begin
      lower_ok[s] = ok;
      ok          = ok && stage_done[s];
    end
  end

  // Assert while held; once released, stay released until held again.
  always_comb begin
    for (int unsigned r = 0; r < NUM_RST; r++) begin
      may_release[r] = !held[r] && lower_ok[cfg_i[r].stage];
      assert_d[r]    = held[r] || (assert_q[r] && !may_release[r]);
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      assert_q   <= '1;
      released_q <= '0;
    end else begin
      assert_q   <= assert_d;
      released_q <= rel_ok;
    end
  end

  assign released_o = released_q;

  // ----------------------------------------------------------------------------------------------
  // Power domain acknowledges
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0] pd_ack_q;

  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd
    localparam logic [NUM_RST-1:0] MASK = PD_MASK[d];
    logic all_asserted;
    logic all_released;

    assign all_asserted = &(~MASK | (assert_q & ~rel_ack));
    assign all_released = &(~MASK | rel_ok);

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        pd_ack_q[d] <= 1'b1;
      end else if (pd_rst_req_i[d] && all_asserted) begin
        pd_ack_q[d] <= 1'b1;
      end else if (!pd_rst_req_i[d] && all_released) begin
        pd_ack_q[d] <= 1'b0;
      end
    end

    // The acknowledge follows the request's level only.
    `ARP_ASSERT(a_ack_rise, $rose(pd_ack_q[d]) |-> $past(pd_rst_req_i[d]), aon_clk_i, aon_rst_ni)
    `ARP_ASSERT(a_ack_fall, $fell(pd_ack_q[d]) |-> $past(!pd_rst_req_i[d]), aon_clk_i, aon_rst_ni)
    // Four-phase: the request is not withdrawn before the acknowledge follows it.
    `ARP_ASSERT(a_req_hold,
                pd_rst_req_i[d] != pd_ack_q[d] |=> pd_rst_req_i[d] == $past(pd_rst_req_i[d]),
                aon_clk_i, aon_rst_ni)
  end

  assign pd_rst_ack_o = pd_ack_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RST; r++) begin : g_rst_chk
    // A held reset domain is asserted from the next edge.
    `ARP_ASSERT(a_held_asserts, held[r] |=> assert_q[r], aon_clk_i, aon_rst_ni)
    // Release only when not held and every lower stage is done.
    `ARP_ASSERT(a_release_order, $fell(assert_q[r]) |-> $past(may_release[r]), aon_clk_i,
                aon_rst_ni)
  end
  // The power-on cause is recorded only by power-on.
  `ARP_ASSERT(a_por_only, !reason_q.por |=> !reason_q.por, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_out_known, {assert_q, pd_ack_q, reason_q, released_q}, aon_clk_i, aon_rst_ni)

endmodule
