// Switch chain walker: the segments of one power switch (logic or RAM) of one domain.
// Function : power on: segments in index order, one at a time, each under an inrush grant (req,
//            grant pulse, segment enable, synchronized acknowledge, release). While a segment's
//            acknowledge is awaited the next segment's grant is requested, so that its enable
//            rises at the end of the cycle the acknowledge is seen (two grants held meanwhile);
//            pwrn falls with the first enable. Power off: every enable and pwrn change in one
//            cycle, then every acknowledge low. Fault: hold the enables and release every held
//            weight, one rel pulse each. Clear: as power off, from any state.
// Latency  : on_i in cycle s (req in s): enable 0 visible in s+2 (grant pulse in s+1);
//            acknowledge seen (synchronized) two to three cycles after it rises; the next
//            enable visible in the cycle after that, when its early grant has come; done_o in the
//            cycle the last acknowledge is seen. Immediate switch model, no contention: 4 cycles
//            for the first segment, 3 for each further one. off_i in s: enables low in s+1,
//            done_o from s+3.
// Handshake: segment en/ack four-phase per segment (ack follows en); arbiter per arp_arb_req_t
//            (req low in the cycle after each grant pulse, at most two grants held).
module arp_seq_chain
  import arp_pkg::*;
#(
    parameter int unsigned NUM_SEG = 2
) (
    // Clock and reset
    input  logic               aon_clk_i,
    input  logic               aon_rst_ni,  // also sampled by assertions
    // Commands from the step engine (single-cycle, only one at a time)
    input  logic               on_i,        // walk the segments on, from segment 0
    input  logic               off_i,       // every enable low, then wait for every ack low
    input  logic               flt_i,       // fault: hold the enables, release a held weight
    input  logic               clr_i,       // fault clear: as off_i, from any state
    // Inrush arbiter (this chain's share of the domain's request)
    output logic               req_o,
    output logic               rel_o,
    input  logic               gnt_i,
    // Status to the step engine
    output logic               done_o,      // the walk or the drop completes in this cycle
    output logic               wait_o,      // waiting for an acknowledge that is not there
    output logic               restart_o,   // a new acknowledge wait starts in the next cycle
    output logic               idle_o,      // no walk or drop in progress, no fault held
    // Switch segments (acknowledges asynchronous)
    output logic               pwrn_o,
    output logic [NUM_SEG-1:0] seg_en_o,
    input  logic [NUM_SEG-1:0] seg_ack_i
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Parameters
  // ----------------------------------------------------------------------------------------------
  if (NUM_SEG < 1 || NUM_SEG > MAX_SEG) begin : g_chk_num_seg
    $error("arp_seq_chain: NUM_SEG out of range");
  end

  localparam int unsigned IDX_W = $clog2(MAX_SEG);
  localparam logic [IDX_W-1:0] LAST_IDX = IDX_W'(NUM_SEG - 1);
  localparam logic [1:0] OFF_ARM = 2'd2;  // synchronizer depth: acks seen after en changed

  typedef enum logic [2:0] {
    C_IDLE,      // nothing in progress
    C_REQ,       // requesting the grant of segment idx
    C_ON_WAIT,   // segment idx enabled, waiting for its acknowledge high
    C_OFF_WAIT,  // enables dropped, waiting for every acknowledge low
    C_HOLD       // fault: enables held
  } chain_st_e;

  // ----------------------------------------------------------------------------------------------
  // Acknowledge synchronizers
  // ----------------------------------------------------------------------------------------------
  logic [NUM_SEG-1:0] ack_s;
  logic [MAX_SEG-1:0] ack_ext;

  arp_sync2 #(
      .WIDTH    (NUM_SEG),
      .RESET_VAL('0)
  ) u_ack_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (seg_ack_i),
      .q_o   (ack_s)
  );

  assign ack_ext = MAX_SEG'(ack_s);

  // ----------------------------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------------------------
  chain_st_e               st_q;
  chain_st_e               st_d;
  logic      [  IDX_W-1:0] idx_q;  // segment being walked
  logic      [  IDX_W-1:0] idx_d;
  logic      [NUM_SEG-1:0] en_q;
  logic      [NUM_SEG-1:0] en_d;
  logic                    pwrn_q;
  logic                    pwrn_d;
  logic      [        1:0] off_cnt_q;  // cycles spent in C_OFF_WAIT, up to OFF_ARM
  logic      [        1:0] off_cnt_d;
  logic      [        1:0] rel_owe_q;  // release pulses owed after a fault (weights held)
  logic      [        1:0] rel_owe_d;
  logic                    req_prev_q;  // this chain requested in the previous cycle
  logic                    gnt_prev_q;  // this chain was granted in the previous cycle
  logic                    pre_q;  // the grant of segment idx + 1 is held, not yet enabled
  logic                    pre_d;
  logic                    own_gnt;  // the domain's grant pulse answers this chain's request
  logic                    has_next;  // segment idx is not the last
  logic                    pre_now;  // the next segment's grant is held or arrives now
  logic                    req_early;  // early request of the next segment's grant
  logic                    en_next;  // enable segment idx + 1 at the end of this cycle

  logic                    ack_cur;  // synchronized acknowledge of segment idx
  logic                    is_last;
  logic                    seg_seen;  // segment idx acknowledged in this cycle
  logic                    off_seen;  // every acknowledge low, synchronizers settled
  logic                    drop;  // drop every enable at the end of this cycle

  assign ack_cur   = ack_ext[idx_q];
  assign is_last   = (idx_q == LAST_IDX);
  assign has_next  = !is_last;
  assign seg_seen  = (st_q == C_ON_WAIT) && ack_cur;
  // In the first OFF_ARM cycles after the drop the synchronizers still show older values.
  assign off_seen  = (st_q == C_OFF_WAIT) && (off_cnt_q == OFF_ARM) && (ack_s == '0);
  assign drop      = clr_i || (off_i && st_q == C_IDLE);
  // Both chains of a domain see its grant pulse; the grant answers the request of the cycle
  // before, and only one chain requests at a time.
  assign own_gnt   = gnt_i && req_prev_q;
  assign pre_now   = pre_q || (own_gnt && st_q == C_ON_WAIT);
  assign en_next   = seg_seen && has_next && pre_now && !flt_i;

  // ----------------------------------------------------------------------------------------------
  // Arbiter requests and status. The first request is in the cycle of on_i. While segment idx
  // waits for its acknowledge, the grant of idx + 1 is requested from the second cycle after
  // the grant of idx (the request is low in the cycle after each grant pulse); a grant that has
  // not come when the acknowledge is seen is waited for in C_REQ, the request staying high. The
  // release of idx is in the cycle its acknowledge is seen.
  // ----------------------------------------------------------------------------------------------
  assign req_early = (st_q == C_ON_WAIT) && has_next && !pre_q && !gnt_prev_q;
  assign req_o     = (st_q == C_REQ) || (on_i && st_q == C_IDLE) || req_early;
  assign rel_o     = seg_seen || (rel_owe_q != '0);
  assign done_o    = (seg_seen && is_last) || off_seen;
  assign wait_o    = ((st_q == C_ON_WAIT) && !ack_cur) || ((st_q == C_OFF_WAIT) && !off_seen);
  assign restart_o = ((st_q == C_REQ) && own_gnt) || en_next || drop;
  assign idle_o    = (st_q == C_IDLE);

  // ----------------------------------------------------------------------------------------------
  // Next state
  // ----------------------------------------------------------------------------------------------
  always_comb begin
    st_d  = st_q;
    idx_d = idx_q;
    if (clr_i) begin
      st_d = C_OFF_WAIT;
    end else if (flt_i) begin
      st_d = C_HOLD;
    end else begin
      unique case (st_q)
        C_IDLE: begin
          if (on_i) begin
            st_d  = C_REQ;
            idx_d = '0;
          end else if (off_i) begin
            st_d = C_OFF_WAIT;
          end
        end
        C_REQ: begin
          if (own_gnt) begin
            st_d = C_ON_WAIT;
          end
        end
        C_ON_WAIT: begin
          if (seg_seen) begin
            if (is_last) begin
              st_d = C_IDLE;
            end else begin
              // The next segment is enabled now if its grant is held, else its grant is awaited
              st_d  = pre_now ? C_ON_WAIT : C_REQ;
              idx_d = idx_q + 1'b1;
            end
          end
        end
        C_OFF_WAIT: begin
          if (off_seen) begin
            st_d = C_IDLE;
          end
        end
        C_HOLD:  st_d = C_HOLD;
        default: st_d = C_IDLE;
      endcase
    end
  end

  // Enables and pwrn: a grant in C_REQ enables segment idx, an early grant enables idx + 1 when
  // the acknowledge of idx is seen; a drop clears them all together.
  always_comb begin
    en_d   = en_q;
    pwrn_d = pwrn_q;
    if (drop) begin
      en_d   = '0;
      pwrn_d = 1'b1;
    end else if (st_q == C_REQ && own_gnt && !flt_i) begin
      for (int unsigned k = 0; k < NUM_SEG; k++) begin
        if (idx_q == IDX_W'(k)) begin
          en_d[k] = 1'b1;
        end
      end
      pwrn_d = 1'b0;
    end else if (en_next) begin
      for (int unsigned k = 1; k < NUM_SEG; k++) begin
        if (idx_q == IDX_W'(k - 1)) begin
          en_d[k] = 1'b1;
        end
      end
    end
  end

  // Early grant of the next segment: held from its pulse until the acknowledge of idx is seen
  always_comb begin
    pre_d = pre_q;
    if (flt_i || clr_i || seg_seen) begin
      pre_d = 1'b0;
    end else if (own_gnt && st_q == C_ON_WAIT) begin
      pre_d = 1'b1;
    end
  end

  // A fault releases every weight held, one rel pulse per cycle from the next cycle: the
  // segment waiting for its acknowledge, an early grant held or arriving in the fault cycle,
  // and a grant arriving after the fault for a request of the fault cycle. At most two are
  // held at once.
  logic [1:0] owe_add;

  always_comb begin
    owe_add = '0;
    if (flt_i) begin
      owe_add = 2'((st_q == C_ON_WAIT && !seg_seen) ? 1 : 0) + 2'(pre_q ? 1 : 0) +
          2'(own_gnt ? 1 : 0);
    end else if (st_q == C_HOLD && own_gnt) begin
      owe_add = 2'd1;
    end
    rel_owe_d = rel_owe_q + owe_add - 2'((rel_owe_q != '0) ? 1 : 0);
  end

  always_comb begin
    off_cnt_d = '0;
    if (st_d == C_OFF_WAIT && st_q == C_OFF_WAIT && !clr_i) begin
      off_cnt_d = (off_cnt_q == OFF_ARM) ? OFF_ARM : off_cnt_q + 1'b1;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      st_q       <= C_IDLE;
      idx_q      <= '0;
      en_q       <= '0;
      pwrn_q     <= 1'b1;
      off_cnt_q  <= '0;
      rel_owe_q  <= '0;
      req_prev_q <= 1'b0;
      gnt_prev_q <= 1'b0;
      pre_q      <= 1'b0;
    end else begin
      st_q       <= st_d;
      idx_q      <= idx_d;
      en_q       <= en_d;
      pwrn_q     <= pwrn_d;
      off_cnt_q  <= off_cnt_d;
      rel_owe_q  <= rel_owe_d;
      req_prev_q <= req_o;
      gnt_prev_q <= own_gnt;
      pre_q      <= pre_d;
    end
  end

  assign seg_en_o = en_q;
  assign pwrn_o   = pwrn_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // Commands: one at a time, walk and drop only from idle, fault clear only while held
  `ARP_ASSERT_EXPR(a_cmd_onehot, $onehot0({on_i, off_i, flt_i, clr_i}), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cmd_idle, !(on_i || off_i) || st_q == C_IDLE, aon_clk_i, aon_rst_ni)
  // Enables form a thermometer code (segments in index order) and pwrn is low with any enable
  `ARP_ASSERT_EXPR(a_en_thermo, ((NUM_SEG + 1)'(en_q) & ((NUM_SEG + 1)'(en_q) + 1'b1)) == '0,
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_pwrn_en, pwrn_q == (en_q == '0), aon_clk_i, aon_rst_ni)
  // A grant of this chain's request finds the chain requesting (or held by a fault), and the
  // request falls in the cycle after it
  `ARP_ASSERT_EXPR(a_gnt_in_req,
                   !own_gnt || st_q == C_REQ || st_q == C_ON_WAIT || st_q == C_HOLD || flt_i,
                   aon_clk_i, aon_rst_ni)
  // An early grant is held only while a segment with a successor waits for its acknowledge
  `ARP_ASSERT_EXPR(a_pre_wait, !pre_q || (st_q == C_ON_WAIT && has_next), aon_clk_i, aon_rst_ni)
  // The release pulses owed after a fault never exceed the two grants a chain can hold
  `ARP_ASSERT_EXPR(a_owe_max, rel_owe_q <= 2'd2, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_req_after_gnt, own_gnt |=> !req_o, aon_clk_i, aon_rst_ni)

  `ARP_ASSERT_KNOWN(a_en_known, seg_en_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_pwrn_known, pwrn_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_req_known, {req_o, rel_o}, aon_clk_i, aon_rst_ni)

endmodule
