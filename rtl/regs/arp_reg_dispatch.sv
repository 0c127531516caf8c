// Command dispatcher of the register block (aon_clk).
// Function : pops one command per cycle into the execute register, decodes its block and index
//            into one-hot selects and executes it: register writes and reads in the execute
//            cycle; a PD_REQ waits for room in its domain's policy queue, at most qstall_limit_i
//            cycles after its first execute cycle, then is dropped (qovf_o[d]); a PD_DEP write
//            completes when the dependency matrix answers. A command the attribute check drops
//            (acc_null_i) selects no register and, if owed a response, takes a read's path with
//            no block selected (zero, PSLVERR from acc_err_i). A read or checked write waits in
//            the execute register until RD_HOLD cycles after the previous command's execute
//            cycle, so every status shows every earlier command; posted writes are never held.
// Latency  : aon_clk cycles. Pop to execute: 1. Read: executes at the earliest RD_HOLD cycles
//            after the previous command's execute cycle; response register valid 2 cycles after
//            its execute cycle (read mux stage, then response register). Checked write: response
//            register valid in the cycle after the matrix's done pulse.
// Handshake: command FIFO read side and response FIFO write side valid/ready; pol_push_o valid
//            only while its queue is ready (taken when offered); dep_wr_o valid/ready, held
//            until taken; dep_rsp_i.done and qovf_o one-cycle pulses. At most one command with a
//            response is in flight (popped only when no response is pending and the response
//            FIFO has room), so responses leave in command order; each carries its epoch.
module arp_reg_dispatch
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_PD  = 3,
    parameter int unsigned NUM_CLK = 8,
    parameter int unsigned NUM_RST = 4
) (
    // Always-on clock and reset
    input  logic                           aon_clk_i,
    input  logic                           aon_rst_ni,
    // Command FIFO, read side
    input  logic                           cmd_valid_i,
    output logic                           cmd_ready_o,
    input  arp_reg_cmd_t                   cmd_i,
    // Response FIFO, write side
    output logic                           rsp_valid_o,
    input  logic                           rsp_ready_i,
    output arp_reg_rsp_t                   rsp_o,
    // Policy request queues (valid/ready per domain)
    output arp_pol_push_t [    NUM_PD-1:0] pol_push_o,
    input  logic          [    NUM_PD-1:0] pol_push_ready_i,
    // Full-queue stall bound: the limit (QSTALL_LIMIT) and the one-cycle drop pulse of a domain
    input  logic          [  QSTALL_W-1:0] qstall_limit_i,
    output logic          [    NUM_PD-1:0] qovf_o,
    // Dependency matrix row write (valid/ready) and its result pulse
    output arp_dep_wr_t                    dep_wr_o,
    input  logic                           dep_wr_ready_i,
    input  arp_dep_rsp_t                   dep_rsp_i,
    // Attribute check of the command in the execute register (arp_reg_access)
    input  logic                           acc_null_i,        // execute with no register access
    input  logic                           acc_err_i,         // its response carries PSLVERR
    input  logic          [    DATA_W-1:0] acc_wmask_i,       // write data bits kept
    input  arp_rmask_e                     acc_rkind_i,       // fields the read returns
    output arp_rmask_e                     rd_kind_o,         // those of the read in flight
    input  logic          [    DATA_W-1:0] acc_rmask_i,       // and their bits
    // Execute stage to the register file and read mux
    output logic                           ex_valid_o,        // a command executes (not held)
    output arp_reg_cmd_t                   ex_cmd_o,          // the execute register
    output logic                           reg_we_o,          // register write executes
    output logic                           rd_o,              // read executes
    output logic          [APB_ADDR_W-1:0] ex_addr_o,         // byte address of the command
    output logic          [    DATA_W-1:0] ex_wdata_o,
    output logic          [           3:0] ex_strb_o,
    output logic                           glb_sel_o,         // global block addressed
    output logic          [    NUM_PD-1:0] pd_sel_o,          // domain addressed (one-hot or zero)
    output logic          [   NUM_CLK-1:0] clk_sel_o,         // clock addressed (one-hot or zero)
    output logic          [   NUM_RST-1:0] rst_sel_o,         // reset domain addressed
    output logic          [ NUM_RANGE-1:0] sub_sel_o,         // unit range addressed (RANGE_*)
    // Read mux result (valid in the cycle after rd_o)
    input  logic                           rd_valid_i,
    input  logic          [    DATA_W-1:0] rd_data_i
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_reg_dispatch: NUM_PD out of range");
  end
  if (NUM_CLK < 1 || NUM_CLK > MAX_CLK) begin : g_chk_num_clk
    $error("arp_reg_dispatch: NUM_CLK out of range");
  end
  if (NUM_RST < 1 || NUM_RST > MAX_RST) begin : g_chk_num_rst
    $error("arp_reg_dispatch: NUM_RST out of range");
  end

  // Read hold: the longest latency, in aon_clk cycles, from a command's execute cycle to the
  // cycle from which every status it changes shows it (as its effect, or as pending or busy); a
  // read executes in cycle t + RD_HOLD at the earliest behind a command executed in cycle t. The
  // unit-by-unit latencies are listed in the register block's microarchitecture ("Read hold").
  localparam int unsigned RD_HOLD = 5;
  localparam int unsigned HOLD_W = $clog2(RD_HOLD + 1);

  if (RD_HOLD < 3) begin : g_chk_rd_hold
    $error("arp_reg_dispatch: RD_HOLD below the units' two-register command path");
  end

  // What the command in the execute register does
  typedef enum logic [2:0] {
    K_REG    = 3'd0,  // register write (RW, W1C, PD_FAULT_CLR, SYS_RST): one cycle
    K_READ   = 3'd1,  // read: one cycle, response from the read mux
    K_PD_REQ = 3'd2,  // policy request: waits for the domain's queue
    K_DEP    = 3'd3,  // dependency row write: waits for the matrix's answer
    K_NULL   = 3'd4   // dropped by the attribute check: one cycle, a read's response if owed
  } ex_kind_e;

  // Execute stage
  logic                           ex_valid_q;
  logic                           ex_valid_d;
  arp_reg_cmd_t                   ex_cmd_q;
  arp_reg_cmd_t                   ex_cmd_d;  // the popped command as the execute register keeps it
  arp_reg_cmd_t                   ex_cmd;  // the execute register with need_rsp rebuilt
  ex_kind_e                       ex_kind;
  logic                           ex_fire;  // the execute stage completes this cycle
  logic                           pop;
  logic                           push_ready_sel;
  // Read hold: cycles since the last execute cycle, saturating at RD_HOLD
  logic         [     HOLD_W-1:0] gap_q;
  logic         [     HOLD_W-1:0] gap_d;
  logic                           rd_hold;  // a read or checked write waits for the hold
  // Dependency write progress
  logic                           dep_issued_q;  // row write taken by the matrix, waiting for done
  logic                           dep_issued_d;
  logic                           dep_hs;
  logic                           dep_done;
  // Response path
  logic                           rsp_busy_q;  // a popped command's response is not yet pushed
  logic                           rsp_busy_d;
  logic                           rsp_valid_q;
  logic                           rsp_valid_d;
  arp_reg_rsp_t                   rsp_q;
  arp_reg_rsp_t                   rsp_d;
  logic         [REG_EPOCH_W-1:0] rsp_epoch_q;  // epoch of the command in flight
  logic                           rsp_epoch_en;
  logic                           rsp_load;
  logic                           rsp_push;
  arp_rmask_e                     rd_kind_q;  // fields the read in flight returns
  logic                           rd_err_q;  // the read in flight answers PSLVERR

  // ----------------------------------------------------------------------------------------------
  // Decode of the execute register (address ranges as arp_reg_class)
  // ----------------------------------------------------------------------------------------------
  logic                           glb_blk;
  logic                           pd_blk;
  logic                           clk_blk;
  logic                           rst_blk;
  logic         [  NUM_RANGE-1:0] sub_blk;
  logic         [   PD_IDX_W-1:0] pd_idx;

  // A dropped command selects no block, so no register, strobe or push sees it
  always_comb begin : p_block_decode
    glb_blk = !acc_null_i && (ex_cmd_q.addr[APB_ADDR_W-1:7] == '0);
    pd_blk  = !acc_null_i && (ex_cmd_q.addr[APB_ADDR_W-1:11] == PD_BASE[APB_ADDR_W-1:11]);
    clk_blk = !acc_null_i && (ex_cmd_q.addr[APB_ADDR_W-1:9] == CLK_BASE[APB_ADDR_W-1:9]);
    rst_blk = !acc_null_i && (ex_cmd_q.addr[APB_ADDR_W-1:7] == RST_BASE[APB_ADDR_W-1:7]);
    for (int unsigned r = 0; r < NUM_RANGE; r++) begin
      sub_blk[r] = !acc_null_i && (ex_cmd_q.addr[APB_ADDR_W-1:SUB_ADDR_W] == arp_range_hi(r));
    end
    pd_idx = ex_cmd_q.addr[10:6];
  end

  always_comb begin : p_index_decode
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      pd_sel_o[d] = pd_blk && (ex_cmd_q.addr[10:6] == PD_IDX_W'(d));
    end
    for (int unsigned c = 0; c < NUM_CLK; c++) begin
      clk_sel_o[c] = clk_blk && (ex_cmd_q.addr[8:3] == CLK_IDX_W'(c));
    end
    for (int unsigned r = 0; r < NUM_RST; r++) begin
      rst_sel_o[r] = rst_blk && (ex_cmd_q.addr[6:2] == RST_IDX_W'(r));
    end
  end

  always_comb begin : p_kind_decode
    if (acc_null_i) begin
      ex_kind = K_NULL;
    end else if (!ex_cmd_q.write) begin
      ex_kind = K_READ;
    end else if (ex_cmd_q.rclass == RC_CHECKED) begin
      ex_kind = K_DEP;
    end else if ((ex_cmd_q.rclass == RC_CMD) && pd_blk && (ex_cmd_q.addr[5:2] == PD_REQ[5:2])) begin
      ex_kind = K_PD_REQ;
    end else begin
      ex_kind = K_REG;
    end
  end

  assign glb_sel_o = glb_blk;
  assign sub_sel_o = sub_blk;
  assign ex_addr_o = ex_cmd_q.addr;
  assign ex_wdata_o = ex_cmd_q.wdata & acc_wmask_i;
  assign ex_strb_o = ex_cmd_q.strb;
  // A command held by the read hold does not execute yet: the attribute check's violation is
  // recorded once, in the cycle the command executes
  assign ex_valid_o = ex_valid_q && !rd_hold;
  assign ex_cmd_o = ex_cmd;
  assign reg_we_o = ex_valid_q && (ex_kind == K_REG);
  // A dropped read or checked write reads nothing (no block is selected), so the read mux
  // returns zero with a read's latency
  assign rd_o = ex_valid_q && !rd_hold &&
      ((ex_kind == K_READ) || ((ex_kind == K_NULL) && ex_cmd.need_rsp));

  // ----------------------------------------------------------------------------------------------
  // Policy request and dependency write interfaces (held by the execute register until taken)
  // ----------------------------------------------------------------------------------------------
  // A PD_REQ is offered to its queue only in a cycle in which the queue is ready, so it is taken
  // whenever it is offered: a request dropped at the stall bound (below) was never offered, and
  // no offered request is ever withdrawn.
  always_comb begin : p_pol_push
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      pol_push_o[d].valid = ex_valid_q && (ex_kind == K_PD_REQ) && pd_sel_o[d] &&
          pol_push_ready_i[d];
      pol_push_o[d].mode = arp_mode_e'(ex_cmd_q.wdata[MODE_W-1:0]);
    end
    push_ready_sel = |(pd_sel_o & pol_push_ready_i);
  end

  // ----------------------------------------------------------------------------------------------
  // Full-queue stall bound: a PD_REQ whose queue is not ready waits; in the cycle its wait count
  // (cycles waited since its first execute cycle) equals the limit, it is dropped instead and the
  // stage completes. The count is cleared whenever the stage completes, so it starts at zero for
  // every command, and it stops at the drop, so it never passes the limit. The limit cannot change
  // during a wait: its write is a command behind the waiting request.
  // ----------------------------------------------------------------------------------------------
  logic [QSTALL_W-1:0] qstall_cnt_q;
  logic [QSTALL_W-1:0] qstall_cnt_d;
  logic                qstall_wait;  // a PD_REQ in the execute stage whose queue is not ready
  logic                qstall_drop;  // it is dropped in this cycle

  always_comb begin : p_qstall
    qstall_wait  = ex_valid_q && (ex_kind == K_PD_REQ) && !push_ready_sel;
    qstall_drop  = qstall_wait && (qstall_cnt_q == qstall_limit_i);
    qstall_cnt_d = qstall_cnt_q;
    if (ex_fire) begin
      qstall_cnt_d = '0;
    end else if (qstall_wait) begin
      qstall_cnt_d = qstall_cnt_q + 1'b1;
    end
    qovf_o = pd_sel_o & {NUM_PD{qstall_drop}};
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      qstall_cnt_q <= '0;
    end else begin
      qstall_cnt_q <= qstall_cnt_d;
    end
  end

  always_comb begin : p_dep_wr
    dep_wr_o         = '0;
    dep_wr_o.valid   = ex_valid_q && (ex_kind == K_DEP) && !dep_issued_q && !rd_hold;
    dep_wr_o.child   = pd_idx;
    dep_wr_o.parents = MAX_PD'(ex_cmd_q.wdata[NUM_PD-1:0]);
    dep_hs           = dep_wr_o.valid && dep_wr_ready_i;
    // The matrix may answer in the cycle it takes the write or later
    dep_done         = dep_rsp_i.done && (dep_issued_q || dep_hs);
  end

  always_comb begin : p_dep_next
    dep_issued_d = dep_issued_q;
    if (ex_fire) begin
      dep_issued_d = 1'b0;
    end else if (dep_hs) begin
      dep_issued_d = 1'b1;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Read hold. Every unit applies a command one or more cycles after its execute cycle (a
  // registered strobe, then the unit's own state register), so a read in the next cycle would
  // sample a status that does not yet show it. A command with a response (read, checked write,
  // and a dropped one, which keeps a read's timing) waits in the execute register until RD_HOLD
  // cycles have passed since the last execute cycle of any command. Nothing executes while it
  // waits, so the count only grows. Posted writes are never held: a read on APB is followed by
  // nothing until its response, so only the first access behind a stream of writes can wait.
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_rd_hold
    rd_hold = ex_valid_q && ex_cmd.need_rsp && (gap_q != HOLD_W'(RD_HOLD));
    gap_d   = gap_q;
    if (ex_fire) begin
      gap_d = HOLD_W'(1);
    end else if (gap_q != HOLD_W'(RD_HOLD)) begin
      gap_d = gap_q + 1'b1;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      gap_q <= HOLD_W'(RD_HOLD);
    end else begin
      gap_q <= gap_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Execute stage and pop
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_exec
    unique case (ex_kind)
      K_PD_REQ: ex_fire = ex_valid_q && (push_ready_sel || qstall_drop);
      K_DEP:    ex_fire = ex_valid_q && dep_done;
      default:  ex_fire = ex_valid_q && !rd_hold;
    endcase
    // A command that needs a response is popped only when the response path is free, so the
    // read mux pipeline never has to hold a result (response FIFO room stays until we push).
    // (The FIFO head is looked at only while valid: its storage is not reset.)
    cmd_ready_o = (!ex_valid_q || ex_fire) &&
                  (!cmd_valid_i || !cmd_i.need_rsp || (!rsp_busy_q && rsp_ready_i));
    pop = cmd_valid_i && cmd_ready_o;
    ex_valid_d = pop || (ex_valid_q && !ex_fire);
  end

  // ----------------------------------------------------------------------------------------------
  // Response register
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_rsp_next
    rsp_push    = rsp_valid_q && rsp_ready_i;
    rsp_load    = rd_valid_i || (ex_fire && (ex_kind == K_DEP));
    rsp_d.epoch = rsp_epoch_q;
    rsp_d.err   = rd_valid_i ? rd_err_q : dep_rsp_i.error;
    rsp_d.rdata = rd_valid_i ? (rd_data_i & acc_rmask_i) : '0;
    rsp_valid_d = rsp_load || (rsp_valid_q && !rsp_push);
    rsp_busy_d  = rsp_busy_q;
    if (pop && cmd_i.need_rsp) begin
      rsp_busy_d = 1'b1;
    end else if (rsp_push) begin
      rsp_busy_d = 1'b0;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  // ----------------------------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------------------------
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      ex_valid_q   <= 1'b0;
      dep_issued_q <= 1'b0;
      rsp_busy_q   <= 1'b0;
      rsp_valid_q  <= 1'b0;
    end else begin
      ex_valid_q   <= ex_valid_d;
      dep_issued_q <= dep_issued_d;
      rsp_busy_q   <= rsp_busy_d;
      rsp_valid_q  <= rsp_valid_d;
    end
  end

  // Execute register (datapath): loaded on pop. It keeps only what the execute stage uses: the
  // epoch is taken apart at the pop (below), address bits [1:0] are zero, and need_rsp is set
  // exactly for a read or a checked write (checked at the FIFO head), so it is rebuilt
  always_comb begin : p_ex_load
    ex_cmd_d           = cmd_i;
    ex_cmd_d.epoch     = '0;
    ex_cmd_d.need_rsp  = 1'b0;
    ex_cmd_d.addr[1:0] = 2'b00;
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      ex_cmd_q <= '0;
    end else if (pop) begin
      ex_cmd_q <= ex_cmd_d;
    end
  end

  always_comb begin : p_ex_cmd
    ex_cmd          = ex_cmd_q;
    ex_cmd.need_rsp = !ex_cmd_q.write || (ex_cmd_q.rclass == RC_CHECKED);
  end

  // Epoch of the command in flight (datapath): taken at its pop, because posted commands behind
  // it may replace the execute register before its response is loaded
  assign rsp_epoch_en = pop && cmd_i.need_rsp;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rsp_epoch_q <= '0;
    end else if (rsp_epoch_en) begin
      rsp_epoch_q <= cmd_i.epoch;
    end
  end

  // Response data register (datapath): loaded with a read result or a checked-write result
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rsp_q <= '0;
    end else if (rsp_load) begin
      rsp_q <= rsp_d;
    end
  end

  // Read fields and error of the read in flight (datapath): taken in its execute cycle; the
  // fields' mask is applied when the read mux's result loads the response register, from the
  // attributes then, which no command has changed since (the read was that cycle's command)
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rd_kind_q <= RMASK_ALL;
      rd_err_q  <= 1'b0;
    end else if (rd_o) begin
      rd_kind_q <= acc_rkind_i;
      rd_err_q  <= acc_err_i;
    end
  end

  assign rd_kind_o = rd_kind_q;

  // The epoch is taken at the pop, need_rsp rebuilt from the class, address bits [1:0] are zero
  logic unused_ex_bits;
  assign unused_ex_bits = ^{ex_cmd_q.epoch, ex_cmd_q.need_rsp, cmd_i.addr[1:0]};

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  logic ex_pd_cmd;  // the execute register holds a command addressed to one domain
  logic ex_class_writable;
  logic head_needs_rsp;
  assign ex_pd_cmd         = ex_valid_q && ((ex_kind == K_PD_REQ) || (ex_kind == K_DEP));
  assign ex_class_writable = (ex_cmd_q.rclass != RC_UNMAPPED) && (ex_cmd_q.rclass != RC_RO);
  assign head_needs_rsp    = !cmd_i.write || (cmd_i.rclass == RC_CHECKED);
  logic dep_wait;  // row write offered and not taken
  assign dep_wait = dep_wr_o.valid && !dep_wr_ready_i;

  // One-hot decode selects: at most one block, at most one index per block, and a command that
  // addresses a domain selects exactly one
  `ARP_ASSERT_EXPR(a_blk_onehot0, $onehot0({glb_blk, pd_blk, clk_blk, rst_blk, sub_blk}),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_pd_sel_onehot0, $onehot0(pd_sel_o), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_clk_sel_onehot0, $onehot0(clk_sel_o), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rst_sel_onehot0, $onehot0(rst_sel_o), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_pd_cmd_onehot, !ex_pd_cmd || $onehot(pd_sel_o), aon_clk_i, aon_rst_ni)
  // Commands arrive decoded by the APB slave: no write to an unmapped or read-only register, and
  // need_rsp exactly for reads and checked writes
  `ARP_ASSERT_EXPR(a_cmd_class_ok, !ex_valid_q || !ex_cmd_q.write || ex_class_writable, aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_cmd_need_rsp, !cmd_valid_i || (cmd_i.need_rsp == head_needs_rsp), aon_clk_i,
                   aon_rst_ni)
  // Valid/ready stability of the dispatcher's outputs
  // The antecedent is written inline: a net declared inside the generate block was seen by the
  // simulator with another instance's value
  // A waiting PD_REQ keeps its domain and mode until it is pushed or dropped (it is offered only
  // to a ready queue, by construction of pol_push_o, so it is taken when offered)
  `ARP_ASSERT(a_pol_wait_stable,
              (qstall_wait && !qstall_drop) |=> ex_valid_q && (ex_kind == K_PD_REQ) && $stable
              (pd_sel_o) && $stable(ex_cmd_q.wdata), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_pol_push_onehot0, $onehot0(pd_sel_o & {NUM_PD{ex_kind == K_PD_REQ}}),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_dep_wr_held, dep_wait |=> dep_wr_o.valid, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_dep_wr_stable, dep_wait |=> $stable(dep_wr_o), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_rsp_stable, (rsp_valid_o && !rsp_ready_i) |=> (rsp_valid_o && $stable(rsp_o)),
              aon_clk_i, aon_rst_ni)
  // FIFO pop only when valid (the FIFO ignores it otherwise, but the execute stage must not)
  `ARP_ASSERT_EXPR(a_pop_valid, !pop || cmd_valid_i, aon_clk_i, aon_rst_ni)
  // Response ordering: one response in flight at a time, loaded only for the command in flight,
  // never over a response not yet pushed, and a done pulse only for an issued row write
  `ARP_ASSERT_EXPR(a_rsp_one_source, !(rd_valid_i && ex_fire && (ex_kind == K_DEP)), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rsp_load_in_flight, !rsp_load || (rsp_busy_q && !rsp_valid_q), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rsp_valid_in_flight, !rsp_valid_q || rsp_busy_q, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_dep_done_expected, !dep_rsp_i.done || dep_issued_q || dep_hs, aon_clk_i,
                   aon_rst_ni)
  // Only a non-secure command is dropped, a dropped command completes in its first cycle, and
  // only a dropped command answers PSLVERR from the attribute check
  `ARP_ASSERT_EXPR(a_null_ns, !(ex_valid_q && acc_null_i) || ex_cmd_q.ns, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_null_fires, !(ex_valid_q && (ex_kind == K_NULL)) || ex_fire || rd_hold,
                   aon_clk_i, aon_rst_ni)
  // Read hold: a read or checked write never executes within RD_HOLD cycles of another
  // command's execute cycle (a history of the execute cycles, independent of the count), and the
  // hold ends by itself (it only delays a command with a response, which nothing overtakes)
`ifdef ARP_CHECKERS
  logic [RD_HOLD-2:0] chk_fire_hist_q;  // bit i: a command executed i + 1 cycles ago
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      chk_fire_hist_q <= '0;
    end else begin
      chk_fire_hist_q <= {chk_fire_hist_q[RD_HOLD-3:0], ex_fire};
    end
  end

  `ARP_ASSERT_EXPR(a_rd_hold_gap, !(rd_o || dep_wr_o.valid) || (chk_fire_hist_q == '0), aon_clk_i,
                   aon_rst_ni)
`endif
  `ARP_ASSERT_EXPR(a_rd_hold_rsp_only, !rd_hold || ex_cmd.need_rsp, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_gap_max, gap_q <= HOLD_W'(RD_HOLD), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_gap_min, gap_q != '0, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_err_only_null, !(ex_valid_q && acc_err_i) || acc_null_i, aon_clk_i, aon_rst_ni)
  // Full-queue stall bound: the wait count is zero for every command but a waiting PD_REQ and
  // never passes the limit; a drop names one domain, only for a PD_REQ that is not ready (so
  // never one that is pushed); no PD_REQ stays more than limit + 1 cycles in the stage
  `ARP_ASSERT_EXPR(a_qstall_cnt_zero,
                   !(ex_valid_q && (ex_kind != K_PD_REQ)) || (qstall_cnt_q == '0), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_qstall_cnt_idle, ex_valid_q || (qstall_cnt_q == '0), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_qstall_cnt_max, qstall_cnt_q <= qstall_limit_i, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_qovf_onehot0, $onehot0(qovf_o), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_qovf_not_pushed, !qstall_drop || (qstall_wait && $onehot(qovf_o)), aon_clk_i,
                   aon_rst_ni)
`ifdef ARP_CHECKERS
  logic [QSTALL_W:0] chk_pdreq_cyc_q;  // consecutive cycles the PD_REQ in the stage has been held
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      chk_pdreq_cyc_q <= '0;
    end else if (!(ex_valid_q && (ex_kind == K_PD_REQ)) || ex_fire) begin
      chk_pdreq_cyc_q <= '0;
    end else begin
      chk_pdreq_cyc_q <= chk_pdreq_cyc_q + 1'b1;
    end
  end
  logic chk_within_bound;  // the PD_REQ in the stage has waited at most the limit

  assign chk_within_bound = chk_pdreq_cyc_q <= (QSTALL_W + 1)'(qstall_limit_i);

  `ARP_ASSERT_EXPR(a_qstall_bound, !(ex_valid_q && (ex_kind == K_PD_REQ)) || chk_within_bound,
                   aon_clk_i, aon_rst_ni)
`endif
  `ARP_ASSERT_KNOWN(a_cmd_ready_known, cmd_ready_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_rsp_valid_known, rsp_valid_o, aon_clk_i, aon_rst_ni)

endmodule
