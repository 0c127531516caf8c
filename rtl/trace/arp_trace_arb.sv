// Trace buffer capture, pending flags, round-robin arbiter and lost count.
// Function : a produced record is captured when the trace captures (enabled, walk done, not
//            stopped), its type is enabled and, for type 0, its domain is in the mask. Each source
//            has a pending flag and a record register: a capture loads them when the flag is
//            clear or granted in the same cycle, else the record is lost (counted, saturating).
//            The round-robin arbiter grants one pending source a cycle, the first after the last
//            granted in source order, while the FIFO has room; the grant pushes its record.
//            flush_i clears every flag (the trace stopped or restarted); ptr_rst_i sets the
//            pointer back (restart); lost_clr_i clears the count before this cycle's losses.
// Latency  : a capture in cycle t sets the flag for t + 1; a grant in t pushes at the end of t
//            and clears the flag for t + 1; the lost count of the end of t shows from t + 1.
// Handshake: push_o is valid only with room_i (the FIFO holds fewer than its depth).
module arp_trace_arb
  import arp_pkg::*;
  import arp_trace_pkg::*;
#(
    parameter int unsigned NUM_PD = 3,
    parameter int unsigned N_SRC  = 17
) (
    // Always-on clock and reset
    input  logic                            aon_clk_i,
    input  logic                            aon_rst_ni,
    // Records produced in this cycle, per source
    input  logic        [        N_SRC-1:0] prod_i,
    input  arp_tr_rec_t [        N_SRC-1:0] rec_i,
    // Capture gating: the trace captures, the type enables and the power domain mask
    input  logic                            cap_en_i,
    input  logic        [TR_TYPE_SET_W-1:0] type_en_i,
    input  logic        [       NUM_PD-1:0] pd_mask_i,
    // Stop or restart: clear every pending flag; restart: arbiter pointer to N_SRC - 1, and
    // the lost count cleared (also alone by its command)
    input  logic                            flush_i,
    input  logic                            ptr_rst_i,
    input  logic                            lost_clr_i,
    // FIFO push (valid only with room)
    input  logic                            room_i,
    output logic                            push_o,
    output arp_tr_rec_t                     push_rec_o,
    // Records lost, saturating
    output logic        [    TR_LOST_W-1:0] lost_o
);

  `include "arp_assert.svh"

  localparam int unsigned IW = (N_SRC > 1) ? $clog2(N_SRC) : 1;
  localparam int unsigned CW = $clog2(N_SRC + 1);  // losses in one cycle

  if (N_SRC < 2 || N_SRC > 64) begin : g_chk_n_src
    $error("arp_trace_arb: N_SRC must be 2 to 64");
  end
  if (NUM_PD < 1 || NUM_PD >= N_SRC) begin : g_chk_num_pd
    $error("arp_trace_arb: NUM_PD out of range");
  end

  // ----------------------------------------------------------------------------------------------
  // Capture
  // ----------------------------------------------------------------------------------------------
  logic        [N_SRC-1:0] cap;  // the record is captured
  logic        [N_SRC-1:0] lost;  // captured while the flag is set and not granted
  logic        [N_SRC-1:0] pend_q;
  logic        [N_SRC-1:0] pend_d;
  logic        [N_SRC-1:0] gnt;
  arp_tr_rec_t [N_SRC-1:0] rec_q;  // datapath: read only while the flag is set

  logic        [N_SRC-1:0] pd_mask;  // the mask at the power domain sources' indices

  assign pd_mask = N_SRC'(pd_mask_i);

  always_comb begin : p_cap
    for (int unsigned s = 0; s < N_SRC; s++) begin
      cap[s]  = prod_i[s] && cap_en_i && type_en_i[rec_i[s].rtype] && ((s >= NUM_PD) || pd_mask[s]);
      lost[s] = cap[s] && pend_q[s] && !gnt[s];
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Round-robin arbiter: the first pending source after the last granted one (ptr_q)
  // ----------------------------------------------------------------------------------------------
  logic [   IW-1:0] ptr_q;
  logic [   IW-1:0] ptr_d;
  logic [N_SRC-1:0] above;  // sources after the pointer
  logic [N_SRC-1:0] req_hi;
  logic             any_hi;

  always_comb begin : p_arb
    for (int unsigned s = 0; s < N_SRC; s++) above[s] = (s > 32'(ptr_q));
    req_hi = pend_q & above;
    any_hi = |req_hi;
    gnt    = '0;
    ptr_d  = ptr_q;
    if (room_i) begin
      // Highest index first in the loop, so the lowest qualifying index is the one kept
      for (int s = int'(N_SRC) - 1; s >= 0; s--) begin
        if (any_hi ? req_hi[s] : pend_q[s]) begin
          gnt    = '0;
          gnt[s] = 1'b1;
          ptr_d  = IW'(s);
        end
      end
    end
  end

  assign push_o = |gnt;

  // Record of the granted source (one-hot AND-OR)
  always_comb begin : p_push_rec
    push_rec_o = '0;
    for (int unsigned s = 0; s < N_SRC; s++) begin
      push_rec_o = push_rec_o | (gnt[s] ? rec_q[s] : '0);
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Pending flags and record registers
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_pend
    for (int unsigned s = 0; s < N_SRC; s++) begin
      if (flush_i) pend_d[s] = 1'b0;
      else if (cap[s] && (!pend_q[s] || gnt[s])) pend_d[s] = 1'b1;
      else if (gnt[s]) pend_d[s] = 1'b0;
      else pend_d[s] = pend_q[s];
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      pend_q <= '0;
      ptr_q  <= IW'(N_SRC - 1);
    end else begin
      pend_q <= pend_d;
      ptr_q  <= ptr_rst_i ? IW'(N_SRC - 1) : ptr_d;
    end
  end

  for (genvar s = 0; s < N_SRC; s++) begin : g_rec
    always_ff @(posedge aon_clk_i) begin
      if (cap[s] && (!pend_q[s] || gnt[s])) rec_q[s] <= rec_i[s];
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Lost count: the losses of this cycle added to the count (or to zero after a clear)
  // ----------------------------------------------------------------------------------------------
  logic [       CW-1:0] n_lost;
  logic [  TR_LOST_W:0] lost_sum;
  logic [TR_LOST_W-1:0] lost_q;
  logic [TR_LOST_W-1:0] lost_d;

  always_comb begin : p_lost
    n_lost = '0;
    for (int unsigned s = 0; s < N_SRC; s++) n_lost = n_lost + CW'(lost[s]);
    lost_sum = (lost_clr_i ? '0 : {1'b0, lost_q}) + (TR_LOST_W + 1)'(n_lost);
    lost_d   = lost_sum[TR_LOST_W] ? '1 : lost_sum[TR_LOST_W-1:0];
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      lost_q <= '0;
    end else begin
      lost_q <= lost_d;
    end
  end

  assign lost_o = lost_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_gnt_onehot, `ARP_ONEHOT0(gnt), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_gnt_pend, (gnt & ~pend_q) == '0, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_gnt_room, !push_o || room_i, aon_clk_i, aon_rst_ni)
  // Work conserving: a pending source is granted whenever the FIFO has room
  `ARP_ASSERT_EXPR(a_gnt_any, !(room_i && (pend_q != '0)) || push_o, aon_clk_i, aon_rst_ni)
  // The count only grows between clears, and stays at its ceiling
  `ARP_ASSERT(a_lost_grow, !$past(lost_clr_i) |-> (lost_q >= $past(lost_q)), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {push_o, lost_o}, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_rec, push_o ? push_rec_o : '0, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_lost, lost != '0, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_cap_gnt, (cap & pend_q & gnt) != '0, aon_clk_i, aon_rst_ni)

endmodule
