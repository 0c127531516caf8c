// Clock generator of one gated output clock.
// Function : glitch-free source mux over the reference clock and the PLLs, integer divider
//            (ratio 1 to 16) and the output clock gate. An aon_clk sequencer applies a
//            configuration (mux select: an aon register held until the mux reports the switch
//            done; ratio: through arp_hs_cdc to the mux output, applied at a period boundary).
//            Gate enable = NOT (gate_arm AND QACCEPTn low), both synchronized on the mux output,
//            registered there at edges after which the divider output is low; its state returns
//            to aon. A per-source activity detector (aon ping, echo through each source) tells a
//            stopped source (no echo for a 64-cycle window) from a running one (12.5 MHz or more).
// Latency  : the last clk_o rising edge after QACCEPTn falls is at most the third source edge
//            after the pin (fourth with late resolution). Configuration: microarchitecture.
// Handshake: ctl_i.cfg_valid / sts_o.cfg_ready valid/ready; cfg_ready is low from the transfer
//            until the change is complete. A ratio increase goes before a source switch, a
//            decrease after it. ctl_i.force_rel (sw_busy for ack_timeout cycles) is acted on only
//            with the awaited source seen stopped (rel); rel is registered (frc_q), which clears
//            the other sources' enables and holds the divider at ratio 16. Forced in a ratio
//            increase: the new source is selected first. Forced with no enable on: the change is
//            given up (parked, ready, select kept). Droop throttle: droop_i and the aon enable
//            and hold, synchronized on the mux output, double the ratio (at most 16).
module arp_clk_gen
  import arp_pkg::*;
#(
    parameter int unsigned NUM_SRC = 3  // reference clock and every PLL
) (
    // Always-on clock and reset
    input  logic                          aon_clk_i,
    input  logic                          aon_rst_ni,     // also sampled by assertions (disable)
    // Clock sources: 0 reference clock, 1 + p PLL p
    input  logic            [NUM_SRC-1:0] src_clk_i,
    // DFT: output gate transparent, reset synchronizers bypassed
    input  logic                          dft_test_en_i,
    // Clock controller (aon_clk)
    input  arp_clkgen_ctl_t               ctl_i,
    output arp_clkgen_sts_t               sts_o,
    // QACCEPTn of the clock's device (asynchronous)
    input  logic                          qacceptn_i,
    // Droop throttle of the clock's DVFS domain: the detector's input (asynchronous) and the aon
    // throttle unit's enable and hold (aon_clk levels); all low for a clock of no DVFS domain
    input  logic                          droop_i,
    input  logic                          thr_en_i,
    input  logic                          thr_hold_i,
    // Gated output clock and the divider output before the gate
    output logic                          clk_o,
    output logic                          clk_free_o
);

  `include "arp_assert.svh"

  localparam int unsigned SEL_W = $clog2(NUM_SRC);
  // aon_clk cycles a forced switch waits, with every enable seen off, for the new source's enable
  // before its own timeout restarts: a running source turns on within three of its edges plus the
  // synchronizers (16 cycles for a source of 50 MHz), so a switch onto a running source is never
  // restarted and keeps one timeout in all.
  localparam int unsigned FRC_SETTLE = 32;
  localparam int unsigned SETTLE_W = $clog2(FRC_SETTLE + 1);
  // Activity window, aon_clk cycles: a source is seen stopped after a whole window with no echo.
  // The round trip of a running source of 12.5 MHz (16 aon_clk cycles) is at most 3 source cycles
  // plus 3 aon_clk cycles (51 cycles), so every window holds a return of a running source.
  localparam int unsigned ACT_WIN = 64;
  localparam int unsigned WIN_W = $clog2(ACT_WIN);

  if (NUM_SRC < 2 || NUM_SRC > MAX_PLL + 1) begin : g_chk_1
    $error("arp_clk_gen: NUM_SRC out of range");
  end
  if (SEL_W > SRC_W) begin : g_chk_2
    $error("arp_clk_gen: source select wider than the configuration field");
  end
  if (ACT_WIN != (1 << WIN_W)) begin : g_chk_3
    $error("arp_clk_gen: the activity window must be a power of two");
  end

  // Configuration sequencer states (aon_clk)
  typedef enum logic [2:0] {
    GS_IDLE     = 3'd0,  // ready for a configuration
    GS_DIV_REQ  = 3'd1,  // ratio offered to the crossing
    GS_DIV_WAIT = 3'd2,  // waiting for the divider's completion toggle
    GS_SW_START = 3'd3,  // waiting for force_rel low, then the new select is driven
    GS_SW_WAIT  = 3'd4,  // select held, waiting for the mux enables to show the switch done
    GS_DONE     = 3'd5,  // nothing (left) to change: ready next cycle
    GS_SW_PARK  = 3'd6   // switch onto a source that stopped: select kept, ready for a new one
  } gen_state_e;

  // ----------------------------------------------------------------------------------------------
  // Output domain resets: por-derived aon_rst_ni released in the mux output clock, and the
  // divider hold
  // ----------------------------------------------------------------------------------------------
  logic mux_clk;  // source mux output: divider, gate enable logic
  logic div_clk;  // divider output: the gated clock's root, reset release synchronizers of targets
  logic mux_rst_n;
  logic frc_q;  // forced release applied to the mux chains and the divider hold (aon)
  logic hold_req_n;  // divider hold request: power-on reset or a forced release (aon)
  logic hold_n;  // divider hold, released in the mux output clock
  logic unused_rel_ack_mux;
  logic unused_rel_ack_hold;

  arp_rst_sync u_mux_rst_sync (
      .clk_i     (mux_clk),
      .arst_ni   (aon_rst_ni),
      .test_en_i (dft_test_en_i),
      .rst_no    (mux_rst_n),
      .ack_clk_i (aon_clk_i),
      .ack_rst_ni(aon_rst_ni),
      .rel_ack_o (unused_rel_ack_mux)
  );

  // Divider hold: asserted with frc_q, at the same aon edge that clears the old source's enable
  // chain, so the mux output is stopped when it acts (the old source has stopped, and the new one
  // turns on only after the old enable is off and its own synchronizer); released two mux output
  // edges after frc_q falls, that is once the switch is done. frc_q is a flop output reset by
  // aon_rst_ni (it falls only after aon_rst_ni has fallen), so this AND does not glitch.
  assign hold_req_n = aon_rst_ni & ~frc_q;

  arp_rst_sync u_hold_sync (
      .clk_i     (mux_clk),
      .arst_ni   (hold_req_n),
      .test_en_i (dft_test_en_i),
      .rst_no    (hold_n),
      .ack_clk_i (aon_clk_i),
      .ack_rst_ni(aon_rst_ni),
      .rel_ack_o (unused_rel_ack_hold)
  );

  // ----------------------------------------------------------------------------------------------
  // Configuration sequencer (aon_clk)
  // ----------------------------------------------------------------------------------------------
  gen_state_e                st_q;
  gen_state_e                st_d;
  logic                      ready_q;  // sts_o.cfg_ready
  logic                      sw_busy_q;  // sts_o.sw_busy
  logic       [   SEL_W-1:0] sel_q;  // mux select, held stable during a switch
  logic       [   SEL_W-1:0] src_tgt_q;  // requested source
  logic       [   DIV_W-1:0] div_tgt_q;  // requested ratio minus one
  logic       [   DIV_W-1:0] div_cur_q;  // ratio in use by the divider
  logic                      tgl_exp_q;  // completion toggle value expected after the transfer
  logic       [ NUM_SRC-1:0] en_sync;  // mux source enables, synchronized to aon_clk
  logic                      tgl_sync;  // divider completion toggle, synchronized to aon_clk
  logic                      hs_valid;  // ratio offered to the crossing
  logic                      hs_ready;
  logic                      accept;  // a configuration is taken this cycle
  logic       [   SEL_W-1:0] src_new;  // ctl_i.src mapped into range
  logic                      need_sw;  // accepted configuration changes the source
  logic                      need_div;  // accepted configuration changes the ratio
  logic                      div_first;  // ratio increase: divide first, then switch
  logic                      sw_done;  // mux enables one-hot at the select
  logic                      div_done;  // divider has applied the transferred ratio
  logic                      start_sw;  // drive the new select this cycle
  logic                      div_acc;  // crossing takes the ratio this cycle
  logic                      sw_pend;  // the accepted configuration still has a switch to do
  logic                      forced_q;  // the divider was held since the last ratio transfer
  logic                      forced_d;
  logic                      frc_d;
  logic                      frc_sw;  // forced release during a ratio increase, old enable on
  logic                      old_on;  // the selected source's enable is seen on
  logic                      pre_q;  // a forced release has happened since power-on reset
  logic                      park;  // forced release with no source enabled: the new one stopped
  logic                      park_div;  // forced release in a ratio wait: the source in use stopped
  logic                      resume;  // parked: every awaited mux-output event has come
  logic                      waiting_d;  // the next state waits for mux-output edges
  logic                      restart;  // a wait starts again: sw_busy low for this cycle
  logic       [SETTLE_W-1:0] settle_q;  // cycles of a forced switch with every enable seen off
  logic                      settled_off;  // FRC_SETTLE such cycles: the new source has stopped
  gen_state_e                st_after;  // the state after a completed switch

  // ----------------------------------------------------------------------------------------------
  // Source activity detectors (aon_clk; the echo synchronizer in each source's clock). A ping
  // level goes to source i and comes back; when the echo equals the ping it is inverted (the next
  // round trip) and the window's activity flag is set. A level handshake: a source faster than
  // aon_clk cannot alias into a steady sample. At the end of each window a source with no return
  // in it is seen stopped (stp_q), one with a return running. Reset: every source seen running
  // (a release waits for a whole window without an echo).
  // ----------------------------------------------------------------------------------------------
  logic       [   WIN_W-1:0] win_q;  // free-running window counter
  logic                      win_end;  // last cycle of a window
  logic       [ NUM_SRC-1:0] ping_q;  // ping level sent to each source
  logic       [ NUM_SRC-1:0] echo;  // ping synchronized in each source's own clock
  logic       [ NUM_SRC-1:0] echo_sync;  // echo synchronized back to aon_clk
  logic       [ NUM_SRC-1:0] ret;  // the echo of the current ping has returned
  logic       [ NUM_SRC-1:0] act_q;  // a return in the current window
  logic       [ NUM_SRC-1:0] stp_q;  // no return in the last whole window: source seen stopped

  for (genvar i = 0; i < NUM_SRC; i++) begin : g_act
    arp_sync2 #(
        .WIDTH    (1),
        .RESET_VAL(1'b0)
    ) u_echo_sync (
        .clk_i (src_clk_i[i]),
        .rst_ni(aon_rst_ni),
        .d_i   (ping_q[i]),
        .q_o   (echo[i])
    );
  end

  arp_sync2 #(
      .WIDTH    (NUM_SRC),
      .RESET_VAL('0)
  ) u_ret_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (echo),
      .q_o   (echo_sync)
  );

  assign ret     = ~(echo_sync ^ ping_q);
  assign win_end = (win_q == '1);

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      win_q <= '0;
    end else begin
      win_q <= win_q + 1'b1;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      ping_q <= '0;
    end else begin
      ping_q <= ping_q ^ ret;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      act_q <= '0;
      stp_q <= '0;
    end else if (win_end) begin
      act_q <= '0;
      stp_q <= ~(act_q | ret);
    end else begin
      act_q <= act_q | ret;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // The release acted on: force_rel (a timeout) with the source the wait depends on seen
  // stopped. In the ratio waits that is the selected source (the old one before a switch, the
  // one in use otherwise); in a switch, every other source whose enable is still seen on (the
  // old one, keeping the new one off), or the new, selected one once no other enable is on. Once
  // applied (frc_q) it stays while force_rel does: the old enable cleared, the new source may run
  // with the divider held, and the release must not drop until the wait ends.
  // ----------------------------------------------------------------------------------------------
  logic [NUM_SRC-1:0] sel_dec;  // sel_q decoded
  logic [NUM_SRC-1:0] oth_on;  // enables seen on other than the selected source's
  logic               sel_stp;  // the selected source is seen stopped
  logic               oth_stp;  // every other source whose enable is seen on is seen stopped
  logic               stop_ok;  // the source(s) the current wait depends on are seen stopped
  logic               rel;  // the release acted on

  assign sel_dec = NUM_SRC'(1) << sel_q;
  assign oth_on  = en_sync & ~sel_dec;
  assign sel_stp = |(stp_q & sel_dec);
  assign oth_stp = ((oth_on & ~stp_q) == '0);

  always_comb begin
    unique case (st_q)
      GS_DIV_REQ, GS_DIV_WAIT: stop_ok = sel_stp;
      GS_SW_WAIT:              stop_ok = (oth_on != '0) ? oth_stp : sel_stp;
      default:                 stop_ok = 1'b0;
    endcase
  end

  assign rel = ctl_i.force_rel && (stop_ok || frc_q);

  assign accept = ctl_i.cfg_valid && ready_q;
  assign src_new = (32'(ctl_i.src) < NUM_SRC) ? SEL_W'(ctl_i.src) : '0;
  assign need_sw = (src_new != sel_q);
  assign need_div = (ctl_i.div_m1 != div_cur_q) || forced_q;
  assign div_first = need_div && (ctl_i.div_m1 > div_cur_q);
  assign sw_done = (en_sync == (NUM_SRC'(1) << sel_q));
  assign div_done = (tgl_sync == tgl_exp_q);
  assign hs_valid = (st_q == GS_DIV_REQ);
  assign div_acc = hs_valid && hs_ready;
  assign sw_pend = (src_tgt_q != sel_q);
  assign old_on = en_sync[sel_q];
  // A forced release that arrives while a ratio increase waits on a stopped old source whose
  // enable is still on: the new select is driven at once, and the registered release follows one
  // edge later and clears the old enable, which was blocking the new source. If the old enable
  // is off (a source that never ran since power-on reset) nothing blocks the new source, so the
  // release is applied first, with the mux output stopped, and the select follows in SW_START.
  assign frc_sw = (st_q == GS_DIV_WAIT) && !div_done && sw_pend && rel && !frc_q && old_on;
  assign start_sw = ((st_q == GS_SW_START) && !ctl_i.force_rel && !frc_q) || frc_sw;
  // A forced release that finds no source enabled in a switch: the old enable fell normally but
  // the new source stopped before its enable rose (lock lost during the switch). The mux output is
  // stopped and stays so until that source runs again, so the switch is given up and the sequencer
  // parks, ready: a new configuration (the controller's fallback to the reference clock) is taken
  // from there, with the divider's ratio unknown (held), as after any forced release.
  assign park = (st_q == GS_SW_WAIT) && rel && !frc_q && (en_sync == '0);
  // A forced release in a wait that only mux-output edges can end, with no switch left to force:
  // a ratio change on the source in use (or one left in flight by a completed switch) that is
  // not applied, or a crossing that does not return ready. The source in use has stopped, so the
  // change is given up the same way (parked, ready, select kept, divider held).
  assign park_div = rel && !frc_q &&
      (((st_q == GS_DIV_WAIT) && !sw_pend && !div_done) || (st_q == GS_DIV_REQ));
  // Parked, the change resumes only once every event it waits for has come, each of which needs
  // edges of the selected source: its enable on, the ratio in flight applied, the crossing ready.
  assign resume = (st_q == GS_SW_PARK) && sw_done && div_done && hs_ready;

  // After a completed switch: a ratio transfer left in flight by a forced switch completes first;
  // a held divider runs at ratio 16 and gets the ratio again.
  always_comb begin
    if (!div_done) st_after = GS_DIV_WAIT;
    else if (forced_q || (div_tgt_q != div_cur_q)) st_after = GS_DIV_REQ;
    else st_after = GS_IDLE;
  end

  // Ordering: a ratio increase goes before the switch and a decrease after it, so the frequency
  // in between is below both the old and the new one.
  always_comb begin
    st_d = st_q;
    unique case (st_q)
      GS_IDLE, GS_SW_PARK: begin
        // Parked, the selected source may run again with no new configuration: the switch then
        // completes as usual (the ratio is sent again, the divider having been held).
        if (accept) begin
          if (need_div && (div_first || !need_sw)) st_d = GS_DIV_REQ;
          else if (need_sw) st_d = GS_SW_START;
          else st_d = GS_DONE;
        end else if (resume) begin
          st_d = st_after;
        end
      end
      GS_DIV_REQ: begin
        if (div_acc) st_d = GS_DIV_WAIT;
        else if (park_div) st_d = GS_SW_PARK;
      end
      GS_DIV_WAIT: begin
        // A ratio increase ahead of a switch cannot complete on a stopped old source: once the
        // controller forces the release, switch first; the ratio transfer still in the
        // crossing completes on the new source. After a hold the ratio is sent again, as the
        // completed transfer may have been applied before the hold.
        if (div_done) begin
          if (sw_pend) st_d = GS_SW_START;
          else if (forced_q) st_d = GS_DIV_REQ;
          else st_d = GS_IDLE;
        end else if (frc_sw) begin
          st_d = GS_SW_WAIT;
        end else if (sw_pend && rel) begin
          st_d = GS_SW_START;
        end else if (park_div) begin
          st_d = GS_SW_PARK;
        end
      end
      GS_SW_START: if (start_sw) st_d = GS_SW_WAIT;
      GS_SW_WAIT: begin
        if (sw_done) st_d = st_after;
        else if (park) st_d = GS_SW_PARK;
      end
      GS_DONE:     st_d = GS_IDLE;
      default:     st_d = GS_IDLE;
    endcase
  end

  // sw_busy: high in every wait that only edges of a source can end (the switch, a ratio
  // change, the crossing's return to ready), so the controller's forced release bounds each of
  // them; waits that follow one another with no forced release count as one. It is low for a
  // cycle when the state changes with the release high, so a release left from the previous
  // wait falls (its hold would otherwise keep the divider from applying the ratio), except at
  // the forced switch of a ratio increase, which needs the release to stay applied. In a switch
  // it is also low once the forced clear has taken every enable off: the release then falls and
  // the new source gets a whole timeout of its own before the switch is given up.
  assign waiting_d = (st_d == GS_SW_WAIT) || (st_d == GS_DIV_WAIT) ||
      ((st_d == GS_DIV_REQ) && !hs_ready);
  assign restart = ((st_d != st_q) && ctl_i.force_rel && !frc_sw) ||
      ((st_q == GS_SW_WAIT) && frc_q && settled_off);
  assign settled_off = (32'(settle_q) >= FRC_SETTLE);

  // Forced switch settle count: runs while SW_WAIT has the release applied and every enable off
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      settle_q <= '0;
    end else if ((st_q == GS_SW_WAIT) && frc_q && (en_sync == '0)) begin
      if (!settled_off) settle_q <= settle_q + 1'b1;
    end else begin
      settle_q <= '0;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      st_q      <= GS_IDLE;
      ready_q   <= 1'b1;
      sw_busy_q <= 1'b0;
    end else begin
      st_q      <= st_d;
      ready_q   <= (st_d == GS_IDLE) || (st_d == GS_SW_PARK);
      sw_busy_q <= waiting_d && !restart;
    end
  end

  // Requested configuration, captured at the accept
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      src_tgt_q <= '0;
      div_tgt_q <= '0;
    end else if (accept) begin
      src_tgt_q <= src_new;
      div_tgt_q <= ctl_i.div_m1;
    end
  end

  // Mux select: changes only when a switch starts, then held until the next switch
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      sel_q <= '0;
    end else if (start_sw) begin
      sel_q <= src_tgt_q;
    end
  end

  // Registered forced release: follows rel, except at the edge that drives a new select, so the
  // select never changes while the release is applied (the mux chains' resets would see the
  // select's decode change).
  assign frc_d = rel && !start_sw;

  // Divider held since the last ratio transfer: set when a hold starts, cleared when a transfer
  // is taken during or after it (the held divider takes no ratio, so such a transfer is applied
  // after the hold). A transfer taken before the hold may have been applied before it.
  always_comb begin
    forced_d = forced_q;
    if (div_acc) forced_d = 1'b0;
    if (frc_d && !frc_q) forced_d = 1'b1;
  end

  // Ratio in use and the completion toggle expected from the divider. A hold puts the divider at
  // ratio 16 (the toggle is not reset by it); a completion after a hold is not taken as the
  // ratio in use, as it may predate the hold: the ratio is sent again.
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      div_cur_q <= '0;
      tgl_exp_q <= 1'b0;
      forced_q  <= 1'b0;
    end else begin
      forced_q <= forced_d;
      if (div_acc) tgl_exp_q <= !tgl_exp_q;
      if (frc_q) div_cur_q <= '1;
      else if ((st_q == GS_DIV_WAIT) && div_done && !forced_q) div_cur_q <= div_tgt_q;
    end
  end

  // Forced release register and the power-on marker (reset by power-on only). The marker tells
  // the divider, at the end of its power-on settling, that its first edges come from a forced
  // switch (the old source never ran), so it starts from the hold state and not in bypass.
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      frc_q <= 1'b0;
      pre_q <= 1'b0;
    end else begin
      frc_q <= frc_d;
      pre_q <= pre_q || frc_q;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Source mux (enable chains in each source's own domain; the select is this aon register)
  // ----------------------------------------------------------------------------------------------
  logic [NUM_SRC-1:0] mux_en;  // en_o[i] in source domain i

  arp_clk_mux #(
      .NUM_SRC(NUM_SRC)
  ) u_mux (
      .clk_i  (src_clk_i),
      .rst_ni (aon_rst_ni),
      .sel_i  (sel_q),
      .force_i(frc_q),
      .clk_o  (mux_clk),
      .en_o   (mux_en)
  );

  arp_sync2 #(
      .WIDTH    (NUM_SRC),
      .RESET_VAL('0)
  ) u_en_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (mux_en),
      .q_o   (en_sync)
  );

  // ----------------------------------------------------------------------------------------------
  // Ratio crossing (aon_clk -> mux output) and divider (mux output)
  // ----------------------------------------------------------------------------------------------
  logic             dcfg_valid;
  logic             dcfg_ready;
  logic [DIV_W-1:0] dcfg_div_m1;
  logic             applied_tgl;  // mux output domain
  logic             div_low;  // the divider output is low after this mux output edge

  arp_hs_cdc #(
      .WIDTH    (DIV_W),
      .RESET_VAL('0)
  ) u_div_cdc (
      .src_clk_i  (aon_clk_i),
      .src_rst_ni (aon_rst_ni),
      .src_valid_i(hs_valid),
      .src_ready_o(hs_ready),
      .src_data_i (div_tgt_q),
      .dst_clk_i  (mux_clk),
      .dst_rst_ni (mux_rst_n),
      .dst_valid_o(dcfg_valid),
      .dst_ready_i(dcfg_ready),
      .dst_data_o (dcfg_div_m1)
  );

  // Droop throttle on the mux output clock: the input's own synchronizer is the fast path, the
  // hold keeps the throttle after the input falls; both count only while enabled. Each level is
  // independent, so each has its own synchronizer flops. The fast path is stretched by
  // THR_STRETCH source cycles after its synchronized input falls, or until the hold is seen: the
  // hold reaches this domain up to four aon_clk cycles plus a synchronizer later than the input
  // (14 source cycles at 625 MHz), so a short pulse does not drop the throttle before the hold
  // takes over; a pulse the aon side never saw ends with the stretch.
  localparam int unsigned THR_STRETCH = 16;
  localparam int unsigned STRETCH_W = $clog2(THR_STRETCH + 1);

  logic                 droop_sync;
  logic                 thr_en_sync;
  logic                 thr_hold_sync;
  logic                 throttle;
  logic [STRETCH_W-1:0] stretch_q;  // source cycles of the fast path's stretch left

  arp_sync2 #(
      .WIDTH    (3),
      .RESET_VAL('0)
  ) u_thr_sync (
      .clk_i (mux_clk),
      .rst_ni(mux_rst_n),
      .d_i   ({droop_i, thr_en_i, thr_hold_i}),
      .q_o   ({droop_sync, thr_en_sync, thr_hold_sync})
  );

  always_ff @(posedge mux_clk or negedge mux_rst_n) begin
    if (!mux_rst_n) begin
      stretch_q <= '0;
    end else if (!thr_en_sync || thr_hold_sync) begin
      stretch_q <= '0;
    end else if (droop_sync) begin
      stretch_q <= STRETCH_W'(THR_STRETCH);
    end else if (stretch_q != '0) begin
      stretch_q <= stretch_q - 1'b1;
    end
  end

  assign throttle = thr_en_sync && (droop_sync || thr_hold_sync || (stretch_q != '0));

  arp_clk_div u_div (
      .clk_i        (mux_clk),
      .rst_ni       (mux_rst_n),
      .hold_ni      (hold_n),
      .forced_i     (pre_q),
      .thr_i        (throttle),
      .cfg_valid_i  (dcfg_valid),
      .cfg_ready_o  (dcfg_ready),
      .cfg_div_m1_i (dcfg_div_m1),
      .applied_tgl_o(applied_tgl),
      .out_low_o    (div_low),
      .clk_o        (div_clk)
  );

  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_tgl_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (applied_tgl),
      .q_o   (tgl_sync)
  );

  // ----------------------------------------------------------------------------------------------
  // Output gate: enable logic on the mux output (the source clock), so QACCEPTn is synchronized in
  // source cycles, not in divided output periods. The gate's latch takes its enable while the
  // divider output is low, so the enable register loads only at an edge after which the divider
  // output is low (div_low): in a divided setting never at an edge where the divided level rises
  // (a same-edge race into the latch) and at least one source cycle before the next rising edge;
  // at ratio 1 at every edge (the divider output is the mux output through the bypass gate, the
  // usual flop-to-clock-gate path of one clock). No output rising edge lies between the
  // synchronizer's output and the next such edge unless it is that edge itself.
  // ----------------------------------------------------------------------------------------------
  logic arm_sync;  // gate_arm synchronized (reset: armed, as the controller resets STOPPED)
  logic qacc_sync;  // QACCEPTn synchronized (reset: low, as devices reset accepted)
  logic gate_en_q;  // registered gate enable
  logic gate_open_sync;  // gate_en_q synchronized to aon_clk

  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b1)
  ) u_arm_sync (
      .clk_i (mux_clk),
      .rst_ni(mux_rst_n),
      .d_i   (ctl_i.gate_arm),
      .q_o   (arm_sync)
  );

  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_qacc_sync (
      .clk_i (mux_clk),
      .rst_ni(mux_rst_n),
      .d_i   (qacceptn_i),
      .q_o   (qacc_sync)
  );

  always_ff @(posedge mux_clk or negedge mux_rst_n) begin
    if (!mux_rst_n) begin
      gate_en_q <= 1'b0;
    end else if (div_low) begin
      gate_en_q <= !(arm_sync && !qacc_sync);
    end
  end

  arp_clk_gate u_gate (
      .clk_i    (div_clk),
      .en_i     (gate_en_q),
      .test_en_i(dft_test_en_i),
      .clk_o    (clk_o)
  );

  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_open_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (gate_en_q),
      .q_o   (gate_open_sync)
  );

  assign clk_free_o = div_clk;

  always_comb begin
    sts_o           = '0;
    sts_o.cfg_ready = ready_q;
    sts_o.gate_open = gate_open_sync;
    sts_o.sw_busy   = sw_busy_q;
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions (aon_clk)
  // ----------------------------------------------------------------------------------------------
  // A configuration offer holds until taken.
  `ARP_ASSERT(a_cfg_hold, ctl_i.cfg_valid && !ready_q |=> ctl_i.cfg_valid && $stable
                          ({ctl_i.src, ctl_i.div_m1}), aon_clk_i, aon_rst_ni)
  // Ready drops in the cycle after a configuration is taken (the controller relies on it).
  `ARP_ASSERT(a_ready_drops, accept |=> !ready_q, aon_clk_i, aon_rst_ni)
  // The select changes only at the start of a switch, never while the release is applied.
  `ARP_ASSERT(a_sel_stable, !$stable(sel_q) |-> $past(start_sw), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_sel_no_force, !$stable(sel_q) |-> !frc_q && !$past(frc_q), aon_clk_i, aon_rst_ni)
  // force_rel only while a change waits for source edges.
  `ARP_ASSERT(a_force_in_switch,
              ctl_i.force_rel |-> (st_q inside {GS_SW_WAIT, GS_DIV_WAIT, GS_DIV_REQ}) || $past
              (st_q inside {GS_SW_WAIT, GS_DIV_WAIT, GS_DIV_REQ}), aon_clk_i, aon_rst_ni)
  // Bounded progress: every state that is not ready and waits for source edges shows sw_busy
  // (so the controller's timeout reaches it), except in a restart cycle; SW_START and DONE end
  // on their own within three cycles. A forced release in a wait leaves it (switch forced,
  // parked or restarted), so each wait lasts at most about two timeouts.
  `ARP_ASSERT(a_wait_busy, (st_q inside {GS_SW_WAIT, GS_DIV_WAIT}) && !$past(restart) |-> sw_busy_q,
              aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_force_leaves,
              rel && !frc_q && (st_q inside {GS_DIV_REQ, GS_DIV_WAIT}) |-> st_d != st_q, aon_clk_i,
              aon_rst_ni)
  // The release is applied only with the awaited source seen stopped (never on a running one).
  `ARP_ASSERT(a_frc_stopped, $rose(frc_q) |-> $past(stop_ok), aon_clk_i, aon_rst_ni)
  // Parked only while something awaited has not come (the resume needs source edges).
  `ARP_ASSERT(a_park_waits, (st_q == GS_SW_PARK) && $past(st_q != GS_SW_PARK) |-> $past
                            (!(sw_done && div_done && hs_ready)), aon_clk_i, aon_rst_ni)
  // Ready in IDLE only with the divider's ratio known: no hold since the last transfer (a hold
  // after the switch is done would mean force_rel rose with both sources running). Parked, the
  // ratio is unknown and the next configuration sends it again.
  `ARP_ASSERT(a_ready_not_forced, ready_q && (st_q == GS_IDLE) |-> !forced_q, aon_clk_i, aon_rst_ni)
  // Parked only with no source enabled at entry (the mux output stopped).
  `ARP_ASSERT(a_park_stopped, (st_q == GS_SW_PARK) && $past(st_q == GS_SW_WAIT) |-> $past
                              (en_sync == '0), aon_clk_i, aon_rst_ni)
  // The controller's source field is in range.
  `ARP_ASSERT(a_src_range, ctl_i.cfg_valid |-> 32'(ctl_i.src) < NUM_SRC, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_ctl_known, {ctl_i.gate_arm, ctl_i.cfg_valid, ctl_i.force_rel}, aon_clk_i,
                    aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_sts_known, sts_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_stp_known, stp_q, aon_clk_i, aon_rst_ni)
  // Mux output: the gate enable changes only at an edge after which the divider output is low.
  `ARP_ASSERT(a_gate_en_low, !$stable(gate_en_q) |-> $past(div_low), mux_clk, mux_rst_n)

endmodule
