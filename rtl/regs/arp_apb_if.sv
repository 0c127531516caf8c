// APB4 slave of the register block, with the command and response FIFOs to aon_clk.
// Function : decodes the access class (arp_reg_class) and checks PSTRB and command values in the
//            setup phase; decode errors complete with PSLVERR; posted writes (RW, W1C, CMD) are
//            pushed into the command FIFO and complete at once; reads and checked writes push a
//            command with need_rsp and complete when their response returns. PPROT[1] (0 secure,
//            1 non-secure) is carried in every command; the attribute check is made in aon_clk,
//            so the world changes nothing here (class, decode errors, wait states).
// Latency  : apb_clk cycles from the setup cycle (from the access cycle, one more wait state, if
//            the setup fell in an APB reset flush). Decode error, or posted write with FIFO room:
//            PREADY in the first access cycle, command pushed at its end. Read or checked write:
//            pushed at the end of the first access cycle; PREADY in the cycle after the response
//            is seen at the FIFO head.
// Handshake: APB4 (one transfer at a time). Command FIFO read side (aon): cmd_valid_o /
//            cmd_ready_i / cmd_o, first-word fall-through. Response FIFO write side (aon):
//            rsp_valid_i / rsp_ready_o / rsp_i.
// Reset    : power-on only (apb_rst_ni, aon_rst_ni). presetn_i is synchronized into apb_clk and
//            acts as a synchronous flush of the transfer state, 2 to 3 apb_clk edges after it
//            falls; the FIFOs keep their contents, and a response owed at the flush is dropped
//            by its epoch. PREADY, PRDATA and PSLVERR are flops.
module arp_apb_if
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    // Configuration sizes of the address decode (Bring-up values by default)
    parameter arp_reg_cfg_t REG_CFG = '{
        num_pd: 3,
        num_clk: 8,
        num_rst: 4,
        num_pll: 2,
        num_dvfs: 1,
        num_opp: 4,
        num_sensor: 2,
        num_cluster: 1,
        num_rosc: 1,
        num_wkup: 2,
        num_sys_row: 4
    },
    parameter int unsigned CMD_DEPTH = 16,  // command FIFO entries (see the microarchitecture)
    parameter int unsigned RSP_DEPTH = 2  // response FIFO entries (one response outstanding)
) (
    // APB4 requester side (apb_clk_i)
    input  logic                          apb_clk_i,
    input  logic                          apb_rst_ni,   // power-on reset, apb_clk release
    input  logic                          presetn_i,    // APB reset (asynchronous, synchronized)
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic         [APB_ADDR_W-1:0] paddr_i,
    input  logic         [    DATA_W-1:0] pwdata_i,
    input  logic         [           3:0] pstrb_i,
    input  logic         [           2:0] pprot_i,
    output logic                          pready_o,
    output logic         [    DATA_W-1:0] prdata_o,
    output logic                          pslverr_o,
    // FIFO ends in the always-on clock (aon_clk_i; aon_rst_ni: power-on reset)
    input  logic                          aon_clk_i,
    input  logic                          aon_rst_ni,
    // Command FIFO, read side (aon_clk_i)
    output logic                          cmd_valid_o,
    input  logic                          cmd_ready_i,
    output arp_reg_cmd_t                  cmd_o,
    // Response FIFO, write side (aon_clk_i)
    input  logic                          rsp_valid_i,
    output logic                          rsp_ready_o,
    input  arp_reg_rsp_t                  rsp_i
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (REG_CFG.num_pd < 1 || REG_CFG.num_pd > MAX_PD) begin : g_chk_num_pd
    $error("arp_apb_if: num_pd out of range");
  end
  if (REG_CFG.num_clk < 1 || REG_CFG.num_clk > MAX_CLK) begin : g_chk_num_clk
    $error("arp_apb_if: num_clk out of range");
  end
  if (REG_CFG.num_rst < 1 || REG_CFG.num_rst > MAX_RST) begin : g_chk_num_rst
    $error("arp_apb_if: num_rst out of range");
  end
  if (REG_CFG.num_pll < 1 || REG_CFG.num_pll > MAX_PLL) begin : g_chk_num_pll
    $error("arp_apb_if: num_pll out of range");
  end
  if (REG_CFG.num_dvfs < 1 || REG_CFG.num_dvfs > MAX_DVFS) begin : g_chk_num_dvfs
    $error("arp_apb_if: num_dvfs out of range");
  end
  if (REG_CFG.num_opp < 2 || REG_CFG.num_opp > MAX_OPP) begin : g_chk_num_opp
    $error("arp_apb_if: num_opp out of range");
  end
  if (REG_CFG.num_sensor < 1 || REG_CFG.num_sensor > MAX_SENSOR) begin : g_chk_num_sensor
    $error("arp_apb_if: num_sensor out of range");
  end
  if (CMD_DEPTH < 8 || CMD_DEPTH > 64 || (CMD_DEPTH & (CMD_DEPTH - 1)) != 0) begin : g_chk_cmd_depth
    $error("arp_apb_if: CMD_DEPTH must be a power of two from 8 to 64");
  end
  if (RSP_DEPTH < 2 || RSP_DEPTH > 64 || (RSP_DEPTH & (RSP_DEPTH - 1)) != 0) begin : g_chk_rsp_depth
    $error("arp_apb_if: RSP_DEPTH must be a power of two from 2 to 64");
  end

  localparam int unsigned RSP_W = $bits(arp_reg_rsp_t);

  // Command FIFO entry: the command less what the aon side rebuilds from the rest (address bits
  // [1:0], always zero, and need_rsp, which a pushed command has exactly for a read or a checked
  // write), so every entry holds only the bits that carry information
  typedef struct packed {
    logic [REG_EPOCH_W-1:0] epoch;
    logic                   ns;
    logic                   write;
    arp_reg_class_e         rclass;
    logic [APB_ADDR_W-1:2]  waddr;   // word address
    logic [3:0]             strb;
    logic [DATA_W-1:0]      wdata;
  } cmd_entry_t;

  localparam int unsigned CMD_W = $bits(cmd_entry_t);

  function automatic arp_reg_cmd_t f_cmd_unpack(cmd_entry_t e);
    arp_reg_cmd_t c;
    c.epoch    = e.epoch;
    c.ns       = e.ns;
    c.write    = e.write;
    c.need_rsp = !e.write || (e.rclass == RC_CHECKED);
    c.rclass   = e.rclass;
    c.addr     = {e.waddr, 2'b00};
    c.strb     = e.strb;
    c.wdata    = e.wdata;
    return c;
  endfunction

  // Transfer state. IDLE: waiting for a setup phase. WAIT_ROOM: posted write whose setup found the
  // command FIFO full. PUSH: command offered to the FIFO (for a posted write, room is known and
  // PREADY is high in this cycle). RSP: command pushed, waiting for its response.
  typedef enum logic [1:0] {
    ST_IDLE      = 2'd0,
    ST_WAIT_ROOM = 2'd1,
    ST_PUSH      = 2'd2,
    ST_RSP       = 2'd3
  } apb_state_e;

  apb_state_e state_q;
  apb_state_e state_d;

  // APB reset (presetn_i) as a synchronous flush, and the epoch it advances
  logic presetn_sync;
  logic flush;
  logic flush_q;  // flush in the previous cycle (assertions)
  logic [REG_EPOCH_W-1:0] epoch_q;
  logic [REG_EPOCH_W-1:0] epoch_d;
  logic owe_q;  // a command with a response was pushed, not yet answered
  logic owe_d;
  logic push_rsp;  // a command with a response enters the FIFO now
  logic rsp_take;  // the response of the transfer in progress is taken
  logic bus_live;  // APB protocol checks enabled (assertions)

  arp_reg_cmd_t cmd_q;  // command of the transfer in progress
  arp_reg_cmd_t cmd_d;
  logic cmd_en;
  logic pready_q;
  logic pready_d;
  logic pslverr_q;
  logic pslverr_d;
  logic [DATA_W-1:0] prdata_q;
  logic [DATA_W-1:0] prdata_d;

  // APB-side FIFO ends
  logic cmd_wvalid;
  logic cmd_wready;
  cmd_entry_t cmd_entry;  // the command register as the FIFO stores it
  logic rsp_rvalid;
  logic rsp_rready;
  arp_reg_rsp_t rsp_head;

  // ----------------------------------------------------------------------------------------------
  // Setup-phase decode (address, direction, strobes and data are stable from the setup phase)
  // ----------------------------------------------------------------------------------------------
  logic setup;
  arp_reg_class_e acc_class;
  logic strb_full;
  logic is_pd_req;
  logic is_sys_rst;
  logic is_dvfs_req;
  logic is_th_trig;
  logic bad_value;
  logic dec_err;
  logic dec_posted;
  logic dec_need_rsp;

  // A transfer starts in its setup phase; or in its access phase when its setup phase fell in the
  // last cycles of an APB reset flush (the requester may start right after presetn_i rises, while
  // the synchronized flush still lasts 2 to 3 edges): it then completes with one more wait state.
  // In IDLE, PSEL with PENABLE and PREADY low is such an access phase: the access phase of a
  // transfer this slave completed has PREADY high.
  assign setup = (state_q == ST_IDLE) && psel_i && !pready_q && !flush;

  always_comb begin : p_decode
    acc_class = arp_reg_class(paddr_i, REG_CFG);
    strb_full = (pstrb_i == 4'hF);
    is_pd_req  = (paddr_i[APB_ADDR_W-1:11] == PD_BASE[APB_ADDR_W-1:11]) &&
                 (paddr_i[5:2] == PD_REQ[5:2]);
    is_sys_rst = (paddr_i[APB_ADDR_W-1:2] == REG_SYS_RST[APB_ADDR_W-1:2]);
    // DVFS_REQ of any DVFS domain and TH_TRIG (the class decides whether they are mapped)
    is_dvfs_req = (paddr_i[APB_ADDR_W-1:SUB_ADDR_W] == DVFS_BASE[APB_ADDR_W-1:SUB_ADDR_W]) &&
                  (paddr_i[7:2] == DVFS_REQ[7:2]);
    is_th_trig = (paddr_i[APB_ADDR_W-1:SUB_ADDR_W] == THERMAL_BASE[APB_ADDR_W-1:SUB_ADDR_W]) &&
                 (paddr_i[SUB_ADDR_W-1:2] == TH_TRIG[SUB_ADDR_W-1:2]);
    // PD_REQ: modes 4 to 7 are unsupported. SYS_RST and TH_TRIG: only the key is accepted.
    // DVFS_REQ: an operating point index of NUM_OPP or above does not exist.
    bad_value = (is_pd_req && pwdata_i[2]) || (is_sys_rst && (pwdata_i != SYS_RST_KEY)) ||
                (is_dvfs_req && (32'(pwdata_i[OPP_W-1:0]) >= REG_CFG.num_opp)) ||
                (is_th_trig && (pwdata_i != TH_TRIG_KEY));
    dec_err = 1'b0;
    unique case (acc_class)
      RC_UNMAPPED: dec_err = 1'b1;
      RC_RO:       dec_err = pwrite_i;
      RC_CMD:      dec_err = pwrite_i && (!strb_full || bad_value);
      RC_CHECKED:  dec_err = pwrite_i && !strb_full;
      default:     dec_err = 1'b0;
    endcase
    dec_posted   = pwrite_i && !dec_err && (acc_class != RC_CHECKED);
    dec_need_rsp = !dec_err && !dec_posted;
  end

  always_comb begin : p_cmd_next
    cmd_d.epoch    = epoch_q;
    cmd_d.ns       = pprot_i[1];
    cmd_d.write    = pwrite_i;
    cmd_d.need_rsp = dec_need_rsp;
    cmd_d.rclass   = acc_class;
    cmd_d.addr     = {paddr_i[APB_ADDR_W-1:2], 2'b00};
    cmd_d.strb     = pwrite_i ? pstrb_i : 4'h0;
    cmd_d.wdata    = pwrite_i ? pwdata_i : '0;
    cmd_en         = setup && !dec_err;
  end

  // ----------------------------------------------------------------------------------------------
  // Transfer control
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_state_next
    state_d   = state_q;
    pready_d  = 1'b0;
    pslverr_d = 1'b0;
    prdata_d  = '0;
    unique case (state_q)
      ST_IDLE: begin
        if (setup) begin
          if (dec_err) begin
            // Decode error: PSLVERR in the first access cycle, nothing pushed
            pready_d  = 1'b1;
            pslverr_d = 1'b1;
          end else if (dec_posted) begin
            // FIFO room seen now stays until this transfer pushes: only this port writes it
            if (cmd_wready) begin
              pready_d = 1'b1;
              state_d  = ST_PUSH;
            end else begin
              state_d = ST_WAIT_ROOM;
            end
          end else begin
            state_d = ST_PUSH;
          end
        end
      end
      ST_WAIT_ROOM: begin
        if (cmd_wready) begin
          pready_d = 1'b1;
          state_d  = ST_PUSH;
        end
      end
      ST_PUSH: begin
        if (cmd_wready) state_d = cmd_q.need_rsp ? ST_RSP : ST_IDLE;
      end
      ST_RSP: begin
        if (rsp_take) begin
          pready_d  = 1'b1;
          pslverr_d = rsp_head.err;
          prdata_d  = cmd_q.write ? '0 : rsp_head.rdata;
          state_d   = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase
    // APB reset: back to IDLE with no completion. A command being pushed in this cycle still
    // enters the FIFO (a posted write's PREADY is already given); a transfer waiting for room
    // or for its response is abandoned, and its response, if any, is dropped by its epoch.
    if (flush) begin
      state_d   = ST_IDLE;
      pready_d  = 1'b0;
      pslverr_d = 1'b0;
      prdata_d  = '0;
    end
  end

  assign cmd_wvalid = (state_q == ST_PUSH);

  // The response FIFO is always read. A response is the transfer's own only in ST_RSP and with
  // the current epoch: one command with a response is outstanding per epoch, and every command
  // of an older epoch was pushed before the current transfer's, so its response comes first and
  // is dropped here.
  assign rsp_rready = 1'b1;
  assign rsp_take   = (state_q == ST_RSP) && rsp_rvalid && (rsp_head.epoch == epoch_q) && !flush;
  assign push_rsp   = cmd_wvalid && cmd_wready && cmd_q.need_rsp;

  // Epoch: advanced once by a flush that finds a response owed (pushed, or pushed in this cycle,
  // and not taken), so that response can never match a later transfer.
  always_comb begin : p_epoch_next
    owe_d   = owe_q;
    epoch_d = epoch_q;
    if (push_rsp) begin
      owe_d = 1'b1;
    end else if (rsp_take) begin
      owe_d = 1'b0;
    end
    if (flush && (owe_q || push_rsp)) begin
      owe_d   = 1'b0;
      epoch_d = epoch_q + REG_EPOCH_W'(1);
    end
  end

  // presetn_i through the two-flop synchronizer; low (flush) while the power-on reset is active
  arp_sync2 #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_presetn_sync (
      .clk_i (apb_clk_i),
      .rst_ni(apb_rst_ni),
      .d_i   (presetn_i),
      .q_o   (presetn_sync)
  );

  assign flush = !presetn_sync;

  always_ff @(posedge apb_clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      epoch_q <= '0;
      owe_q   <= 1'b0;
      flush_q <= 1'b1;
    end else begin
      epoch_q <= epoch_d;
      owe_q   <= owe_d;
      flush_q <= flush;
    end
  end

  always_ff @(posedge apb_clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      state_q   <= ST_IDLE;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      pready_q  <= pready_d;
      pslverr_q <= pslverr_d;
    end
  end

  // Command register (datapath): loaded in the setup phase of a transfer that is not an error
  always_ff @(posedge apb_clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      cmd_q <= '0;
    end else if (cmd_en) begin
      cmd_q <= cmd_d;
    end
  end

  // Read data register (datapath): loaded when a transfer completes, zero unless a read
  always_ff @(posedge apb_clk_i or negedge apb_rst_ni) begin
    if (!apb_rst_ni) begin
      prdata_q <= '0;
    end else if (pready_d) begin
      prdata_q <= prdata_d;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // PPROT[0] (privileged) and PPROT[2] (instruction) are not used
  logic unused_pprot;
  assign unused_pprot = ^{pprot_i[2], pprot_i[0]};

  // ----------------------------------------------------------------------------------------------
  // Clock-domain crossings
  // ----------------------------------------------------------------------------------------------
  logic [CMD_W-1:0] cmd_fifo_rdata;
  logic [RSP_W-1:0] rsp_fifo_rdata;

  always_comb begin : p_cmd_entry
    cmd_entry.epoch  = cmd_q.epoch;
    cmd_entry.ns     = cmd_q.ns;
    cmd_entry.write  = cmd_q.write;
    cmd_entry.rclass = cmd_q.rclass;
    cmd_entry.waddr  = cmd_q.addr[APB_ADDR_W-1:2];
    cmd_entry.strb   = cmd_q.strb;
    cmd_entry.wdata  = cmd_q.wdata;
  end

  // Address bits [1:0] of the command register are zero (rebuilt on the aon side)
  logic unused_cmd_bits;
  assign unused_cmd_bits = ^{cmd_q.addr[1:0]};

  arp_async_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .wclk_i  (apb_clk_i),
      .wrst_ni (apb_rst_ni),
      .wvalid_i(cmd_wvalid),
      .wready_o(cmd_wready),
      .wdata_i (cmd_entry),
      .rclk_i  (aon_clk_i),
      .rrst_ni (aon_rst_ni),
      .rvalid_o(cmd_valid_o),
      .rready_i(cmd_ready_i),
      .rdata_o (cmd_fifo_rdata)
  );

  assign cmd_o = f_cmd_unpack(cmd_entry_t'(cmd_fifo_rdata));

  arp_async_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .wclk_i  (aon_clk_i),
      .wrst_ni (aon_rst_ni),
      .wvalid_i(rsp_valid_i),
      .wready_o(rsp_ready_o),
      .wdata_i (rsp_i),
      .rclk_i  (apb_clk_i),
      .rrst_ni (apb_rst_ni),
      .rvalid_o(rsp_rvalid),
      .rready_i(rsp_rready),
      .rdata_o (rsp_fifo_rdata)
  );

  assign rsp_head = arp_reg_rsp_t'(rsp_fifo_rdata);

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // Bus checks are off from the fall of presetn_i (the requester is in reset and may drop a
  // transfer) until the cycle after the flush ends; the slave's own rules hold throughout.
  assign bus_live = apb_rst_ni && presetn_i && !flush && !flush_q;

  // A posted write commits PREADY before it pushes: the FIFO must take it in that cycle
  `ARP_ASSERT_EXPR(a_posted_push_has_room, !(cmd_wvalid && !cmd_q.need_rsp) || cmd_wready,
                   apb_clk_i, apb_rst_ni)
  // Command FIFO written only from the command register of a decoded, error-free transfer, whose
  // need_rsp and address bits [1:0] the aon side rebuilds
  `ARP_ASSERT_EXPR(a_push_mapped, !cmd_wvalid || (cmd_q.rclass != RC_UNMAPPED), apb_clk_i,
                   apb_rst_ni)
  `ARP_ASSERT_EXPR(a_push_rebuilt, !cmd_wvalid || (f_cmd_unpack(cmd_entry) == cmd_q), apb_clk_i,
                   apb_rst_ni)
  // Completion only in an access phase, and PSLVERR only with PREADY
  `ARP_ASSERT_EXPR(a_pready_in_access, !pready_q || (psel_i && penable_i), apb_clk_i, bus_live)
  `ARP_ASSERT_EXPR(a_pslverr_with_pready, !pslverr_q || pready_q, apb_clk_i, apb_rst_ni)
  // APB4 requester rules checked at this port: an access phase follows its setup phase, and the
  // transfer's signals hold while PREADY is low
  `ARP_ASSERT(a_apb_access_follows_setup, (psel_i && !penable_i) |=> (psel_i && penable_i),
              apb_clk_i, bus_live)
  `ARP_ASSERT(a_apb_stable_in_wait,
              (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i && $stable(paddr_i)
              && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i) && $stable(pprot_i)),
              apb_clk_i, bus_live)
  // One transfer at a time: no setup phase is seen while a transfer is in progress
  `ARP_ASSERT_EXPR(a_one_transfer, !(psel_i && !penable_i) || (state_q == ST_IDLE), apb_clk_i,
                   bus_live)
  // At most one command with a response is owed per epoch: none is pushed while one is owed
  `ARP_ASSERT_EXPR(a_one_owed, !(push_rsp && owe_q), apb_clk_i, apb_rst_ni)
  // A flush never completes a transfer
  `ARP_ASSERT_EXPR(a_flush_no_ready, !(flush_q && pready_q), apb_clk_i, apb_rst_ni)
  `ARP_ASSERT_KNOWN(a_pready_known, pready_o, apb_clk_i, apb_rst_ni)
  `ARP_ASSERT_KNOWN(a_pslverr_known, pslverr_o, apb_clk_i, apb_rst_ni)
  `ARP_ASSERT_KNOWN(a_cmd_push_known, cmd_wvalid, apb_clk_i, apb_rst_ni)

endmodule
