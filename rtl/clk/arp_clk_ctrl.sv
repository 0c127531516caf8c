// Clock controller (aon_clk).
// Function : one arp_clk_chan per gated clock (Q-Channel, gate arm, idle auto-gating, source and
//            ratio offers, forced release). Here: the target source and ratio of every clock
//            (registers, with the PLL fallback moving clocks on a PLL to the reference clock and
//            the DVFS ratio of a clock's DVFS domain once the DVFS controller has set one), the
//            per power domain aggregation of the clock states (registered) and the DVFS and PLL
//            hook acknowledges (registered).
// Latency  : dom_rsp_o one cycle after the last clock of the domain reaches the request; a
//            domain with no clock answers in the next cycle. Hook acknowledges one cycle after
//            the last clock concerned has its new configuration in use.
// Handshake: dom_req_i / dom_rsp_o state match; dvfs_div_req_i / dvfs_div_ack_o and
//            pll_fallback_req_i / pll_fallback_ack_o four-phase (request held until the
//            acknowledge follows it).
module arp_clk_ctrl
  import arp_pkg::*;
#(
    parameter int unsigned                                NUM_PD   = 3,
    parameter int unsigned                                NUM_CLK  = 8,
    parameter int unsigned                                NUM_PLL  = 2,
    parameter int unsigned                                NUM_DVFS = 1,
    parameter logic        [ MAX_CLK-1:0][  PD_IDX_W-1:0] CLK_PD   = '0,  // power domain of a clock
    parameter logic        [ MAX_CLK-1:0][DVFS_IDX_W-1:0] CLK_DVFS = '1,  // DVFS domain or NONE
    parameter logic        [MAX_DVFS-1:0][ PLL_IDX_W-1:0] DVFS_PLL = '0   // PLL of a DVFS domain
) (
    // Always-on clock and reset
    input logic aon_clk_i,
    input logic aon_rst_ni,  // also sampled by assertions (disable)
    // Registers: per-clock configuration and status, acknowledge timeout
    input arp_clk_cfg_t [NUM_CLK-1:0] cfg_i,
    output arp_clk_sts_t [NUM_CLK-1:0] sts_o,
    input logic [TIMEOUT_W-1:0] ack_timeout_i,
    // Switch sequencers: domain clock requests (state match)
    input arp_clk_dom_req_t [NUM_PD-1:0] dom_req_i,
    output arp_clk_dom_rsp_t [NUM_PD-1:0] dom_rsp_o,
    // DVFS controller: ratio of every clock of a DVFS domain (four-phase)
    input logic [NUM_DVFS-1:0] dvfs_div_req_i,
    input logic [NUM_DVFS-1:0][DIV_W-1:0] dvfs_div_m1_i,
    output logic [NUM_DVFS-1:0] dvfs_div_ack_o,
    // PLL manager: clocks of a PLL to the reference clock while requested (four-phase)
    input logic [NUM_PLL-1:0] pll_fallback_req_i,
    output logic [NUM_PLL-1:0] pll_fallback_ack_o,
    // Clock Q-Channels (inputs asynchronous)
    output logic [NUM_CLK-1:0] qreqn_o,
    input logic [NUM_CLK-1:0] qacceptn_i,
    input logic [NUM_CLK-1:0] qdeny_i,
    input logic [NUM_CLK-1:0] qactive_i,
    // Clock generators (aon side)
    output arp_clkgen_ctl_t [NUM_CLK-1:0] gen_ctl_o,
    input arp_clkgen_sts_t [NUM_CLK-1:0] gen_sts_i
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_1
    $error("arp_clk_ctrl: NUM_PD out of range");
  end
  if (NUM_CLK < 1 || NUM_CLK > MAX_CLK) begin : g_chk_2
    $error("arp_clk_ctrl: NUM_CLK out of range");
  end
  if (NUM_PLL < 1 || NUM_PLL > MAX_PLL) begin : g_chk_3
    $error("arp_clk_ctrl: NUM_PLL out of range");
  end
  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_4
    $error("arp_clk_ctrl: NUM_DVFS out of range");
  end
  for (genvar c = 0; c < NUM_CLK; c++) begin : g_chk_clk
    if (32'(CLK_PD[c]) >= NUM_PD) begin : g_chk_5
      $error("arp_clk_ctrl: CLK_PD entry out of range");
    end
    if (CLK_DVFS[c] != DVFS_NONE && 32'(CLK_DVFS[c]) >= NUM_DVFS) begin : g_bad_dvfs
      $error("arp_clk_ctrl: CLK_DVFS entry out of range");
    end
  end
  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_chk_dvfs
    if (32'(DVFS_PLL[k]) >= NUM_PLL) begin : g_chk_6
      $error("arp_clk_ctrl: DVFS_PLL entry out of range");
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Static membership masks
  // ----------------------------------------------------------------------------------------------
  function automatic logic [NUM_PD-1:0][NUM_CLK-1:0] f_pd_mask();
    logic [NUM_PD-1:0][NUM_CLK-1:0] m;
    m = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      for (int unsigned c = 0; c < NUM_CLK; c++) m[d][c] = (32'(CLK_PD[c]) == d);
    end
    return m;
  endfunction

  function automatic logic [NUM_DVFS-1:0][NUM_CLK-1:0] f_dvfs_mask();
    logic [NUM_DVFS-1:0][NUM_CLK-1:0] m;
    m = '0;
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      for (int unsigned c = 0; c < NUM_CLK; c++) m[k][c] = (32'(CLK_DVFS[c]) == k);
    end
    return m;
  endfunction

  localparam logic [NUM_PD-1:0][NUM_CLK-1:0] PD_MASK = f_pd_mask();
  localparam logic [NUM_DVFS-1:0][NUM_CLK-1:0] DVFS_MASK = f_dvfs_mask();

  // ----------------------------------------------------------------------------------------------
  // Per clock: target configuration and control channel
  // ----------------------------------------------------------------------------------------------
  logic [ NUM_CLK-1:0]              at_stop;
  logic [ NUM_CLK-1:0]              at_open;
  logic [ NUM_CLK-1:0]              at_run;
  logic [ NUM_CLK-1:0]              denied;
  logic [ NUM_CLK-1:0]              idle;
  logic [ NUM_CLK-1:0]              settled;
  logic [ NUM_CLK-1:0][  SRC_W-1:0] src_map;  // register source, out-of-range -> reference
  logic [ NUM_CLK-1:0][  SRC_W-1:0] tgt_src;
  logic [ NUM_CLK-1:0][  DIV_W-1:0] tgt_div;
  logic [ NUM_PLL-1:0][NUM_CLK-1:0] pll_member;  // clock c is configured on PLL p
  logic [ NUM_PLL-1:0][NUM_CLK-1:0] pll_active;  // generator c uses PLL p, or a change to it flies
  logic [NUM_DVFS-1:0]              dvfs_own_q;  // DVFS domain k has set a ratio
  logic [NUM_DVFS-1:0][  DIV_W-1:0] dvfs_div_q;  // last ratio set by DVFS domain k

  for (genvar c = 0; c < NUM_CLK; c++) begin : g_clk
    localparam int unsigned PD = 32'(CLK_PD[c]);
    logic               fallback;  // the clock's PLL is in fallback
    logic [NUM_PLL-1:0] on_pll;  // one-hot PLL of the clock, or zero for the reference clock

    assign src_map[c] = (32'(cfg_i[c].src) > NUM_PLL) ? '0 : cfg_i[c].src;
    for (genvar p = 0; p < NUM_PLL; p++) begin : g_member
      assign on_pll[p] = (32'(src_map[c]) == p + 1);
      assign pll_member[p][c] = on_pll[p];
      // In use by the generator, or offered / in flight to it (a configuration change pending)
      assign pll_active[p][c] = (32'(sts_o[c].src) == p + 1) ||
          (sts_o[c].cfg_busy && (32'(gen_ctl_o[c].src) == p + 1));
    end
    assign fallback   = |(pll_fallback_req_i & on_pll);
    assign tgt_src[c] = fallback ? '0 : src_map[c];

    if (CLK_DVFS[c] != DVFS_NONE) begin : g_dvfs
      localparam int unsigned K = 32'(CLK_DVFS[c]);
      assign tgt_div[c] = dvfs_own_q[K] ? dvfs_div_q[K] : cfg_i[c].div_m1;
    end else begin : g_no_dvfs
      assign tgt_div[c] = cfg_i[c].div_m1;
    end

    arp_clk_chan u_chan (
        .aon_clk_i    (aon_clk_i),
        .aon_rst_ni   (aon_rst_ni),
        .dom_req_i    (dom_req_i[PD].state),
        .autogate_en_i(cfg_i[c].autogate_en),
        .hyst_i       (cfg_i[c].hyst),
        .tgt_src_i    (tgt_src[c]),
        .tgt_div_m1_i (tgt_div[c]),
        .ack_timeout_i(ack_timeout_i),
        .at_stop_o    (at_stop[c]),
        .at_open_o    (at_open[c]),
        .at_run_o     (at_run[c]),
        .denied_o     (denied[c]),
        .idle_o       (idle[c]),
        .settled_o    (settled[c]),
        .sts_o        (sts_o[c]),
        .qreqn_o      (qreqn_o[c]),
        .qacceptn_i   (qacceptn_i[c]),
        .qdeny_i      (qdeny_i[c]),
        .qactive_i    (qactive_i[c]),
        .gen_ctl_o    (gen_ctl_o[c]),
        .gen_sts_i    (gen_sts_i[c])
    );
  end

  // ----------------------------------------------------------------------------------------------
  // Per power domain: aggregate clock states (registered)
  // ----------------------------------------------------------------------------------------------
  arp_clk_dom_rsp_t [NUM_PD-1:0] rsp_q;

  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd
    localparam logic [NUM_CLK-1:0] MASK = PD_MASK[d];

    if (MASK == '0) begin : g_no_clk
      // No clock: the request is answered in the next cycle, never denied or idle.
      always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
        if (!aon_rst_ni) begin
          rsp_q[d] <= '{state: CLKD_STOP, denied: 1'b0, idle: 1'b0};
        end else begin
          rsp_q[d] <= '{state: dom_req_i[d].state, denied: 1'b0, idle: 1'b0};
        end
      end
    end else begin : g_clk_agg
      logic         all_stop;
      logic         all_open;
      logic         all_run;
      logic         all_idle;
      logic         any_denied;
      arp_clk_dom_e state_d;

      assign all_stop   = &(at_stop | ~MASK);
      assign all_open   = &(at_open | ~MASK);
      assign all_run    = &(at_run | ~MASK);
      assign all_idle   = &(idle | ~MASK);
      assign any_denied = |(denied & MASK);

      // A denied stop is reported until the request is back at RUN and every clock of the
      // domain has returned to RUN: the clocks that accepted the stop exit after the deny, and
      // the sequencer must not let the devices exit before they run again.
      logic deny_hold_d;

      assign deny_hold_d = (rsp_q[d].denied || any_denied) &&
          !((dom_req_i[d].state == CLKD_RUN) && all_run && !any_denied);

      // The reported state is the last one every clock reached (RUN stays reported after a
      // denied stop).
      always_comb begin
        state_d = rsp_q[d].state;
        unique case (dom_req_i[d].state)
          CLKD_STOP: if (all_stop) state_d = CLKD_STOP;
          CLKD_OPEN: if (all_open) state_d = CLKD_OPEN;
          default:   if (all_run) state_d = CLKD_RUN;
        endcase
      end

      always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
        if (!aon_rst_ni) begin
          rsp_q[d] <= '{state: CLKD_STOP, denied: 1'b0, idle: 1'b0};
        end else begin
          rsp_q[d].state  <= state_d;
          rsp_q[d].denied <= deny_hold_d;
          rsp_q[d].idle   <= (dom_req_i[d].state == CLKD_RUN) && all_idle;
        end
      end
    end
  end

  assign dom_rsp_o = rsp_q;

  // ----------------------------------------------------------------------------------------------
  // DVFS hook: capture the ratio at the request, acknowledge once every clock uses it
  // ----------------------------------------------------------------------------------------------
  logic [NUM_DVFS-1:0] dvfs_busy_q;
  logic [NUM_DVFS-1:0] dvfs_ack_q;

  for (genvar k = 0; k < NUM_DVFS; k++) begin : g_dvfs_hook
    logic start;
    logic done;

    assign start = dvfs_div_req_i[k] && !dvfs_ack_q[k] && !dvfs_busy_q[k];
    assign done  = &(settled | ~DVFS_MASK[k]);

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        dvfs_own_q[k]  <= 1'b0;
        dvfs_busy_q[k] <= 1'b0;
        dvfs_ack_q[k]  <= 1'b0;
      end else begin
        if (start) dvfs_own_q[k] <= 1'b1;
        if (start) dvfs_busy_q[k] <= 1'b1;
        else if (done) dvfs_busy_q[k] <= 1'b0;
        if (!dvfs_div_req_i[k]) dvfs_ack_q[k] <= 1'b0;
        else if (dvfs_busy_q[k] && done) dvfs_ack_q[k] <= 1'b1;
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        dvfs_div_q[k] <= '0;
      end else if (start) begin
        dvfs_div_q[k] <= dvfs_div_m1_i[k];
      end
    end

    `ARP_ASSERT(a_dvfs_req_hold, dvfs_div_req_i[k] && !dvfs_ack_q[k] |=> dvfs_div_req_i[k],
                aon_clk_i, aon_rst_ni)
    `ARP_ASSERT(a_dvfs_ack_rise, $rose(dvfs_ack_q[k]) |-> dvfs_div_req_i[k], aon_clk_i, aon_rst_ni)
  end

  assign dvfs_div_ack_o = dvfs_ack_q;

  // ----------------------------------------------------------------------------------------------
  // PLL hook: acknowledge high once every clock on the PLL runs on the reference clock, low once
  // they are all back on the PLL. Going to the reference clock, a clock counts while its register
  // selects the PLL and also while its generator still uses the PLL or a change to or from it is
  // in flight (software moved the clock off the PLL meanwhile): the PLL output, which the PLL
  // manager may remove after the acknowledge, is never removed under a clock that uses it.
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PLL-1:0] pll_ack_q;

  for (genvar p = 0; p < NUM_PLL; p++) begin : g_pll_hook
    logic done;

    assign done = pll_fallback_req_i[p] ? &(settled | ~(pll_member[p] | pll_active[p])) :
        &(settled | ~pll_member[p]);

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        pll_ack_q[p] <= 1'b0;
      end else if (pll_fallback_req_i[p] != pll_ack_q[p]) begin
        pll_ack_q[p] <= done ? pll_fallback_req_i[p] : pll_ack_q[p];
      end
    end

    // Four-phase: the request is not withdrawn before the acknowledge follows it.
    `ARP_ASSERT(a_pll_req_hold,
                pll_fallback_req_i[p] != pll_ack_q[p] |=> pll_fallback_req_i[p] == $past(
                    pll_fallback_req_i[p]
                ),
                aon_clk_i, aon_rst_ni)
    // The acknowledge of a fallback rises only with no generator using the PLL or changing to it
    `ARP_ASSERT(a_pll_ack_unused, $rose(pll_ack_q[p]) |-> $past(pll_active[p] == '0), aon_clk_i,
                aon_rst_ni)
  end

  assign pll_fallback_ack_o = pll_ack_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd_chk
    `ARP_ASSERT(a_req_valid, dom_req_i[d].state != 2'd3, aon_clk_i, aon_rst_ni)
    `ARP_ASSERT(a_rsp_valid, rsp_q[d].state != 2'd3, aon_clk_i, aon_rst_ni)
  end
  `ARP_ASSERT_KNOWN(a_dom_rsp_known, rsp_q, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_hook_ack_known, {dvfs_ack_q, pll_ack_q}, aon_clk_i, aon_rst_ni)

endmodule
