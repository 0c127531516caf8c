// Formal wrapper of the system power-state controller (arp_sys_state), also run in simulation.
// Function : properties of the specification's system power-state controller section
//            ("Controller states", the transitions, "Wake condition", "Sleep handshake") against
//            a model of the ports: the controller state, per domain the system target (act, tgt)
//            and its load pulse, the rows, the command's HOLD, the return flag, the move's drop,
//            the served flag and the two-flop request synchronizer, all advanced from the ports
//            by the specification's rules. Every input is free but the row index fields, which
//            the register file keeps below NUM_SYS_ROW.
// Latency  : the model's registers are the cycle after the condition, as the unit's; the
//            acknowledge, the system targets, the status fields and the events are compared in
//            every cycle.
// Handshake: sleep_req_i free (protocol errors included: a withdrawal is a wake).
// The specification leaves four same-cycle orders open; the model takes: a sleep request over a
//            SYS_CMD of its cycle (the command refused, CMD_ERR), a SYS_CMD over the completion of
//            the move it replaces, a wake over the completion of the entry it reverses, and the
//            request seen low outside a handshake (IDLE or MOVE) as what lets a new one be taken
//            (inside one the low is a wake cause).
module fv_sys_state
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD       = 2,
    parameter int unsigned NUM_DVFS     = 1,
    parameter int unsigned NUM_OPP      = 2,
    parameter int unsigned NUM_WAKE     = 1,
    parameter int unsigned NUM_WKUP_CMP = 1,
    parameter int unsigned NUM_SYS_ROW  = 2
) (
    // Clock and reset
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Register file
    input  arp_sys_cfg_t                               cfg_i,
    input  arp_sys_row_t [ NUM_SYS_ROW-1:0]            row_i,
    input  arp_sys_cmd_t                               cmd_i,
    output arp_sys_sts_t                               sts_o,
    output arp_sys_evt_t                               evt_o,
    // Sleep handshake
    input  logic                                       sleep_req_i,
    output logic                                       sleep_ack_o,
    // Wake sources
    input  logic         [    NUM_WAKE-1:0]            wake_sync_i,
    input  logic         [NUM_WKUP_CMP-1:0]            wkup_match_i,
    input  logic                                       irq_s_i,
    input  logic                                       irq_ns_i,
    // Policy units
    input  arp_pd_sts_t  [      NUM_PD-1:0]            pd_sts_i,
    input  logic         [      NUM_PD-1:0]            sys_drop_i,
    output arp_sys_tgt_t [      NUM_PD-1:0]            sys_tgt_o,
    // Thermal manager
    input  logic         [      NUM_PD-1:0]            emerg_off_i,
    input  logic                                       frozen_i,
    // DVFS requests (not checked here)
    output logic         [    NUM_DVFS-1:0]            dvfs_req_valid_o,
    output logic         [    NUM_DVFS-1:0][OPP_W-1:0] dvfs_req_opp_o
);

  `include "fv_prop.svh"

arp_sys_state #(
      .NUM_PD      (NUM_PD),
      .NUM_DVFS    (NUM_DVFS),
      .NUM_OPP     (NUM_OPP),
      .NUM_WAKE    (NUM_WAKE),
      .NUM_WKUP_CMP(NUM_WKUP_CMP),
      .NUM_SYS_ROW (NUM_SYS_ROW)
  ) u_dut (
      .aon_clk_i       (clk_i),
      .aon_rst_ni      (rst_ni),
      .cfg_i           (cfg_i),
      .row_i           (row_i),
      .cmd_i           (cmd_i),
      .sts_o           (sts_o),
      .evt_o           (evt_o),
      .sleep_req_i     (sleep_req_i),
      .sleep_ack_o     (sleep_ack_o),
      .wake_sync_i     (wake_sync_i),
      .wkup_match_i    (wkup_match_i),
      .irq_s_i         (irq_s_i),
      .irq_ns_i        (irq_ns_i),
      .pd_sts_i        (pd_sts_i),
      .sys_drop_i      (sys_drop_i),
      .sys_tgt_o       (sys_tgt_o),
      .emerg_off_i     (emerg_off_i),
      .frozen_i        (frozen_i),
      .dvfs_req_valid_o(dvfs_req_valid_o),
      .dvfs_req_opp_o  (dvfs_req_opp_o)
  );

  typedef enum logic [2:0] {
    M_IDLE,
    M_MOVE,
    M_ENTER,
    M_SLEEP,
    M_EXIT
  } m_st_e;

  typedef logic [SYS_ROW_W-1:0] row_t;

  // ----------------------------------------------------------------------------------------------
  // Environment: the register file keeps its row index fields below NUM_SYS_ROW
  // ----------------------------------------------------------------------------------------------
  logic rows_ok;

  always_comb begin : p_rows_ok
    rows_ok = 32'(cfg_i.sleep_row) < NUM_SYS_ROW;
    for (int unsigned r = 0; r < NUM_SYS_ROW; r++) begin
      if (32'(row_i[r].wake_row) >= NUM_SYS_ROW) rows_ok = 1'b0;
    end
  end

  `FV_ASSUME(m_rows, rows_ok, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Model registers
  // ----------------------------------------------------------------------------------------------
  m_st_e                          st_q;
  logic         [            1:0] sync_q;  // the request's two synchronizer flops ([1] resolved)
  logic                           served_q;  // the request high now was taken
  logic                           ack_q;
  row_t                           cur_row_q;
  row_t                           tgt_row_q;
  logic                           hold_q;  // the command's HOLD
  logic                           ret_q;  // the move is a return after a partial entry
  logic                           drop_q;  // a domain left this move short of its target
  logic         [     NUM_PD-1:0] act_q;
  arp_mode_e    [     NUM_PD-1:0] tgt_q;
  logic         [     NUM_PD-1:0] ld_q;
  logic         [SYS_CAUSE_W-1:0] cause_q;
  arp_sys_evt_t                   evt_q;

  // ----------------------------------------------------------------------------------------------
  // Per cycle: wake condition, domains of the move, completion
  // ----------------------------------------------------------------------------------------------
  logic                           req_s;  // synchronized request
  logic         [SYS_CAUSE_W-1:0] cause_now;
  logic                           wake_cond;
  logic                           take;  // a sleep request to take (in IDLE or MOVE)
  logic         [     NUM_PD-1:0] reached;
  logic         [     NUM_PD-1:0] leave;
  logic         [     NUM_PD-1:0] pending;
  logic         [     NUM_PD-1:0] drop_now;
  logic                           complete;
  logic                           had_drop;
  logic                           cmd_row_ok;

  always_comb begin : p_now
    req_s                     = sync_q[1];
    cause_now                 = '0;
    cause_now[SYS_CAUSE_WAKE] = |(wake_sync_i & cfg_i.wake_en[NUM_WAKE-1:0]);
    cause_now[SYS_CAUSE_TMR]  = |(wkup_match_i & cfg_i.tmr_en[NUM_WKUP_CMP-1:0]);
    cause_now[SYS_CAUSE_IRQ]  = (irq_s_i && cfg_i.irq_s_en) || (irq_ns_i && cfg_i.irq_ns_en);
    cause_now[SYS_CAUSE_REQ]  = !req_s;
    wake_cond                 = cause_now != '0;
    take                      = req_s && !served_q && cfg_i.sleep_en;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      reached[d] = act_q[d] && (pd_sts_i[d].cur_mode == tgt_q[d]) && !pd_sts_i[d].busy &&
          !pd_sts_i[d].fault && (pd_sts_i[d].tgt_mode == tgt_q[d]);
      // A drop standing in the cycle of the domain's load is an earlier move's
      leave[d] = act_q[d] && ((sys_drop_i[d] && !ld_q[d]) || pd_sts_i[d].fault ||
          emerg_off_i[d] || frozen_i);
      pending[d] = act_q[d] && !reached[d] && !leave[d];
      drop_now[d] = leave[d] && !reached[d];
    end
    complete   = ((st_q == M_MOVE) || (st_q == M_ENTER) || (st_q == M_EXIT)) && (pending == '0);
    had_drop   = drop_q || (drop_now != '0);
    cmd_row_ok = cmd_i.valid && !cmd_i.rel && (32'(cmd_i.row) < NUM_SYS_ROW);
  end

  // ----------------------------------------------------------------------------------------------
  // Transitions
  // ----------------------------------------------------------------------------------------------
  m_st_e                          st_n;
  logic                           ack_n;
  row_t                           cur_row_n;
  logic                           hold_n;
  logic                           ret_n;
  logic         [SYS_CAUSE_W-1:0] cause_n;
  logic                           load;
  row_t                           load_row;
  logic                           rel_all;
  arp_sys_evt_t                   evt_n;

  always_comb begin : p_next
    st_n      = st_q;
    ack_n     = ack_q;
    cur_row_n = cur_row_q;
    hold_n    = hold_q;
    ret_n     = ret_q;
    cause_n   = cause_q;
    load      = 1'b0;
    load_row  = tgt_row_q;
    rel_all   = 1'b0;
    evt_n     = '0;
    if (st_q == M_IDLE || st_q == M_MOVE) begin
      if (take) begin
        // Sleep entry to SLEEP_ROW; the participating domains stay held; the cause cleared
        load          = 1'b1;
        load_row      = cfg_i.sleep_row;
        st_n          = M_ENTER;
        hold_n        = 1'b1;
        ret_n         = 1'b0;
        cause_n       = '0;
        evt_n.cmd_err = cmd_i.valid;
      end else if (cmd_i.valid && cmd_i.rel) begin
        rel_all = 1'b1;
        hold_n  = 1'b0;
        st_n    = M_IDLE;
      end else if (cmd_row_ok) begin
        load     = 1'b1;
        load_row = cmd_i.row;
        st_n     = M_MOVE;
        hold_n   = cmd_i.hold;
        ret_n    = 1'b0;
      end else if (cmd_i.valid) begin
        evt_n.cmd_err = 1'b1;
      end else if (complete && had_drop && cfg_i.partial_back && !ret_q) begin
        // The return to the wake row of the target row, released when it completes
        load          = 1'b1;
        load_row      = row_i[tgt_row_q].wake_row;
        ret_n         = 1'b1;
        hold_n        = 1'b0;
        evt_n.partial = 1'b1;
      end else if (complete) begin
        st_n            = M_IDLE;
        cur_row_n       = tgt_row_q;
        rel_all         = !hold_q;
        evt_n.partial   = had_drop;
        evt_n.move_done = 1'b1;
      end
    end else if (st_q == M_ENTER) begin
      evt_n.cmd_err = cmd_i.valid;
      if (wake_cond) begin
        // The entry reversed: to the wake row of the row entered, the acknowledge rises
        load     = 1'b1;
        load_row = row_i[tgt_row_q].wake_row;
        ack_n    = 1'b1;
        cause_n  = cause_now;
        st_n     = M_EXIT;
      end else if (complete) begin
        ack_n         = 1'b1;
        evt_n.partial = had_drop;
        if (had_drop && cfg_i.partial_back) begin
          load                    = 1'b1;
          load_row                = row_i[tgt_row_q].wake_row;
          cause_n                 = '0;
          cause_n[SYS_CAUSE_PART] = 1'b1;
          st_n                    = M_EXIT;
        end else begin
          cur_row_n = tgt_row_q;
          st_n      = M_SLEEP;
        end
      end
    end else if (st_q == M_SLEEP) begin
      evt_n.cmd_err = cmd_i.valid;
      if (wake_cond) begin
        load     = 1'b1;
        load_row = row_i[cur_row_q].wake_row;
        cause_n  = cause_now;
        st_n     = M_EXIT;
      end
    end else begin
      // EXIT: a wake changes nothing; the acknowledge falls when the exit completes
      evt_n.cmd_err = cmd_i.valid;
      if (complete) begin
        ack_n           = 1'b0;
        rel_all         = 1'b1;
        hold_n          = 1'b0;
        cur_row_n       = tgt_row_q;
        evt_n.partial   = had_drop;
        evt_n.wake_done = 1'b1;
        st_n            = M_IDLE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q      <= M_IDLE;
      sync_q    <= '0;
      served_q  <= 1'b0;
      ack_q     <= 1'b0;
      cur_row_q <= '0;
      tgt_row_q <= '0;
      hold_q    <= 1'b0;
      ret_q     <= 1'b0;
      drop_q    <= 1'b0;
      act_q     <= '0;
      tgt_q     <= {NUM_PD{MODE_OFF}};
      ld_q      <= '0;
      cause_q   <= '0;
      evt_q     <= '0;
    end else begin
      st_q   <= st_n;
      sync_q <= {sync_q[0], sleep_req_i};
      if (take && (st_q == M_IDLE || st_q == M_MOVE)) served_q <= 1'b1;
      else if (!req_s && (st_q == M_IDLE || st_q == M_MOVE)) served_q <= 1'b0;
      ack_q     <= ack_n;
      cur_row_q <= cur_row_n;
      hold_q    <= hold_n;
      ret_q     <= ret_n;
      cause_q   <= cause_n;
      evt_q     <= evt_n;
      drop_q    <= load ? 1'b0 : had_drop;
      ld_q      <= '0;
      if (load) begin
        tgt_row_q <= load_row;
        for (int unsigned d = 0; d < NUM_PD; d++) begin
          act_q[d] <= row_i[load_row].mask[d];
          tgt_q[d] <= row_i[load_row].mode[d];
          ld_q[d]  <= row_i[load_row].mask[d];
        end
      end else if (rel_all) begin
        act_q <= '0;
      end else begin
        act_q <= act_q & ~leave;
      end
    end
  end

  `FV_RESET_FIRST(clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Properties: the sleep handshake
  // ----------------------------------------------------------------------------------------------
  logic ack_seen_q;  // the acknowledge of the previous cycle
  logic exit_done_q;  // the previous cycle completed an exit
  logic lvl_acked_q;  // the acknowledge rose during this high level of the synchronized request
  logic lvl_taken_q;  // an entry started during this high level of the synchronized request
  logic enter_now;  // an entry starts this cycle

  assign enter_now = (st_q == M_IDLE || st_q == M_MOVE) && (st_n == M_ENTER);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_seen_q  <= 1'b0;
      exit_done_q <= 1'b0;
      lvl_acked_q <= 1'b0;
      lvl_taken_q <= 1'b0;
    end else begin
      ack_seen_q  <= sleep_ack_o;
      exit_done_q <= (st_q == M_EXIT) && complete;
      if (!sts_o.req) lvl_acked_q <= 1'b0;
      else if (sleep_ack_o && !ack_seen_q) lvl_acked_q <= 1'b1;
      if (!sts_o.req) lvl_taken_q <= 1'b0;
      else if (enter_now) lvl_taken_q <= 1'b1;
    end
  end

  // The acknowledge is high exactly in SLEEP and EXIT
  `FV_ASSERT(p_ack_state, sleep_ack_o == ((st_q == M_SLEEP) || (st_q == M_EXIT)), clk_i, rst_ni)
  // It falls only in the cycle after an exit completed (every domain of the exit reached or left)
  `FV_ASSERT(p_ack_fall, sleep_ack_o || !ack_seen_q || exit_done_q, clk_i, rst_ni)
  // One taken request per high level: the acknowledge rises at most once while the synchronized
  // request stays high
  `FV_ASSERT(p_ack_once, !(sleep_ack_o && !ack_seen_q && lvl_acked_q && sts_o.req), clk_i, rst_ni)
  // and an entry starts at most once while it stays high, and only while it is high
  `FV_ASSERT(p_take_once, !enter_now || (sts_o.req && !lvl_taken_q), clk_i, rst_ni)
  // The synchronized request is the request two edges late
  `FV_ASSERT(p_req_sync, sts_o.req == sync_q[1], clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Properties: the moves behind it, against the model
  // ----------------------------------------------------------------------------------------------
  logic tgt_ok;

  always_comb begin : p_tgt_ok
    tgt_ok = 1'b1;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      if ((sys_tgt_o[d].valid != act_q[d]) || (sys_tgt_o[d].mode != tgt_q[d]) ||
          (sys_tgt_o[d].load != ld_q[d])) begin
        tgt_ok = 1'b0;
      end
    end
  end

  `FV_ASSERT(p_tgt, tgt_ok, clk_i, rst_ni)
  `FV_ASSERT(p_rows, (sts_o.cur_row == cur_row_q) && (sts_o.tgt_row == tgt_row_q), clk_i, rst_ni)
  `FV_ASSERT(p_entry, sts_o.entry == ((st_q == M_MOVE) || (st_q == M_ENTER)), clk_i, rst_ni)
  `FV_ASSERT(p_exit, sts_o.exit == ((st_q == M_EXIT) || ((st_q == M_MOVE) && ret_q)), clk_i, rst_ni)
  `FV_ASSERT(p_sleep_hold, (sts_o.sleep == ack_q) && (sts_o.hold == (act_q != '0)), clk_i, rst_ni)
  `FV_ASSERT(p_cause, sts_o.cause == cause_q, clk_i, rst_ni)
  `FV_ASSERT(p_evt, evt_o == evt_q, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Proof lemmas: the model's state against the unit's registers (they name the unit's registers
  // and its state encoding)
  // ----------------------------------------------------------------------------------------------
  logic st_ok;

  assign st_ok = (32'(u_dut.st_q) == 32'(st_q)) && (u_dut.served_q == served_q) &&
      (u_dut.hold_q == hold_q) && (u_dut.ret_q == ret_q) && (u_dut.drop_q == drop_q) &&
      (u_dut.u_req_sync.meta_q == sync_q[0]);

  `FV_ASSERT(l_st, st_ok, clk_i, rst_ni)
  // A handshake in progress has its request served; an entry or an acknowledge in this high
  // level means its request was taken, and an acknowledged level has no entry open
  logic lvl_ok;
  logic rows_in;

  assign lvl_ok = (!(lvl_acked_q || lvl_taken_q) || served_q) &&
      !((st_q == M_ENTER) && lvl_acked_q) && ((st_q == M_IDLE) || (st_q == M_MOVE) || served_q);
  assign rows_in = (32'(st_q) <= 32'(M_EXIT)) && (32'(cur_row_q) < NUM_SYS_ROW) &&
      (32'(tgt_row_q) < NUM_SYS_ROW);

  `FV_ASSERT(l_lvl, lvl_ok, clk_i, rst_ni)
  // The model's state is one of the five and its rows stay inside the table
  `FV_ASSERT(l_rows, rows_in, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Covers
  // ----------------------------------------------------------------------------------------------
  logic [1:0] sleeps_q;  // SLEEP reached since reset (saturating at 2)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sleeps_q <= '0;
    else if ((st_n == M_SLEEP) && (st_q == M_ENTER) && (sleeps_q != 2'd2))
      sleeps_q <= sleeps_q + 1'b1;
  end

  // A full sleep: entry, sleep, a wake by an input, the exit and the acknowledge's fall; an
  // entry reversed by a wake; a partial entry returning; the request withdrawn early (a wake);
  // a request still high after the acknowledge fell, not taken again; a second sleep
  logic c_wake_done_in;  // an exit by a wake input completed after a sleep
  logic c_rev;  // an entry reversed by a wake other than the request's fall

  assign c_wake_done_in = evt_o.wake_done && cause_q[SYS_CAUSE_WAKE] &&
      !cause_q[SYS_CAUSE_REQ] && (sleeps_q != '0);
  assign c_rev = (st_q == M_ENTER) && wake_cond && !cause_now[SYS_CAUSE_REQ] && (act_q != '0);

  `FV_COVER(c_sleep_wake_done, c_wake_done_in, clk_i, rst_ni)
  `FV_COVER(c_reversed, c_rev, clk_i, rst_ni)
  `FV_COVER(c_partial_back, (st_q == M_EXIT) && cause_q[SYS_CAUSE_PART], clk_i, rst_ni)
  `FV_COVER(c_withdrawn, (st_q == M_EXIT) && cause_q[SYS_CAUSE_REQ] && (sleeps_q != '0), clk_i,
            rst_ni)
  `FV_COVER(c_req_kept, !sleep_ack_o && ack_seen_q && sts_o.req && cfg_i.sleep_en, clk_i, rst_ni)
  `FV_COVER(c_two_sleeps, (st_q == M_SLEEP) && (sleeps_q == 2'd2), clk_i, rst_ni)

endmodule
