// Trace buffer store: FIFO, RAM, clear walk, write pointer, wrap, stop and trigger, fetch.
// Function : a four-record FIFO between the arbiter and the RAM (arp_ram_sp, DEPTH x 64). The
//            RAM port serves, in priority, the clear walk after reset (word i zeroed in cycle i,
//            init_done from cycle DEPTH), a fetch of the software read, and the FIFO's oldest
//            record while the trace is not stopped. A record write moves the write pointer;
//            the write to the last word wraps (wrap mode) or stops the trace (stop mode); the
//            trigger's record and the programmed number of records after it stop the trace. A
//            stopping write or a restart empties the FIFO and flushes the arbiter's flags.
// Latency  : a push in cycle t is written in t + 1 at the earliest; a fetch in cycle f gives
//            rdata_o from f + 1, held until the next fetch; the effects of a write in x show in
//            the status from x + 1, and a stopping write pulses stop_evt_o in x + 1.
// Handshake: push_i only with room_o; fetch_i only with init_done (a fetch before it would read
//            a word the walk has not yet cleared).
module arp_trace_buf
  import arp_pkg::*;
  import arp_trace_pkg::*;
#(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned AW    = $clog2(DEPTH)
) (
    // Always-on clock and reset
    input  logic                        aon_clk_i,
    input  logic                        aon_rst_ni,
    // Arbiter: the granted record (push) and the FIFO's room
    input  logic                        push_i,
    input  arp_tr_rec_t                 push_rec_i,
    output logic                        room_o,
    // Register file: configuration, restart (pulse), fetch of the software read (pulse)
    input  arp_tr_cfg_t                 cfg_i,
    input  logic                        restart_i,
    input  logic                        fetch_i,
    input  logic         [      AW-1:0] fetch_addr_i,
    // RAM read data: the word of the last fetch
    output logic         [TR_REC_W-1:0] rdata_o,
    // Stopping write or restart in this cycle (flush of the arbiter), the trace stopped
    // (level), and the stop event (pulse in the cycle after the stopping write)
    output logic                        flush_o,
    output logic                        stopped_o,
    output logic                        stop_evt_o,
    // Status
    output logic                        init_done_o,
    output logic                        wrap_o,
    output logic                        stop_full_o,
    output logic                        stop_trig_o,
    output arp_tr_trig_e                trig_st_o,
    output logic         [      AW-1:0] wptr_o,
    output logic                        trig_valid_o,
    output logic         [      AW-1:0] trig_pos_o
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (DEPTH < 128 || DEPTH > 1024 || (DEPTH & (DEPTH - 1)) != 0) begin : g_chk_depth
    $error("arp_trace_buf: DEPTH must be a power of two from 128 to 1024");
  end
  if (AW != $clog2(DEPTH)) begin : g_chk_aw
    $error("arp_trace_buf: AW must be log2(DEPTH)");
  end

  localparam int unsigned FD = TR_FIFO_DEPTH;
  localparam int unsigned FAW = $clog2(FD);

  // ----------------------------------------------------------------------------------------------
  // Clear walk
  // ----------------------------------------------------------------------------------------------
  logic [AW-1:0] walk_q;
  logic          init_done_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      walk_q      <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      walk_q      <= walk_q + AW'(1);
      init_done_q <= (walk_q == AW'(DEPTH - 1));
    end
  end

  // ----------------------------------------------------------------------------------------------
  // FIFO (datapath entries; pointers and count reset)
  // ----------------------------------------------------------------------------------------------
  arp_tr_rec_t [ FD-1:0] fifo_q;
  logic        [FAW-1:0] fifo_wr_q;
  logic        [FAW-1:0] fifo_rd_q;
  logic        [  FAW:0] fifo_cnt_q;
  logic                  stopped;
  logic                  wr_rec;  // the FIFO's oldest record is written this cycle
  logic                  flush;
  arp_tr_rec_t           head;

  assign stopped = stop_full_o || stop_trig_o;
  assign head    = fifo_q[fifo_rd_q];
  assign wr_rec  = init_done_q && !fetch_i && (fifo_cnt_q != '0) && !stopped;
  assign room_o  = (fifo_cnt_q < (FAW + 1)'(FD));

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      fifo_wr_q  <= '0;
      fifo_rd_q  <= '0;
      fifo_cnt_q <= '0;
    end else if (flush) begin
      fifo_wr_q  <= '0;
      fifo_rd_q  <= '0;
      fifo_cnt_q <= '0;
    end else begin
      if (push_i) fifo_wr_q <= fifo_wr_q + FAW'(1);
      if (wr_rec) fifo_rd_q <= fifo_rd_q + FAW'(1);
      fifo_cnt_q <= fifo_cnt_q + (FAW + 1)'(push_i) - (FAW + 1)'(wr_rec);
    end
  end

  always_ff @(posedge aon_clk_i) begin
    if (push_i) fifo_q[fifo_wr_q] <= push_rec_i;
  end

  // ----------------------------------------------------------------------------------------------
  // RAM port: walk, then fetch over record write
  // ----------------------------------------------------------------------------------------------
  logic                ram_req;
  logic                ram_we;
  logic [      AW-1:0] ram_addr;
  logic [TR_REC_W-1:0] ram_wdata;
  logic [      AW-1:0] wptr_q;

  always_comb begin : p_port
    if (!init_done_q) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = walk_q;
      ram_wdata = '0;
    end else begin
      ram_req   = fetch_i || wr_rec;
      ram_we    = !fetch_i;
      ram_addr  = fetch_i ? fetch_addr_i : wptr_q;
      ram_wdata = head;
    end
  end

  arp_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(TR_REC_W)
  ) u_ram (
      .clk_i  (aon_clk_i),
      .rst_ni (aon_rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(rdata_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Write pointer, wrap, stop and trigger
  // ----------------------------------------------------------------------------------------------
  logic                         wrap_q;
  logic                         wrap_d;
  logic                         stop_full_q;
  logic                         stop_full_d;
  logic                         stop_trig_q;
  logic                         stop_trig_d;
  arp_tr_trig_e                 trig_q;
  arp_tr_trig_e                 trig_d;
  logic         [TR_POST_W-1:0] rem_q;  // records still to write after the trigger record
  logic         [TR_POST_W-1:0] rem_d;
  logic                         tvalid_q;
  logic                         tvalid_d;
  logic         [       AW-1:0] tpos_q;
  logic         [       AW-1:0] tpos_d;
  logic         [       AW-1:0] wptr_d;
  logic                         stop_evt_q;
  logic                         last_word;  // the write is to word DEPTH - 1
  logic                         is_trig;  // the write is the trigger record
  logic                         full_now;
  logic                         trig_now;

  assign last_word = (wptr_q == AW'(DEPTH - 1));
  assign is_trig   = (trig_q == TR_TRIG_IDLE) && cfg_i.trig_en && cfg_i.trig_types[head.rtype];

  always_comb begin : p_wr
    wptr_d      = wptr_q;
    wrap_d      = wrap_q;
    stop_full_d = stop_full_q;
    stop_trig_d = stop_trig_q;
    trig_d      = trig_q;
    rem_d       = rem_q;
    tvalid_d    = tvalid_q;
    tpos_d      = tpos_q;
    full_now    = 1'b0;
    trig_now    = 1'b0;
    if (wr_rec) begin
      wptr_d = wptr_q + AW'(1);
      if (last_word && !cfg_i.stop) wrap_d = 1'b1;
      if (last_word && cfg_i.stop) full_now = 1'b1;
      if (is_trig) begin
        tvalid_d = 1'b1;
        tpos_d   = wptr_q;
        rem_d    = cfg_i.trig_post;
        if (cfg_i.trig_post == '0) begin
          trig_d   = TR_TRIG_DONE;
          trig_now = 1'b1;
        end else begin
          trig_d = TR_TRIG_TRIGGERED;
        end
      end else if (trig_q == TR_TRIG_TRIGGERED) begin
        rem_d = rem_q - TR_POST_W'(1);
        if (rem_q == TR_POST_W'(1)) begin
          trig_d   = TR_TRIG_DONE;
          trig_now = 1'b1;
        end
      end
      stop_full_d = stop_full_q || full_now;
      stop_trig_d = stop_trig_q || trig_now;
    end
    // A restart replaces every effect of this cycle's write
    if (restart_i) begin
      wptr_d      = '0;
      wrap_d      = 1'b0;
      stop_full_d = 1'b0;
      stop_trig_d = 1'b0;
      trig_d      = TR_TRIG_IDLE;
      rem_d       = '0;
      tvalid_d    = 1'b0;
      tpos_d      = '0;
    end
  end

  assign flush = (full_now || trig_now) || restart_i;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      wptr_q      <= '0;
      wrap_q      <= 1'b0;
      stop_full_q <= 1'b0;
      stop_trig_q <= 1'b0;
      trig_q      <= TR_TRIG_IDLE;
      rem_q       <= '0;
      tvalid_q    <= 1'b0;
      tpos_q      <= '0;
      stop_evt_q  <= 1'b0;
    end else begin
      wptr_q      <= wptr_d;
      wrap_q      <= wrap_d;
      stop_full_q <= stop_full_d;
      stop_trig_q <= stop_trig_d;
      trig_q      <= trig_d;
      rem_q       <= rem_d;
      tvalid_q    <= tvalid_d;
      tpos_q      <= tpos_d;
      stop_evt_q  <= (full_now || trig_now) && !restart_i;
    end
  end

  assign flush_o      = flush;
  assign stopped_o    = stopped;
  assign stop_evt_o   = stop_evt_q;
  assign init_done_o  = init_done_q;
  assign wrap_o       = wrap_q;
  assign stop_full_o  = stop_full_q;
  assign stop_trig_o  = stop_trig_q;
  assign trig_st_o    = ((trig_q == TR_TRIG_IDLE) && cfg_i.trig_en) ? TR_TRIG_ARMED : trig_q;
  assign wptr_o       = wptr_q;
  assign trig_valid_o = tvalid_q;
  assign trig_pos_o   = tpos_q;

  // Configuration fields the store does not use
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.en, cfg_i.type_en, cfg_i.pd_mask};

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_push_room, !push_i || room_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_fifo_cnt, fifo_cnt_q <= (FAW + 1)'(FD), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_fetch_init, !fetch_i || init_done_q, aon_clk_i, aon_rst_ni)
  // The RAM is read only after the walk; no record is written while stopped
  `ARP_ASSERT_EXPR(a_read_init, !(ram_req && !ram_we) || init_done_q, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_no_wr_stopped, !(wr_rec && stopped), aon_clk_i, aon_rst_ni)
  // The trigger state register holds IDLE, TRIGGERED or DONE only
  `ARP_ASSERT_EXPR(a_trig_enc, trig_q != TR_TRIG_ARMED, aon_clk_i, aon_rst_ni)
  // The write pointer moves by one per record write, or to zero at a restart
  `ARP_ASSERT(a_wptr_step, !$past(restart_i) |-> (wptr_q == $past(wptr_q) + AW'($past(wr_rec))),
              aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {room_o, flush_o, stopped_o, stop_evt_o, init_done_o, wptr_o},
                    aon_clk_i, aon_rst_ni)

`ifdef ARP_CHECKERS
  // Records written after the trigger record: the stop comes with the programmed count
  logic [TR_POST_W-1:0] chk_post_q;  // TR_TRIG_POST taken at the trigger
  logic [  TR_POST_W:0] chk_after_q;  // records written after the trigger record

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      chk_post_q  <= '0;
      chk_after_q <= '0;
    end else if (restart_i) begin
      chk_post_q  <= '0;
      chk_after_q <= '0;
    end else if (wr_rec && is_trig) begin
      chk_post_q  <= cfg_i.trig_post;
      chk_after_q <= '0;
    end else if (wr_rec && (trig_q == TR_TRIG_TRIGGERED)) begin
      chk_after_q <= chk_after_q + (TR_POST_W + 1)'(1);
    end
  end

  `ARP_ASSERT(a_trig_count, $rose(stop_trig_q) |-> (chk_after_q == {1'b0, chk_post_q}), aon_clk_i,
              aon_rst_ni)
  `ARP_COVER(c_trig_stop, stop_evt_q && stop_trig_q, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_full_stop, stop_evt_q && stop_full_q, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_wrap, wr_rec && last_word && !cfg_i.stop, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_fetch_wait, fetch_i && (fifo_cnt_q != '0) && !stopped, aon_clk_i, aon_rst_ni)
`endif

endmodule
