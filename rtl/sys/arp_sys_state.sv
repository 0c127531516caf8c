// System power-state controller (aon_clk).
// Function : moves every power domain of a table row to the row's mode at once through its own
//            policy unit (sys_tgt_o: while valid, the domain's own target) and sends the row's
//            operating points to the DVFS controllers; serves the sleep handshake (entry to the
//            sleep row, acknowledge, exit to its wake row on an enabled wake input, timer match or
//            interrupt line); tracks each domain of a move until it is reached or leaves it
//            (deny, abort, FAULT, emergency seen from the move's load on), with the partial
//            record, counts and events.
// Latency  : a command, a synchronized sleep request or a wake condition changes sys_tgt_o and
//            the DVFS requests one cycle later; a move completes in the cycle its last domain is
//            reached or leaves, and the state, acknowledge and events follow one cycle later.
// Handshake: sleep_req_i / sleep_ack_o four-phase with the requester (asynchronous request,
//            through arp_sync2; the acknowledge is a flop). cmd_i.valid, evt_o and the DVFS
//            requests and sys_tgt_o[d].load are one-cycle pulses. sys_drop_i is the policy units'
//            level "system target dropped after a deny, abort or FAULT", high until this unit
//            lowers the target or loads it again; in the load's cycle it is an earlier move's.
module arp_sys_state
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD       = 3,
    parameter int unsigned NUM_DVFS     = 1,
    parameter int unsigned NUM_OPP      = 4,
    parameter int unsigned NUM_WAKE     = 4,
    parameter int unsigned NUM_WKUP_CMP = 2,
    parameter int unsigned NUM_SYS_ROW  = 4
) (
    // Always-on clock and reset (power-on)
    input  logic                                       aon_clk_i,
    input  logic                                       aon_rst_ni,
    // Register file: configuration, the table, the command, status and events
    input  arp_sys_cfg_t                               cfg_i,
    input  arp_sys_row_t [ NUM_SYS_ROW-1:0]            row_i,
    input  arp_sys_cmd_t                               cmd_i,
    output arp_sys_sts_t                               sts_o,
    output arp_sys_evt_t                               evt_o,
    // Sleep handshake with the system control processor (request asynchronous)
    input  logic                                       sleep_req_i,
    output logic                                       sleep_ack_o,
    // Wake sources: synchronized wake inputs, timer matches, the interrupt lines
    input  logic         [    NUM_WAKE-1:0]            wake_sync_i,
    input  logic         [NUM_WKUP_CMP-1:0]            wkup_match_i,
    input  logic                                       irq_s_i,
    input  logic                                       irq_ns_i,
    // Policy units: status, the system target's drop, and the system target
    input  arp_pd_sts_t  [      NUM_PD-1:0]            pd_sts_i,
    input  logic         [      NUM_PD-1:0]            sys_drop_i,
    output arp_sys_tgt_t [      NUM_PD-1:0]            sys_tgt_o,
    // Thermal manager: emergency OFF per domain and the trip (levels)
    input  logic         [      NUM_PD-1:0]            emerg_off_i,
    input  logic                                       frozen_i,
    // DVFS controllers: one-cycle point requests (the software request path)
    output logic         [    NUM_DVFS-1:0]            dvfs_req_valid_o,
    output logic         [    NUM_DVFS-1:0][OPP_W-1:0] dvfs_req_opp_o
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_sys_state: NUM_PD out of range");
  end
  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_num_dvfs
    $error("arp_sys_state: NUM_DVFS out of range");
  end
  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_chk_num_opp
    $error("arp_sys_state: NUM_OPP out of range");
  end
  if (NUM_WAKE < 1 || NUM_WAKE > MAX_WAKE) begin : g_chk_num_wake
    $error("arp_sys_state: NUM_WAKE out of range");
  end
  if (NUM_WKUP_CMP < 1 || NUM_WKUP_CMP > MAX_WKUP_CMP) begin : g_chk_num_wkup_cmp
    $error("arp_sys_state: NUM_WKUP_CMP out of range");
  end
  if (NUM_SYS_ROW < 2 || NUM_SYS_ROW > MAX_SYS_ROW) begin : g_chk_num_sys_row
    $error("arp_sys_state: NUM_SYS_ROW out of range");
  end

  localparam logic [SYS_CNT_W-1:0] CNT_MAX = '1;

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,  // no move; domains of the last move may be held
    ST_MOVE  = 3'd1,  // software move, or its return to the wake row
    ST_ENTER = 3'd2,  // sleep entry, acknowledge low
    ST_SLEEP = 3'd3,  // sleep row reached, acknowledge high
    ST_EXIT  = 3'd4   // exit to the wake row, acknowledge high
  } st_e;

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  st_e                                       st_q;
  st_e                                       st_d;
  logic         [  SYS_ROW_W-1:0]            cur_row_q;  // row of the last completed move
  logic         [  SYS_ROW_W-1:0]            cur_row_d;
  logic         [  SYS_ROW_W-1:0]            tgt_row_q;  // row of the move in progress
  logic         [  SYS_ROW_W-1:0]            tgt_row_d;
  logic                                      hold_q;  // keep the domains after the move
  logic                                      hold_d;
  logic                                      ret_q;  // the move is a return after a partial entry
  logic                                      ret_d;
  logic                                      drop_q;  // a domain left this move short of its target
  logic                                      drop_d;
  logic                                      ack_q;
  logic                                      ack_d;
  logic                                      served_q;  // the sleep request high now was taken
  logic                                      served_d;
  logic         [SYS_CAUSE_W-1:0]            cause_q;
  logic         [SYS_CAUSE_W-1:0]            cause_d;
  logic         [     NUM_PD-1:0]            act_q;  // the domain has the system target
  logic         [     NUM_PD-1:0]            act_d;
  logic         [     NUM_PD-1:0]            ld_q;  // the domain's target loaded last cycle
  logic         [     NUM_PD-1:0]            ld_d;
  arp_mode_e    [     NUM_PD-1:0]            tgt_q;  // its mode
  arp_mode_e    [     NUM_PD-1:0]            tgt_d;
  logic         [     NUM_PD-1:0]            part_q;  // SYS_PARTIAL
  logic         [     NUM_PD-1:0]            part_d;
  logic         [  SYS_CNT_W-1:0]            sleep_cnt_q;
  logic         [  SYS_CNT_W-1:0]            part_cnt_q;
  arp_sys_evt_t                              evt_q;
  arp_sys_evt_t                              evt_d;
  logic         [   NUM_DVFS-1:0]            dvfs_v_q;
  logic         [   NUM_DVFS-1:0]            dvfs_v_d;
  logic         [   NUM_DVFS-1:0][OPP_W-1:0] dvfs_opp_q;

  // ----------------------------------------------------------------------------------------------
  // Sleep request synchronizer and wake condition
  // ----------------------------------------------------------------------------------------------
  logic                                      req_s;  // synchronized sleep request
  logic         [SYS_CAUSE_W-1:0]            cause_now;  // wake causes present this cycle
  logic                                      wake_cond;
  logic                                      sleep_take;  // a new sleep request is taken this cycle

  arp_sync2 #(
      .WIDTH(1)
  ) u_req_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (sleep_req_i),
      .q_o   (req_s)
  );

  always_comb begin : p_wake
    cause_now                 = '0;
    cause_now[SYS_CAUSE_WAKE] = |(wake_sync_i & cfg_i.wake_en[NUM_WAKE-1:0]);
    cause_now[SYS_CAUSE_TMR]  = |(wkup_match_i & cfg_i.tmr_en[NUM_WKUP_CMP-1:0]);
    cause_now[SYS_CAUSE_IRQ]  = (irq_s_i && cfg_i.irq_s_en) || (irq_ns_i && cfg_i.irq_ns_en);
    cause_now[SYS_CAUSE_REQ]  = !req_s;
    wake_cond                 = |cause_now;
  end

  assign sleep_take = req_s && !served_q && cfg_i.sleep_en;

  // ----------------------------------------------------------------------------------------------
  // Domains of the move: reached, leaving, still pending
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0] reached;  // settled at its system target, and that is its effective target
  logic [NUM_PD-1:0] leave;  // leaves the move this cycle
  logic [NUM_PD-1:0] drop_new;  // a drop of this move: not the one standing in its load's cycle
  logic [NUM_PD-1:0] pending;
  logic [NUM_PD-1:0] drop_now;  // leaves it short of its target
  logic              moving;
  logic              complete;

  always_comb begin : p_dom
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      reached[d] = act_q[d] && (pd_sts_i[d].cur_mode == tgt_q[d]) && !pd_sts_i[d].busy &&
          !pd_sts_i[d].fault && (pd_sts_i[d].tgt_mode == tgt_q[d]);
      // In the cycle of its load (ld_q) the policy unit still shows an earlier move's drop,
      // which the load clears: only a drop seen after that cycle is a leave of this move
      drop_new[d] = sys_drop_i[d] && !ld_q[d];
      leave[d] = act_q[d] && (drop_new[d] || pd_sts_i[d].fault || emerg_off_i[d] || frozen_i);
      pending[d] = act_q[d] && !reached[d] && !leave[d];
      drop_now[d] = leave[d] && !reached[d];
    end
  end

  assign moving   = (st_q == ST_MOVE) || (st_q == ST_ENTER) || (st_q == ST_EXIT);
  assign complete = moving && (pending == '0);

  // ----------------------------------------------------------------------------------------------
  // Controller state: which move starts, when a move ends
  // ----------------------------------------------------------------------------------------------
  logic                 load;  // a move starts: targets from row load_row
  logic [SYS_ROW_W-1:0] load_row;
  logic                 new_rec;  // a software move or sleep entry: a new partial record
  logic                 rel_all;  // every domain released
  logic                 cmd_ok;  // a row command with a row that exists
  logic                 move_drop;  // this move had a drop, this cycle included
  logic                 cnt_sleep;
  logic                 cnt_part;

  assign cmd_ok    = cmd_i.valid && !cmd_i.rel && (32'(cmd_i.row) < NUM_SYS_ROW);
  assign move_drop = drop_q || (drop_now != '0);

  always_comb begin : p_fsm
    st_d      = st_q;
    cur_row_d = cur_row_q;
    hold_d    = hold_q;
    ret_d     = ret_q;
    ack_d     = ack_q;
    cause_d   = cause_q;
    load      = 1'b0;
    load_row  = tgt_row_q;
    new_rec   = 1'b0;
    rel_all   = 1'b0;
    cnt_sleep = 1'b0;
    cnt_part  = 1'b0;
    evt_d     = '0;
    unique case (st_q)
      ST_IDLE, ST_MOVE: begin
        if (sleep_take) begin
          // A sleep request replaces a software move; a command of the same cycle is refused
          load          = 1'b1;
          load_row      = cfg_i.sleep_row;
          new_rec       = 1'b1;
          hold_d        = 1'b1;
          ret_d         = 1'b0;
          cause_d       = '0;
          st_d          = ST_ENTER;
          evt_d.cmd_err = cmd_i.valid;
        end else if (cmd_i.valid && cmd_i.rel) begin
          rel_all = 1'b1;
          hold_d  = 1'b0;
          st_d    = ST_IDLE;
        end else if (cmd_ok) begin
          load     = 1'b1;
          load_row = cmd_i.row;
          new_rec  = 1'b1;
          hold_d   = cmd_i.hold;
          ret_d    = 1'b0;
          st_d     = ST_MOVE;
        end else if (cmd_i.valid) begin
          evt_d.cmd_err = 1'b1;
        end else if (complete) begin
          if (move_drop && cfg_i.partial_back && !ret_q) begin
            // Partial entry: back to the wake row at once, released when that completes
            load          = 1'b1;
            load_row      = row_i[tgt_row_q].wake_row;
            ret_d         = 1'b1;
            hold_d        = 1'b0;
            cnt_part      = 1'b1;
            evt_d.partial = 1'b1;
          end else begin
            st_d            = ST_IDLE;
            cur_row_d       = tgt_row_q;
            rel_all         = !hold_q;
            cnt_part        = move_drop && !ret_q;
            evt_d.partial   = move_drop;
            evt_d.move_done = 1'b1;
          end
        end
      end
      ST_ENTER: begin
        evt_d.cmd_err = cmd_i.valid;
        if (wake_cond) begin
          // A wake during the entry reverses it
          load     = 1'b1;
          load_row = row_i[tgt_row_q].wake_row;
          ack_d    = 1'b1;
          cause_d  = cause_now;
          st_d     = ST_EXIT;
        end else if (complete) begin
          ack_d         = 1'b1;
          cnt_part      = move_drop;
          evt_d.partial = move_drop;
          if (move_drop && cfg_i.partial_back) begin
            load                    = 1'b1;
            load_row                = row_i[tgt_row_q].wake_row;
            cause_d                 = '0;
            cause_d[SYS_CAUSE_PART] = 1'b1;
            st_d                    = ST_EXIT;
          end else begin
            cur_row_d = tgt_row_q;
            cnt_sleep = 1'b1;
            st_d      = ST_SLEEP;
          end
        end
      end
      ST_SLEEP: begin
        evt_d.cmd_err = cmd_i.valid;
        if (wake_cond) begin
          load     = 1'b1;
          load_row = row_i[cur_row_q].wake_row;
          cause_d  = cause_now;
          st_d     = ST_EXIT;
        end
      end
      ST_EXIT: begin
        evt_d.cmd_err = cmd_i.valid;
        if (complete) begin
          ack_d           = 1'b0;
          rel_all         = 1'b1;
          hold_d          = 1'b0;
          cur_row_d       = tgt_row_q;
          evt_d.partial   = move_drop;
          evt_d.wake_done = 1'b1;
          st_d            = ST_IDLE;
        end
      end
      default: st_d = ST_IDLE;
    endcase
  end

  assign tgt_row_d = load ? load_row : tgt_row_q;
  assign drop_d    = load ? 1'b0 : move_drop;

  // The request high now is served once: a new sleep needs it seen low first (outside a
  // handshake, where low is a wake cause)
  always_comb begin : p_served
    served_d = served_q;
    if (sleep_take) served_d = 1'b1;
    else if (!req_s && (st_q == ST_IDLE || st_q == ST_MOVE)) served_d = 1'b0;
  end

  // ----------------------------------------------------------------------------------------------
  // System targets and the partial record
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_act
    act_d = act_q & ~leave;
    tgt_d = tgt_q;
    ld_d  = '0;
    if (rel_all) act_d = '0;
    if (load) begin
      for (int unsigned d = 0; d < NUM_PD; d++) begin
        act_d[d] = row_i[load_row].mask[d];
        tgt_d[d] = row_i[load_row].mode[d];
        ld_d[d]  = row_i[load_row].mask[d];
      end
    end
  end

  always_comb begin : p_part
    part_d = (new_rec ? '0 : part_q) | drop_now;
  end

  // DVFS requests of the row: one-cycle pulses; a point past NUM_OPP is not requested
  always_comb begin : p_dvfs
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      dvfs_v_d[k] = load && row_i[load_row].dvfs_mask[k] && (32'(row_i[load_row].opp[k]) < NUM_OPP);
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Register update
  // ----------------------------------------------------------------------------------------------
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      st_q      <= ST_IDLE;
      cur_row_q <= '0;
      tgt_row_q <= '0;
      hold_q    <= 1'b0;
      ret_q     <= 1'b0;
      drop_q    <= 1'b0;
      ack_q     <= 1'b0;
      served_q  <= 1'b0;
      cause_q   <= '0;
      act_q     <= '0;
      ld_q      <= '0;
      tgt_q     <= {NUM_PD{MODE_OFF}};
      part_q    <= '0;
      evt_q     <= '0;
      dvfs_v_q  <= '0;
    end else begin
      st_q      <= st_d;
      cur_row_q <= cur_row_d;
      tgt_row_q <= tgt_row_d;
      hold_q    <= hold_d;
      ret_q     <= ret_d;
      drop_q    <= drop_d;
      ack_q     <= ack_d;
      served_q  <= served_d;
      cause_q   <= cause_d;
      act_q     <= act_d;
      ld_q      <= ld_d;
      tgt_q     <= tgt_d;
      part_q    <= part_d;
      evt_q     <= evt_d;
      dvfs_v_q  <= dvfs_v_d;
    end
  end

  // Saturating counts
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      sleep_cnt_q <= '0;
      part_cnt_q  <= '0;
    end else begin
      if (cnt_sleep && (sleep_cnt_q != CNT_MAX)) sleep_cnt_q <= sleep_cnt_q + SYS_CNT_W'(1);
      if (cnt_part && (part_cnt_q != CNT_MAX)) part_cnt_q <= part_cnt_q + SYS_CNT_W'(1);
    end
  end

  // Requested points (datapath): loaded with every move, meaningful with their valid pulse
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      dvfs_opp_q <= '0;
    end else if (load) begin
      for (int unsigned k = 0; k < NUM_DVFS; k++) dvfs_opp_q[k] <= row_i[load_row].opp[k];
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_tgt_out
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      sys_tgt_o[d].valid = act_q[d];
      sys_tgt_o[d].mode  = tgt_q[d];
      sys_tgt_o[d].load  = ld_q[d];
    end
  end

  assign sleep_ack_o      = ack_q;
  assign evt_o            = evt_q;
  assign dvfs_req_valid_o = dvfs_v_q;
  assign dvfs_req_opp_o   = dvfs_opp_q;

  always_comb begin : p_sts
    sts_o           = '0;
    sts_o.cur_row   = cur_row_q;
    sts_o.tgt_row   = tgt_row_q;
    sts_o.entry     = (st_q == ST_MOVE) || (st_q == ST_ENTER);
    sts_o.exit      = (st_q == ST_EXIT) || ((st_q == ST_MOVE) && ret_q);
    sts_o.sleep     = ack_q;
    sts_o.hold      = (act_q != '0);
    sts_o.req       = req_s;
    sts_o.cause     = cause_q;
    sts_o.partial   = MAX_PD'(part_q);
    sts_o.sleep_cnt = sleep_cnt_q;
    sts_o.part_cnt  = part_cnt_q;
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // The acknowledge is high exactly in SLEEP and EXIT: it rises only at the end (or reversal) of
  // an entry and falls only when an exit completes
  `ARP_ASSERT_EXPR(a_ack_state, ack_q == ((st_q == ST_SLEEP) || (st_q == ST_EXIT)), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT(a_ack_rise, $rose(ack_q) |-> $past(st_q == ST_ENTER), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_ack_fall, $fell(ack_q) |-> $past(st_q == ST_EXIT && complete), aon_clk_i,
              aon_rst_ni)
  // Row indices stay inside the table (the register file keeps its row fields below the count)
  `ARP_ASSERT_EXPR(a_rows, (32'(tgt_row_q) < NUM_SYS_ROW) && (32'(cur_row_q) < NUM_SYS_ROW),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_load_row, !load || (32'(load_row) < NUM_SYS_ROW), aon_clk_i, aon_rst_ni)
  // Outside a move and without a hold no domain has the system target
  `ARP_ASSERT_EXPR(a_idle_free, !(st_q == ST_IDLE && !hold_q) || (act_q == '0), aon_clk_i,
                   aon_rst_ni)
  // A domain gets the system target only from a move
  `ARP_ASSERT(a_act_rise, $rose(act_q[0]) |-> $past(load), aon_clk_i, aon_rst_ni)
  // One move source per cycle, and the sleep request is taken once per high level
  `ARP_ASSERT_EXPR(a_load_rel, !(load && rel_all), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_take_once, sleep_take |=> !sleep_take, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {sys_tgt_o, sleep_ack_o, evt_o, dvfs_req_valid_o}, aon_clk_i,
                    aon_rst_ni)

`ifdef ARP_CHECKERS
  // leave and the drop inputs one cycle late, for the cover points below (each one expression,
  // as the formal reader takes them)
  logic [NUM_PD-1:0] leave_prev_q;
  logic [NUM_PD-1:0] drop_prev_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      leave_prev_q <= '0;
      drop_prev_q  <= '0;
    end else begin
      leave_prev_q <= leave;
      drop_prev_q  <= sys_drop_i;
    end
  end
`endif

  for (genvar d = 0; d < NUM_PD; d++) begin : g_dom_sva
    // A drop standing in the cycle of a domain's load (an earlier move's) is not a leave of the
    // new move: the domain keeps its target unless a FAULT, the emergency, the trip, a release
    // or another load takes it
    `ARP_ASSERT(a_old_drop_stays,
                ld_q[d] && sys_drop_i[d] && !(pd_sts_i[d].fault || emerg_off_i[d] || frozen_i)
                && !load && !rel_all |=> act_q[d],
                aon_clk_i, aon_rst_ni)
    // A load only where the domain gets the system target
    `ARP_ASSERT_EXPR(a_load_act, !ld_q[d] || act_q[d], aon_clk_i, aon_rst_ni)
    // A domain loaded again in the cycle after it left a move; a load meeting a drop's rise
    `ARP_COVER(c_load_after_leave, ld_q[d] && leave_prev_q[d], aon_clk_i, aon_rst_ni)
    `ARP_COVER(c_load_drop_rise, ld_q[d] && sys_drop_i[d] && !drop_prev_q[d], aon_clk_i, aon_rst_ni)
  end

  `ARP_COVER(c_reverse, (st_q == ST_ENTER) && wake_cond, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_partial_back, (st_q == ST_ENTER) && complete && move_drop && cfg_i.partial_back,
             aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_wake, (st_q == ST_SLEEP) && wake_cond, aon_clk_i, aon_rst_ni)

endmodule
