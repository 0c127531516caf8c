// Adaptive voltage scaling of one DVFS domain.
// Function : holds the effective voltage code of every operating point (OPP_i code plus the
//            learned offset, clamped to vmin..vmax) for the DVFS controller; while the domain is
//            settled and the loop enabled, every period measures the ready monitors (taking
//            part: enabled and not failed, with their handshake ended; a pending handshake never
//            holds a round), takes their lowest count and moves the effective code of
//            the point in use up by the up step (below target, never past vmax) or one code down
//            (above target plus band) by writing the point's offset, then asks the DVFS
//            controller for the AVS step. A monitor's timeout runs from its round's start, also
//            after the round is abandoned; a monitor that times out is failed until software
//            enables it again; with no monitor taking part the loop is STOPPED.
// Latency  : the effective codes load one cycle after a table write is seen (base_wr_i,
//            tab_wr_i); rosc_ack_i enters through arp_sync2 (2 to 3 edges); from the edge that
//            captures the last count: lowest count at edge 1, decision and offset write at edge 2,
//            avs_req_o at edge 4 (with the reloaded table).
// Handshake: rosc_req_o / rosc_ack_i four-phase per monitor, never withdrawn (a timed-out
//            monitor's late acknowledge is taken and its count dropped); avs_req_o / avs_ack_i
//            four-phase, one in flight. ofs_wr_o and evt_o are one-cycle pulses (flops).
module arp_avs
  import arp_pkg::*;
#(
    parameter int unsigned NUM_OPP  = 4,
    parameter int unsigned NUM_ROSC = 1
) (
    // Always-on clock and reset
    input logic aon_clk_i,
    input logic aon_rst_ni,  // also for assertions
    // Register file: enable, timing, per-point fields and offsets, status, events
    input logic en_i,
    input logic [AVS_STEP_W-1:0] up_step_i,  // AVS_CTRL [5:4]
    input logic [NUM_ROSC-1:0] mon_en_i,  // AVS_CTRL monitor enables
    input logic [NUM_ROSC-1:0] fail_clr_i,  // enable written 1 (pulse)
    input arp_avs_timing_t timing_i,
    input arp_avs_ent_t [NUM_OPP-1:0] ent_i,
    input logic [NUM_OPP-1:0][AVS_OFS_W-1:0] ofs_i,
    input logic tab_wr_i,  // VLIM or OFS written
    output arp_avs_ofs_wr_t ofs_wr_o,
    output arp_avs_sts_t sts_o,
    output arp_avs_cnt_t [NUM_ROSC-1:0] cnt_o,
    output arp_avs_evt_t evt_o,
    // DVFS register file: OPP_i voltage codes and their write strobe
    input logic [NUM_OPP-1:0][VCODE_W-1:0] base_i,
    input logic base_wr_i,  // OPP_i written
    // DVFS controller: effective codes, AVS step request, settled, effective target
    output logic [NUM_OPP-1:0][VCODE_W-1:0] vcode_eff_o,
    output logic avs_req_o,
    input logic avs_ack_i,
    input logic settled_i,
    input logic [OPP_W-1:0] tgt_i,
    // Ring-oscillator monitor pins (acknowledge and count asynchronous)
    output logic [NUM_ROSC-1:0] rosc_req_o,
    input logic [NUM_ROSC-1:0] rosc_ack_i,
    input logic [NUM_ROSC-1:0][ROSC_CNT_W-1:0] rosc_cnt_i
);

  `include "arp_assert.svh"

  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_chk_num_opp
    $error("arp_avs: NUM_OPP out of range");
  end
  if (NUM_ROSC < 1 || NUM_ROSC > MAX_ROSC) begin : g_chk_num_rosc
    $error("arp_avs: NUM_ROSC out of range");
  end

  localparam int unsigned SUM_W = VCODE_W + 2;  // signed base plus offset, never wraps
  localparam int unsigned PCNT_W = AVS_PERIOD_W + AVS_PERIOD_UNIT_W;  // period count
  localparam logic [VCODE_W-1:0] VCODE_RST_BASE = 8'h40;  // OPP_i reset code 0x40 + 8 i
  localparam int unsigned VCODE_RST_STEP = 8;

  // Internal state: the loop states of AVS_STATUS with the cycles of DECIDE and ADJUST.
  typedef enum logic [3:0] {
    S_OFF     = 4'd0,
    S_SUSP    = 4'd1,
    S_WAIT    = 4'd2,
    S_MEASURE = 4'd3,
    S_DEC_LD  = 4'd4,  // lowest count and the entry's fields into registers
    S_DEC_CMP = 4'd5,  // compare, offset write, events
    S_ADJ_TAB = 4'd6,  // offset in flight to the register file and the table
    S_ADJ_REQ = 4'd7,  // avs_req_o high until the acknowledge
    S_ADJ_REL = 4'd8,  // request low, waiting for the acknowledge to fall
    S_STOP    = 4'd9   // no monitor takes part
  } st_e;

  // ----------------------------------------------------------------------------------------------
  // Effective code table
  // ----------------------------------------------------------------------------------------------
  // eff = max(vmin, min(vmax, base + offset)) in SUM_W-bit signed arithmetic. The table reloads
  // in the cycle after any write of the domain's OPP_i, AVS_VLIM_i or AVS_OFS_i is seen, so the
  // DVFS controller reads a code that matches the registers from that edge on.
  logic [NUM_OPP-1:0][VCODE_W-1:0] eff_q;
  logic [NUM_OPP-1:0][VCODE_W-1:0] eff_d;
  logic                            eff_ld;

  function automatic logic [VCODE_W-1:0] f_eff(logic [VCODE_W-1:0] base, logic [AVS_OFS_W-1:0] ofs,
                                               logic [VCODE_W-1:0] vmin, logic [VCODE_W-1:0] vmax);
    logic signed [SUM_W-1:0] sum;
    logic signed [SUM_W-1:0] lo;
    logic signed [SUM_W-1:0] hi;
    logic signed [SUM_W-1:0] t;
    sum = $signed({2'b00, base}) + $signed({ofs[AVS_OFS_W-1], ofs});
    lo  = $signed({2'b00, vmin});
    hi  = $signed({2'b00, vmax});
    t   = (sum > hi) ? hi : sum;
    t   = (t < lo) ? lo : t;
    return t[VCODE_W-1:0];
  endfunction

  assign eff_ld = base_wr_i || tab_wr_i;

  always_comb begin
    for (int unsigned i = 0; i < NUM_OPP; i++) begin
      eff_d[i] = f_eff(base_i[i], ofs_i[i], ent_i[i].vmin, ent_i[i].vmax);
    end
  end

  for (genvar i = 0; i < NUM_OPP; i++) begin : g_eff
    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        eff_q[i] <= VCODE_RST_BASE + VCODE_W'(VCODE_RST_STEP * i);
      end else if (eff_ld) begin
        eff_q[i] <= eff_d[i];
      end
    end
  end

  assign vcode_eff_o = eff_q;

  // ----------------------------------------------------------------------------------------------
  // Monitor handshakes
  // ----------------------------------------------------------------------------------------------
  logic [NUM_ROSC-1:0] ack_s;  // synchronized acknowledges

  arp_sync2 #(
      .WIDTH    (NUM_ROSC),
      .RESET_VAL('0)
  ) u_ack_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (rosc_ack_i),
      .q_o   (ack_s)
  );

  st_e st_q;
  st_e st_d;
  logic start;  // a round starts at this edge
  logic [NUM_ROSC-1:0] part;  // takes part: enabled and not failed
  logic [NUM_ROSC-1:0] part_d;  // ... after this cycle's timeouts and clears
  logic [NUM_ROSC-1:0] ready;  // takes part, its handshake ended
  logic [NUM_ROSC-1:0] failed_q;  // timed out, not enabled again since
  logic [NUM_ROSC-1:0] failed_d;
  logic [NUM_ROSC-1:0] rnd_q;  // the monitors of the current (or last) round
  logic [NUM_ROSC-1:0] req_q;  // rosc_req_o
  logic [NUM_ROSC-1:0] late_q;  // timed out: the count of this handshake is dropped
  logic [NUM_ROSC-1:0] pend_q;  // in a round, neither captured nor timed out
  logic [NUM_ROSC-1:0] pend_d;
  logic [NUM_ROSC-1:0] capture;  // request and synchronized acknowledge high
  logic [NUM_ROSC-1:0] tmo;  // timed out in this cycle
  logic rnd_open;  // a monitor of the round is still pending
  logic rnd_tmo;  // a monitor of the round times out now
  logic rnd_tout_q;  // a monitor of this round timed out
  logic [NUM_ROSC-1:0][TIMEOUT_W-1:0] tcnt_q;  // cycles of the monitor's round, from 1
  arp_avs_cnt_t [NUM_ROSC-1:0] cnt_q;

  assign capture = req_q & ack_s;
  assign part    = mon_en_i & ~failed_q;
  // A monitor whose handshake is still pending (a late acknowledge, or a handshake left by an
  // abandoned round) is not ready and is left out of the round that starts; it never holds it.
  assign ready   = part & ~req_q & ~ack_s;

  // Each monitor's timeout runs from its own round's start, whatever the loop does after it: an
  // abandoned round's monitor that does not answer still times out, so it is failed and never
  // stays pending unseen. Its counter runs only while it is pending.
  for (genvar m = 0; m < NUM_ROSC; m++) begin : g_tmo
    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        tcnt_q[m] <= '0;
      end else if (start && ready[m]) begin
        tcnt_q[m] <= TIMEOUT_W'(1);
      end else if (pend_q[m] && (tcnt_q[m] != '1)) begin
        tcnt_q[m] <= tcnt_q[m] + 1'b1;
      end
    end

    assign tmo[m] = pend_q[m] && !capture[m] && (timing_i.timeout != '0) &&
        (tcnt_q[m] >= timing_i.timeout);
  end

  assign pend_d   = pend_q & ~capture & ~tmo;
  assign rnd_open = |(rnd_q & pend_d);
  assign rnd_tmo  = |(rnd_q & tmo);

  // Failed from the end of the timeout cycle; a software write of the monitor's enable as 1
  // clears it (a timeout in the same cycle wins). At the end of a round, a decision or an
  // adjustment the loop's next state looks at part_d, so that a round's last timeout goes
  // straight to STOPPED; from OFF, SUSPENDED, STOPPED and WAIT it looks at part, this cycle's
  // taking part, so STOPPED is entered and left at the edge after the cycle in which no monitor
  // (or again a monitor) takes part.
  assign failed_d = tmo | (failed_q & ~fail_clr_i);
  assign part_d   = mon_en_i & ~failed_d;

  // The failed flags are the AVS_CNT_m failed bits (below).
  for (genvar m = 0; m < NUM_ROSC; m++) begin : g_failed
    assign failed_q[m] = cnt_q[m].failed;
  end

  // A request rises only at a round's start, for the ready monitors; it falls at the capture. A
  // timed-out request stays high until the late acknowledge, which may come during later rounds
  // that the monitor, failed or still pending, is not part of.
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      req_q  <= '0;
      late_q <= '0;
      pend_q <= '0;
    end else begin
      req_q  <= (req_q & ~capture) | (start ? ready : '0);
      late_q <= (late_q | tmo) & ~capture;
      pend_q <= pend_d | (start ? ready : '0);
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rnd_q <= '0;
    end else if (start) begin
      rnd_q <= ready;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rnd_tout_q <= 1'b0;
    end else if (start) begin
      rnd_tout_q <= 1'b0;
    end else if (st_q == S_MEASURE) begin
      rnd_tout_q <= rnd_tout_q || rnd_tmo;
    end
  end

  // Counts: taken from the pins while the synchronized acknowledge is high (the monitor holds
  // the count stable while its acknowledge is high, so it has been stable for two cycles).
  for (genvar m = 0; m < NUM_ROSC; m++) begin : g_cnt
    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        cnt_q[m] <= '0;
      end else begin
        if (capture[m] && !late_q[m]) begin
          cnt_q[m].cnt   <= rosc_cnt_i[m];
          cnt_q[m].valid <= 1'b1;
          cnt_q[m].tout  <= 1'b0;
        end else if (tmo[m]) begin
          cnt_q[m].valid <= 1'b0;
          cnt_q[m].tout  <= 1'b1;
        end
        cnt_q[m].failed <= failed_d[m];
      end
    end
  end

  assign rosc_req_o = req_q;
  assign cnt_o      = cnt_q;

  // ----------------------------------------------------------------------------------------------
  // Loop state machine
  // ----------------------------------------------------------------------------------------------
  logic [PCNT_W-1:0] pcnt_q;  // WAIT cycles, from 1
  logic [PCNT_W-1:0] per_len;  // 16 x max(period, 1)
  logic              per_done;
  logic              adj_cnt_q;  // cycles of S_ADJ_TAB minus one
  logic              avs_req_q;
  logic              avs_req_d;
  logic              chg;  // the decision changes the code (from S_DEC_CMP's compare)
  logic              run;  // enabled and settled

  assign per_len = {
    (timing_i.period == '0) ? AVS_PERIOD_W'(1) : timing_i.period, AVS_PERIOD_UNIT_W'(0)
  };
  assign per_done = (st_q == S_WAIT) && (pcnt_q >= per_len);
  assign run = en_i && settled_i;
  // With the period counted and no monitor ready, the loop waits in WAIT with the count held.
  assign start = per_done && run && (|ready);

  // Where the loop rests when no round is in flight: STOPPED before SUSPENDED, so that a loop
  // with no monitor left shows it whatever the domain does.
  function automatic st_e f_rest(logic en, logic any_part, logic settled);
    if (!en) return S_OFF;
    if (!any_part) return S_STOP;
    if (!settled) return S_SUSP;
    return S_WAIT;
  endfunction

  st_e rest;  // f_rest at the end of a round, a decision or an adjustment (part_d)
  st_e rest_idle;  // f_rest from OFF, SUSPENDED, STOPPED and WAIT (part)

  assign rest      = f_rest(en_i, |part_d, settled_i);
  assign rest_idle = f_rest(en_i, |part, settled_i);

  always_comb begin : p_fsm
    st_d      = st_q;
    avs_req_d = avs_req_q;
    unique case (st_q)
      S_OFF, S_SUSP, S_STOP: st_d = rest_idle;
      S_WAIT:                st_d = start ? S_MEASURE : rest_idle;
      // A round is abandoned at once when the loop is disabled or the domain leaves the settled
      // point; its handshakes and timeouts run on. A round with a timeout makes no decision;
      // its last monitor failing leaves no monitor to take part (STOPPED).
      S_MEASURE: begin
        if (!run) st_d = rest;
        else if (!rnd_open) st_d = (rnd_tout_q || rnd_tmo) ? rest : S_DEC_LD;
      end
      S_DEC_LD:              st_d = S_DEC_CMP;
      S_DEC_CMP:             st_d = chg ? S_ADJ_TAB : rest;
      // The register file takes the offset at the first edge and reports the table write in the
      // cycle after, when the table reloads: the request rises at that same edge.
      S_ADJ_TAB: begin
        if (adj_cnt_q) begin
          avs_req_d = 1'b1;
          st_d      = S_ADJ_REQ;
        end
      end
      S_ADJ_REQ: begin
        if (avs_ack_i) begin
          avs_req_d = 1'b0;
          st_d      = S_ADJ_REL;
        end
      end
      S_ADJ_REL: begin
        if (!avs_ack_i) st_d = rest;
      end
      default:               st_d = S_OFF;
    endcase
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      st_q      <= S_OFF;
      avs_req_q <= 1'b0;
    end else begin
      st_q      <= st_d;
      avs_req_q <= avs_req_d;
    end
  end

  // Period count: 1 in the first WAIT cycle, so a round starts after per_len WAIT cycles; held
  // once counted while no monitor is ready.
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      pcnt_q <= '0;
    end else if ((st_d == S_WAIT) && (st_q != S_WAIT)) begin
      pcnt_q <= PCNT_W'(1);
    end else if ((st_q == S_WAIT) && !per_done) begin
      pcnt_q <= pcnt_q + 1'b1;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      adj_cnt_q <= 1'b0;
    end else begin
      adj_cnt_q <= (st_q == S_ADJ_TAB) && !adj_cnt_q;
    end
  end

  assign avs_req_o = avs_req_q;

  // ----------------------------------------------------------------------------------------------
  // Decision
  // ----------------------------------------------------------------------------------------------
  // S_DEC_LD loads the lowest count and the fields of the round's entry; S_DEC_CMP compares and
  // writes the offset. The entry is the effective target at the round's start (the domain was
  // settled there through the whole round).
  logic         [     OPP_W-1:0] ent_idx_q;
  logic         [ROSC_CNT_W-1:0] low_d;
  logic         [ROSC_CNT_W-1:0] low_q;
  arp_avs_ent_t                  ent_q;
  logic         [   VCODE_W-1:0] e_q;  // effective code of the entry
  logic         [   VCODE_W-1:0] base_q;  // OPP_i code of the entry
  logic         [   VCODE_W-1:0] step_q;  // up step of the decision, codes (1, 2 or 4)

  // Lowest count of the round's monitors (a failed or disabled monitor's stale count is left
  // out; a decision is made only when every monitor of the round was captured in it).
  always_comb begin
    low_d = '1;
    for (int unsigned m = 0; m < NUM_ROSC; m++) begin
      if (rnd_q[m] && (cnt_q[m].cnt < low_d)) low_d = cnt_q[m].cnt;
    end
  end

  // Up step field: 0 one code, 1 two codes, 2 and 3 four codes.
  function automatic logic [VCODE_W-1:0] f_step(logic [AVS_STEP_W-1:0] f);
    unique case (f)
      2'd0:    return VCODE_W'(1);
      2'd1:    return VCODE_W'(2);
      default: return VCODE_W'(4);
    endcase
  endfunction

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      ent_idx_q <= '0;
    end else if (start) begin
      ent_idx_q <= tgt_i;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      low_q  <= '0;
      ent_q  <= '0;
      e_q    <= '0;
      base_q <= '0;
      step_q <= VCODE_W'(1);
    end else if (st_q == S_DEC_LD) begin
      low_q  <= low_d;
      step_q <= f_step(up_step_i);
      ent_q  <= ent_i[0];
      e_q    <= eff_q[0];
      base_q <= base_i[0];
      for (int unsigned i = 1; i < NUM_OPP; i++) begin
        if (32'(ent_idx_q) == i) begin
          ent_q  <= ent_i[i];
          e_q    <= eff_q[i];
          base_q <= base_i[i];
        end
      end
    end
  end

  logic                 below;  // lowest count below the target
  logic                 above;  // lowest count above target plus band
  logic                 up_ok;  // room for a step up
  logic                 dn_ok;  // room for a step down
  logic [    VCODE_W:0] e_sum;  // e + up step, one bit wider
  logic [  VCODE_W-1:0] e_up;  // min(vmax, e + up step)
  logic [  VCODE_W-1:0] e_new;
  logic [AVS_OFS_W-1:0] ofs_new;  // e_new - base, 9-bit two's complement
  logic                 ev_limit;
  logic                 ev_bound;

  assign below    = (low_q < ent_q.target);
  assign above    = ({1'b0, low_q} > ({1'b0, ent_q.target} + {1'b0, ent_q.band}));
  assign up_ok    = (e_q < ent_q.vmax);
  assign dn_ok    = (e_q > ent_q.vmin);
  assign chg      = (st_q == S_DEC_CMP) && ((below && up_ok) || (!below && above && dn_ok));
  assign e_sum    = {1'b0, e_q} + {1'b0, step_q};
  assign e_up     = (e_sum > {1'b0, ent_q.vmax}) ? ent_q.vmax : e_sum[VCODE_W-1:0];
  assign e_new    = below ? e_up : (e_q - 1'b1);
  assign ofs_new  = {1'b0, e_new} - {1'b0, base_q};
  assign ev_limit = (st_q == S_DEC_CMP) && below && !up_ok;
  assign ev_bound = chg && (e_new == (below ? ent_q.vmax : ent_q.vmin));

  arp_avs_ofs_wr_t ofs_wr_q;
  arp_avs_evt_t    evt_q;
  arp_avs_sts_t    dec_q;  // fields of the last decision (state field unused)

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      ofs_wr_q <= '0;
      evt_q    <= '0;
    end else begin
      ofs_wr_q.valid <= chg;
      evt_q.limit    <= ev_limit;
      evt_q.bound    <= ev_bound;
      evt_q.timeout  <= |tmo;
      evt_q.none     <= (st_d == S_STOP) && (st_q != S_STOP);
      if (chg) begin
        ofs_wr_q.idx <= ent_idx_q;
        ofs_wr_q.ofs <= ofs_new;
      end
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      dec_q <= '0;
    end else if (st_q == S_DEC_CMP) begin
      dec_q.low_cnt <= low_q;
      dec_q.entry   <= ent_idx_q;
      dec_q.code    <= chg ? e_new : e_q;
    end
  end

  assign ofs_wr_o = ofs_wr_q;
  assign evt_o    = evt_q;

  // ----------------------------------------------------------------------------------------------
  // Status
  // ----------------------------------------------------------------------------------------------
  arp_avs_st_e st_pub;  // AVS_STATUS state

  always_comb begin
    unique case (st_q)
      S_OFF:                           st_pub = AVS_ST_OFF;
      S_SUSP:                          st_pub = AVS_ST_SUSP;
      S_WAIT:                          st_pub = AVS_ST_WAIT;
      S_MEASURE:                       st_pub = AVS_ST_MEASURE;
      S_DEC_LD, S_DEC_CMP:             st_pub = AVS_ST_DECIDE;
      S_ADJ_TAB, S_ADJ_REQ, S_ADJ_REL: st_pub = AVS_ST_ADJUST;
      S_STOP:                          st_pub = AVS_ST_STOPPED;
      default:                         st_pub = AVS_ST_OFF;
    endcase
  end

  always_comb begin
    sts_o       = dec_q;
    sts_o.rsvd  = 1'b0;
    sts_o.state = st_pub;
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions and cover points
  // ----------------------------------------------------------------------------------------------
  // Monitor handshakes: a request rises only at a round's start for a ready monitor (taking
  // part, its request and synchronized acknowledge low); it falls only on its acknowledge. A
  // monitor with a pending handshake is left out of the round. A pending monitor's request is
  // high, and only a pending monitor times out. A timed-out monitor is failed until re-enabled
  // and is in no round meanwhile.
  for (genvar m = 0; m < NUM_ROSC; m++) begin : g_chk_rosc
    `ARP_ASSERT(a_rosc_rise,
                $rose(req_q[m]) |-> !$past(ack_s[m]) && $past(start) && $past(ready[m]), aon_clk_i,
                aon_rst_ni)
    `ARP_ASSERT(a_rosc_fall, $fell(req_q[m]) |-> $past(ack_s[m]), aon_clk_i, aon_rst_ni)
    `ARP_ASSERT(a_pend_out, start && (req_q[m] || ack_s[m]) |=> !rnd_q[m], aon_clk_i, aon_rst_ni)
    `ARP_ASSERT_EXPR(a_pend_req, !pend_q[m] || req_q[m], aon_clk_i, aon_rst_ni)
    `ARP_ASSERT_EXPR(a_tmo_pend, !tmo[m] || (pend_q[m] && !late_q[m]), aon_clk_i, aon_rst_ni)
    `ARP_ASSERT_EXPR(a_late_req, !late_q[m] || req_q[m], aon_clk_i, aon_rst_ni)
    `ARP_ASSERT(a_tmo_failed, tmo[m] |=> failed_q[m], aon_clk_i, aon_rst_ni)
    `ARP_ASSERT(a_failed_out, start && failed_q[m] |=> !rnd_q[m], aon_clk_i, aon_rst_ni)
  end
  // AVS step request: rises with the acknowledge low, in the edge the table reloads with the
  // new offset; falls only after the acknowledge; one in flight.
  `ARP_ASSERT(a_avs_rise, $rose(avs_req_q) |-> !$past(avs_ack_i) && $past(tab_wr_i), aon_clk_i,
              aon_rst_ni)
  `ARP_ASSERT(a_avs_fall, $fell(avs_req_q) |-> $past(avs_ack_i), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_avs_st, !avs_req_q || (st_q == S_ADJ_REQ), aon_clk_i, aon_rst_ni)
  // A step keeps the effective code inside vmin..vmax, going up by 1 to the up step and down by
  // exactly one, and only from a settled round.
  `ARP_ASSERT_EXPR(a_step_range, !chg || ((e_new >= ent_q.vmin) && (e_new <= ent_q.vmax)),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_step_up, !(chg && below) || ((e_new > e_q) && ({1'b0, e_new} <= e_sum)),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_step_down, !(chg && !below) || ({1'b0, e_new} + 1'b1 == {1'b0, e_q}),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_ofs_wr_once, ofs_wr_q.valid |=> !ofs_wr_q.valid, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_start_settled, start |-> settled_i && en_i && (|ready), aon_clk_i, aon_rst_ni)
  // With the period counted, the loop enabled and settled and a monitor taking part but none
  // ready, the loop waits in WAIT with the count held.
  `ARP_ASSERT(a_wait_held, per_done && run && !(|ready) && (|part) |=> (st_q == S_WAIT) && $stable
                           (pcnt_q), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_st_valid, st_q <= S_STOP, aon_clk_i, aon_rst_ni)
  // STOPPED only while enabled with no monitor taking part, as seen in the cycle before: this
  // cycle's taking part from the rest states, the next cycle's at the end of a round, a decision
  // or an adjustment.
  `ARP_ASSERT(a_stop_none,
              (st_q == S_STOP) |-> $past
              (en_i && (st_q inside {S_OFF, S_SUSP, S_STOP, S_WAIT} ? !(|part) : !(|part_d))),
              aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {rosc_req_o, avs_req_o, ofs_wr_o, evt_o, vcode_eff_o}, aon_clk_i,
                    aon_rst_ni)

  // Decisions and events.
  `ARP_COVER(c_step_up, chg && below, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_step_down, chg && !below, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_in_band, (st_q == S_DEC_CMP) && !below && !above, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_at_vmin, (st_q == S_DEC_CMP) && !below && above && !dn_ok, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_limit, ev_limit, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_bound_up, ev_bound && below, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_bound_down, ev_bound && !below, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_timeout, |tmo, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_late_ack, |(capture & late_q), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_abandon, (st_q == S_MEASURE) && !run, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_adjust_done, (st_q == S_ADJ_REL) && !avs_ack_i, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_step_up2, chg && below && (step_q == VCODE_W'(2)), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_step_up4, chg && below && (step_q == VCODE_W'(4)), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_step_up_clamp, chg && below && (e_sum > {1'b0, ent_q.vmax}), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_stopped, evt_q.none, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_fail_clr, |(failed_q & fail_clr_i), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_failed_late, (st_q == S_MEASURE) && (|(capture & late_q & ~rnd_q)), aon_clk_i,
             aon_rst_ni)
  `ARP_COVER(c_round_without, start && (|(mon_en_i & failed_q)), aon_clk_i, aon_rst_ni)
  // A round started with a monitor taking part left out for its pending handshake, the loop
  // held in WAIT with none ready, a timeout of an abandoned round's monitor (outside MEASURE,
  // or during a later round it is not part of).
  `ARP_COVER(c_round_pending, start && (|(part & ~ready)), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_wait_held, per_done && run && !(|ready) && (|part), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_tmo_abandon, (|tmo) && (st_q != S_MEASURE), aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_tmo_old_round, (st_q == S_MEASURE) && (|(tmo & ~rnd_q)), aon_clk_i, aon_rst_ni)

endmodule
