// Request queue and software target of the domain policy unit.
// Function : QDEPTH modes in order (circular buffer, pointers wrap by compare); flushed while
//            flush_i (dynamic mode, emergency, trip, system target): pointers and count cleared,
//            pushes accepted and dropped. The software own target is the head, or with an empty
//            queue the software target register: the mode of the last pop, the settled mode
//            after a deny or abort and while flushed, OFF from a FAULT on (flushed or not: a
//            FAULT ends at OFF, so the domain does not come back up by itself after its clear).
// Latency  : a push is the head from the next cycle; a head equal to the settled mode while the
//            domain is settled pops in its first cycle (pop_now_o, result DONE); a pop at a
//            completion takes effect in the next cycle.
// Handshake: push_i/push_ready_o valid/ready (ready while not full, or while flushed).
module arp_pd_queue
  import arp_pkg::*;
  import arp_pd_policy_pkg::*;
#(
    parameter int unsigned QDEPTH = 2
) (
    // Always-on clock and reset
    input  logic                         aon_clk_i,
    input  logic                         aon_rst_ni,
    // Request queue push from the register block (valid/ready), and the flush (level)
    input  arp_pol_push_t                push_i,
    output logic                         push_ready_o,
    input  logic                         flush_i,
    // Transition state machine: settled and not in FAULT, the settled mode, the completing
    // transition served the head (pulse), and the outcome of its cycle
    input  logic                         settled_i,
    input  arp_mode_e                    cur_mode_i,
    input  logic                         head_done_i,
    input  arp_pol_res_t                 res_i,
    // The domain is in FAULT (waiting for, or serving, its fault clear)
    input  logic                         in_fault_i,
    // Queue state and the software own target
    output logic                         nonempty_o,
    output arp_mode_e                    head_o,
    output logic          [QLEVEL_W-1:0] level_o,
    output logic                         pop_now_o,
    output arp_mode_e                    own_sw_o
);

  `include "arp_assert.svh"

  if (QDEPTH < 1 || QDEPTH > MAX_QDEPTH) begin : g_chk_qdepth
    $error("arp_pd_queue: QDEPTH out of range");
  end

  localparam int unsigned PTR_W = (QDEPTH > 1) ? $clog2(QDEPTH) : 1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(QDEPTH - 1);
  localparam logic [QLEVEL_W-1:0] Q_FULL = QLEVEL_W'(QDEPTH);

  arp_mode_e [  QDEPTH-1:0] q_mem_q;
  logic      [   PTR_W-1:0] q_wr_ptr_q;
  logic      [   PTR_W-1:0] q_wr_ptr_d;
  logic      [   PTR_W-1:0] q_rd_ptr_q;
  logic      [   PTR_W-1:0] q_rd_ptr_d;
  logic      [QLEVEL_W-1:0] q_cnt_q;
  logic      [QLEVEL_W-1:0] q_cnt_d;
  arp_mode_e                sw_tgt_q;  // software target once the queue is empty
  arp_mode_e                sw_tgt_d;

  logic                     q_full;
  logic                     q_nonempty;
  logic                     q_push;  // store the pushed mode (not while flushed)
  logic                     q_pop;  // drop the head
  arp_mode_e                q_head;
  logic                     pop_now;  // head equals the settled mode: DONE at once
  logic                     cancel;  // a DENIED or ABORTED completion

  // A refused fault clear leaves the software target alone
  logic                     unused_res;
  assign unused_res = res_i.clr_denied;

  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] p);
    return (p == PTR_LAST) ? '0 : p + PTR_W'(1);
  endfunction

  assign q_full       = (q_cnt_q == Q_FULL);
  assign q_nonempty   = (q_cnt_q != '0);
  assign q_head       = q_mem_q[q_rd_ptr_q];
  // Pushes while flushed are accepted and discarded, so the register block never stalls there.
  assign push_ready_o = !q_full || flush_i;
  assign q_push       = push_i.valid && push_ready_o && !flush_i;
  assign pop_now      = settled_i && !flush_i && q_nonempty && (q_head == cur_mode_i);
  assign q_pop        = q_nonempty && (pop_now || head_done_i);

  always_comb begin : p_queue_ptr
    q_wr_ptr_d = q_wr_ptr_q;
    q_rd_ptr_d = q_rd_ptr_q;
    q_cnt_d    = q_cnt_q;
    if (flush_i) begin
      q_wr_ptr_d = '0;
      q_rd_ptr_d = '0;
      q_cnt_d    = '0;
    end else begin
      if (q_push) q_wr_ptr_d = ptr_inc(q_wr_ptr_q);
      if (q_pop) q_rd_ptr_d = ptr_inc(q_rd_ptr_q);
      if (q_push && !q_pop) q_cnt_d = q_cnt_q + QLEVEL_W'(1);
      else if (q_pop && !q_push) q_cnt_d = q_cnt_q - QLEVEL_W'(1);
    end
  end

  // A deny leaves the domain where it is and a fault ends at OFF: either cancels the software
  // target, so a denied transition is not retried by itself. While flushed the software target
  // follows the settled mode, so leaving dynamic mode, an emergency or a system target keeps
  // the domain where it is; in FAULT it is OFF even while flushed (the settled mode still shows
  // the mode the failed transition left, which a system target's drop would otherwise take up).
  assign cancel = (res_i.result == RES_DENIED) || (res_i.result == RES_ABORTED);

  always_comb begin : p_sw_target
    sw_tgt_d = sw_tgt_q;
    if (res_i.fault || in_fault_i) sw_tgt_d = MODE_OFF;
    else if (flush_i || cancel) sw_tgt_d = res_i.mode;
    else if (q_pop) sw_tgt_d = q_head;
  end

  // Storage: a datapath register written only at the write pointer.
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      q_mem_q <= {QDEPTH{MODE_OFF}};
    end else if (q_push) begin
      q_mem_q[q_wr_ptr_q] <= push_i.mode;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      q_wr_ptr_q <= '0;
      q_rd_ptr_q <= '0;
      q_cnt_q    <= '0;
      sw_tgt_q   <= MODE_OFF;
    end else begin
      q_wr_ptr_q <= q_wr_ptr_d;
      q_rd_ptr_q <= q_rd_ptr_d;
      q_cnt_q    <= q_cnt_d;
      sw_tgt_q   <= sw_tgt_d;
    end
  end

  assign nonempty_o = q_nonempty;
  assign head_o     = q_head;
  assign level_o    = q_cnt_q;
  assign pop_now_o  = pop_now;
  assign own_sw_o   = q_nonempty ? q_head : sw_tgt_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_q_level, q_cnt_q <= Q_FULL, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_push_hold, push_i.valid && !push_ready_o |=> push_i.valid && $stable(push_i.mode),
              aon_clk_i, aon_rst_ni)
  // While flushed the queue is empty from the next cycle on; a head served by a completion is
  // still in the queue
  `ARP_ASSERT_EXPR(a_flush_empty, !flush_i || (q_cnt_d == '0), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_head_done, !head_done_i || q_nonempty || flush_i, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_queue, {push_ready_o, nonempty_o, level_o, own_sw_o}, aon_clk_i,
                    aon_rst_ni)

endmodule
