// Register and interrupt block, always-on side (aon_clk).
// Function : the command dispatcher (arp_reg_dispatch), the register files (global with the
//            interrupt block: arp_regs_glb; one per power domain: arp_regs_pd; per clock and per
//            reset domain: arp_regs_clkrst), the pipelined read mux (arp_reg_rdmux) and the
//            access ports of the unit ranges (an array indexed by RANGE_*: PLL, DVFS, thermal
//            and the ranges of the next release; REG_RANGES_MAPPED names those served), and the
//            security split: the attribute check of each command (arp_reg_access) and the
//            security range's register file (arp_regs_sec, range RANGE_SEC, served here).
// Latency  : aon_clk cycles. A command enters the execute stage in the cycle after its pop. A
//            register write loads the register at the end of the execute cycle; a unit range
//            write drives its wr strobe in the execute cycle. A read's response is in the
//            response register two cycles after the execute cycle (read-mux stage or the unit's
//            registered read data, then response register) and enters the response FIFO at the
//            end of that cycle.
// Handshake: command FIFO read side and response FIFO write side valid/ready; pol_push_o and
//            dep_wr_o valid/ready; dep_rsp_i.done, pd_evt_i, inrush_cfg_err_i, devch_to_evt_i
//            and the unit ranges' evt are one-cycle pulses in; fault_clr_o, sys_rst_req_o,
//            dly_tick_o and the unit ranges' wr and rd are one-cycle strobes out. Event bits
//            are set by hardware with priority over a same-cycle clear.
module arp_regs
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_PD = 3,
    parameter int unsigned NUM_SLOT = 2,
    parameter int unsigned NUM_CLK = 8,
    parameter int unsigned NUM_PLL = 2,
    parameter int unsigned NUM_DVFS = 1,
    parameter int unsigned NUM_SENSOR = 2,
    parameter int unsigned NUM_RST = 4,
    parameter int unsigned NUM_BRIDGE = 2,
    parameter int unsigned NUM_WAKE = 4,
    parameter int unsigned QDEPTH = 2,
    parameter int unsigned NUM_WKUP_CMP = 2,  // wake-up timer comparators
    parameter int unsigned NUM_CLUSTER = 1,
    parameter logic [MAX_PD-1:0][MAX_SLOT-1:0][1:0] SLOT_TYPE_RST = '0,  // arp_slot_e reset value
    parameter logic [MAX_CLK-1:0][PD_IDX_W-1:0] CLK_PD = '0,  // power domain of a clock
    parameter logic [MAX_RST-1:0][PD_IDX_W-1:0] RST_PD = '0  // power domain of a reset domain
) (
    // Always-on clock and reset
    input  logic                                                         aon_clk_i,
    input  logic                                                         aon_rst_ni,
    // Command FIFO, read side
    input  logic                                                         cmd_valid_i,
    output logic                                                         cmd_ready_o,
    input  arp_reg_cmd_t                                                 cmd_i,
    // Response FIFO, write side
    output logic                                                         rsp_valid_o,
    input  logic                                                         rsp_ready_i,
    output arp_reg_rsp_t                                                 rsp_o,
    // Policy units: request queue pushes, configuration, fault clear, status and events
    output arp_pol_push_t  [   NUM_PD-1:0]                               pol_push_o,
    input  logic           [   NUM_PD-1:0]                               pol_push_ready_i,
    output arp_pd_cfg_t    [   NUM_PD-1:0]                               pd_cfg_o,
    output logic           [   NUM_PD-1:0][           NUM_SLOT-1:0][1:0] slot_type_o,
    output logic           [   NUM_PD-1:0]                               fault_clr_o,
    input  arp_pd_sts_t    [   NUM_PD-1:0]                               pd_sts_i,
    input  arp_pd_evt_t    [   NUM_PD-1:0]                               pd_evt_i,
    // Device channels: handshake timeout and timeout pulses (slots, then bridge slots)
    output logic           [TIMEOUT_W-1:0]                               devch_timeout_o,
    input  logic           [   NUM_PD-1:0][NUM_SLOT+NUM_BRIDGE-1:0]      devch_to_evt_i,
    // Wake inputs (asynchronous) and per-domain wake levels
    input  logic           [ NUM_WAKE-1:0]                               wake_i,
    output logic           [   NUM_PD-1:0]                               pd_wake_o,
    // Dependency matrix
    output arp_dep_wr_t                                                  dep_wr_o,
    input  logic                                                         dep_wr_ready_i,
    input  arp_dep_rsp_t                                                 dep_rsp_i,
    input  logic           [   NUM_PD-1:0][             NUM_PD-1:0]      dep_row_i,
    input  logic                                                         dep_busy_i,
    // Inrush arbiter
    output logic           [ BUDGET_W-1:0]                               inrush_budget_o,
    output logic           [    AGE_W-1:0]                               inrush_age_o,
    input  logic           [ BUDGET_W-1:0]                               inrush_in_use_i,
    input  logic                                                         inrush_cfg_err_i,
    // Sequencers: acknowledge timeout and delay tick
    output logic           [TIMEOUT_W-1:0]                               ack_timeout_o,
    output logic                                                         dly_tick_o,
    // Clock controller
    output arp_clk_cfg_t   [  NUM_CLK-1:0]                               clk_cfg_o,
    input  arp_clk_sts_t   [  NUM_CLK-1:0]                               clk_sts_i,
    // Reset controller
    output arp_rst_cfg_t   [  NUM_RST-1:0]                               rst_cfg_o,
    input  logic           [  NUM_RST-1:0]                               rst_released_i,
    input  arp_rst_cause_t                                               rst_reason_i,
    output logic                                                         sys_rst_req_o,
    // Unit register files, one per unit range (index RANGE_*, range r at UNIT_BASE + r *
    // UNIT_STRIDE). The element of a range whose REG_RANGES_MAPPED bit is clear is driven zero
    // and its response is not used.
    output arp_sub_req_t   [NUM_RANGE-1:0]                               sub_req_o,
    input  arp_sub_rsp_t   [NUM_RANGE-1:0]                               sub_rsp_i,
    // Security split: the attributes to the units (in effect and at the end of this cycle), and
    // the attribute of each instance of a unit range whose instances take their resource from
    // one of its registers (zero otherwise), in effect and at the end of this cycle
    output arp_sec_attr_t                                                sec_attr_o,
    output arp_sec_attr_t                                                sec_attr_next_o,
    input  logic           [NUM_RANGE-1:0][             INST_W-1:0]      range_ns_i,
    input  logic           [NUM_RANGE-1:0][             INST_W-1:0]      range_ns_next_i,
    // Interrupt lines (level): secure and non-secure bank
    output logic                                                         irq_s_o,
    output logic                                                         irq_ns_o,

    // Attribute of each wake-up timer comparator (SEC_WKUP_NS), for the timer's register file,
    // and its value at the end of this cycle (the timer range's next instance attributes)
    output logic [NUM_WKUP_CMP-1:0] wkup_ns_o,
    output logic [NUM_WKUP_CMP-1:0] wkup_ns_next_o,
    // Synchronized wake inputs (the levels the wake masks use), for the system controller
    output logic [    NUM_WAKE-1:0] wake_sync_o
);

  `include "arp_assert.svh"

  // ----------------------------------------------------------------------------------------------
  // Elaboration checks
  // ----------------------------------------------------------------------------------------------
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_regs: NUM_PD out of range");
  end
  if (NUM_SLOT < 1 || NUM_SLOT > MAX_SLOT) begin : g_chk_num_slot
    $error("arp_regs: NUM_SLOT out of range");
  end
  if (NUM_CLK < 1 || NUM_CLK > MAX_CLK) begin : g_chk_num_clk
    $error("arp_regs: NUM_CLK out of range");
  end
  if (NUM_PLL < 1 || NUM_PLL > MAX_PLL) begin : g_chk_num_pll
    $error("arp_regs: NUM_PLL out of range");
  end
  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_num_dvfs
    $error("arp_regs: NUM_DVFS out of range");
  end
  if (NUM_SENSOR < 1 || NUM_SENSOR > MAX_SENSOR) begin : g_chk_num_sensor
    $error("arp_regs: NUM_SENSOR out of range");
  end
  if (NUM_RST < 1 || NUM_RST > MAX_RST) begin : g_chk_num_rst
    $error("arp_regs: NUM_RST out of range");
  end
  if (NUM_BRIDGE < 1 || NUM_BRIDGE > MAX_BRIDGE) begin : g_chk_num_bridge
    $error("arp_regs: NUM_BRIDGE out of range");
  end
  if (NUM_WAKE < 1 || NUM_WAKE > MAX_WAKE) begin : g_chk_num_wake
    $error("arp_regs: NUM_WAKE out of range");
  end
  if (NUM_WKUP_CMP < 1 || NUM_WKUP_CMP > MAX_WKUP_CMP) begin : g_chk_num_wkup
    $error("arp_regs: NUM_WKUP_CMP out of range");
  end
  if (QDEPTH < 1 || QDEPTH > MAX_QDEPTH) begin : g_chk_qdepth
    $error("arp_regs: QDEPTH out of range");
  end

  // Words inside each block (byte offset / 4)
  localparam int unsigned GLB_WORDS = 32;
  localparam int unsigned PD_WORDS = 16;
  localparam int unsigned CLK_WORDS = 2;

  // ----------------------------------------------------------------------------------------------
  // Dispatcher and execute stage
  // ----------------------------------------------------------------------------------------------
  logic                                       reg_we;
  logic                                       rd;
  logic          [APB_ADDR_W-1:0]             ex_addr;
  logic          [    DATA_W-1:0]             ex_wdata;
  logic          [           3:0]             ex_strb;
  logic                                       glb_sel;
  logic          [    NUM_PD-1:0]             pd_sel;
  logic          [   NUM_CLK-1:0]             clk_sel;
  logic          [   NUM_RST-1:0]             rst_sel;
  logic          [ NUM_RANGE-1:0]             sub_sel;
  logic                                       rd_valid;
  logic          [    DATA_W-1:0]             rd_data;
  logic                                       ex_valid;
  arp_reg_cmd_t                               ex_cmd;
  // Attribute check of the command in the execute stage
  logic                                       acc_null;
  logic                                       acc_viol;
  logic                                       acc_err;
  logic          [    DATA_W-1:0]             acc_wmask;
  logic          [    DATA_W-1:0]             acc_rmask;
  arp_rmask_e                                 acc_rkind;  // fields the command's read returns
  arp_rmask_e                                 rd_kind;  // those of the read in flight
  arp_sec_attr_t                              sec_attr;
  arp_sec_attr_t                              sec_attr_next;
  logic                                       sec_err_en;

  // Read words of the files, each selected inside its file (zero while not addressed)
  logic          [    DATA_W-1:0]             glb_word;
  logic          [    NUM_PD-1:0][DATA_W-1:0] pd_word;
  logic          [    DATA_W-1:0]             clkrst_word;
  logic          [    DATA_W-1:0]             sec_word;  // security range's file, while read
  logic                                       sec_viol_evt;
  logic          [ NUM_RANGE-1:0][DATA_W-1:0] sub_rdata;

  // Unit range access and events, indexed by range (RANGE_*)
  arp_sub_req_t  [ NUM_RANGE-1:0]             sub_req;
  arp_sub_rsp_t  [ NUM_RANGE-1:0]             sub_rsp;

  // Full-queue stall bound: the limit to the dispatcher, its drop pulses to the global file
  logic          [  QSTALL_W-1:0]             qstall_limit;
  logic          [    NUM_PD-1:0]             qovf;

  arp_reg_dispatch #(
      .NUM_PD (NUM_PD),
      .NUM_CLK(NUM_CLK),
      .NUM_RST(NUM_RST)
  ) u_dispatch (
      .aon_clk_i       (aon_clk_i),
      .aon_rst_ni      (aon_rst_ni),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_ready_o     (cmd_ready_o),
      .cmd_i           (cmd_i),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_ready_i     (rsp_ready_i),
      .rsp_o           (rsp_o),
      .pol_push_o      (pol_push_o),
      .pol_push_ready_i(pol_push_ready_i),
      .qstall_limit_i  (qstall_limit),
      .qovf_o          (qovf),
      .dep_wr_o        (dep_wr_o),
      .dep_wr_ready_i  (dep_wr_ready_i),
      .dep_rsp_i       (dep_rsp_i),
      .acc_null_i      (acc_null),
      .acc_err_i       (acc_err),
      .acc_wmask_i     (acc_wmask),
      .acc_rkind_i     (acc_rkind),
      .rd_kind_o       (rd_kind),
      .acc_rmask_i     (acc_rmask),
      .ex_valid_o      (ex_valid),
      .ex_cmd_o        (ex_cmd),
      .reg_we_o        (reg_we),
      .rd_o            (rd),
      .ex_addr_o       (ex_addr),
      .ex_wdata_o      (ex_wdata),
      .ex_strb_o       (ex_strb),
      .glb_sel_o       (glb_sel),
      .pd_sel_o        (pd_sel),
      .clk_sel_o       (clk_sel),
      .rst_sel_o       (rst_sel),
      .sub_sel_o       (sub_sel),
      .rd_valid_i      (rd_valid),
      .rd_data_i       (rd_data)
  );

  arp_reg_rdmux #(
      .NUM_PD(NUM_PD)
  ) u_rdmux (
      .aon_clk_i    (aon_clk_i),
      .aon_rst_ni   (aon_rst_ni),
      .rd_i         (rd),
      .sub_sel_i    (sub_sel),
      .glb_word_i   (glb_word),
      .pd_word_i    (pd_word),
      .clkrst_word_i(clkrst_word),
      .sec_word_i   (sec_word),
      .sub_rdata_i  (sub_rdata),
      .rd_valid_o   (rd_valid),
      .rd_data_o    (rd_data)
  );

  // ----------------------------------------------------------------------------------------------
  // Unit ranges: the access class was checked in apb_clk, so a write here is of class RW, W1C or
  // CMD and a read is of a mapped address
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_sub_req
    for (int unsigned u = 0; u < NUM_RANGE; u++) begin
      sub_req[u].wr    = reg_we && sub_sel[u];
      sub_req[u].rd    = rd && sub_sel[u];
      sub_req[u].addr  = ex_addr[SUB_ADDR_W-1:0];
      sub_req[u].strb  = ex_strb;
      sub_req[u].wdata = ex_wdata;
    end
  end

  // A range not served has no unit behind it: its request is tied off and its response ignored.
  // The security range is served here: its port element is tied off, its read word enters the
  // read mux's stage 1 with the block's other words, and its response carries only its event.
  arp_sub_rsp_t sec_rsp;

  always_comb begin : p_sec_rsp
    sec_rsp                   = '0;
    sec_rsp.evt[SEC_EVT_VIOL] = sec_viol_evt;
  end

  always_comb begin : p_sub_ports
    for (int unsigned u = 0; u < NUM_RANGE; u++) begin
      sub_req_o[u] = (REG_RANGES_MAPPED[u] && (u != RANGE_SEC)) ? sub_req[u] : '0;
      sub_rsp[u]   = REG_RANGES_MAPPED[u] ? sub_rsp_i[u] : '0;
    end
    sub_rsp[RANGE_SEC] = sec_rsp;
    for (int unsigned u = 0; u < NUM_RANGE; u++) begin
      sub_rdata[u] = sub_rsp[u].rdata;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Security split: attribute check in the execute stage, security range register file
  // ----------------------------------------------------------------------------------------------
  arp_reg_access #(
      .NUM_PD  (NUM_PD),
      .NUM_CLK (NUM_CLK),
      .NUM_RST (NUM_RST),
      .NUM_PLL (NUM_PLL),
      .NUM_DVFS(NUM_DVFS),
      .CLK_PD  (CLK_PD),
      .RST_PD  (RST_PD)
  ) u_access (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .valid_i   (ex_valid),
      .cmd_i     (ex_cmd),
      .attr_i    (sec_attr),
      .range_ns_i(range_ns_i),
      .err_en_i  (sec_err_en),
      .null_o    (acc_null),
      .viol_o    (acc_viol),
      .err_o     (acc_err),
      .wmask_o   (acc_wmask),
      .rkind_o   (acc_rkind),
      .rkind_i   (rd_kind),
      .rmask_o   (acc_rmask)
  );

  arp_regs_sec #(
      .NUM_PD      (NUM_PD),
      .NUM_DVFS    (NUM_DVFS),
      .NUM_PLL     (NUM_PLL),
      .NUM_WKUP_CMP(NUM_WKUP_CMP)
  ) u_sec (
      .aon_clk_i     (aon_clk_i),
      .aon_rst_ni    (aon_rst_ni),
      .sub_req_i     (sub_req[RANGE_SEC]),
      .rd_word_o     (sec_word),
      .viol_evt_o    (sec_viol_evt),
      .viol_i        (ex_valid && acc_viol),
      .viol_addr_i   (ex_cmd.addr),
      .viol_write_i  (ex_cmd.write),
      .attr_o        (sec_attr),
      .attr_next_o   (sec_attr_next),
      .err_en_o      (sec_err_en),
      .wkup_ns_o     (wkup_ns_o),
      .wkup_ns_next_o(wkup_ns_next_o)
  );

  assign sec_attr_o      = sec_attr;
  assign sec_attr_next_o = sec_attr_next;

  // ----------------------------------------------------------------------------------------------
  // Global registers and interrupts
  // ----------------------------------------------------------------------------------------------
  logic [ NUM_WAKE-1:0]                wake_sync;
  logic [   NUM_PD-1:0]                devch_to_any;
  logic [NUM_RANGE-1:0][SUB_EVT_W-1:0] sub_evt;

  assign wake_sync_o = wake_sync;

  always_comb begin : p_sub_evt
    for (int unsigned u = 0; u < NUM_RANGE; u++) sub_evt[u] = sub_rsp[u].evt;
  end

  always_comb begin : p_devch_to_any
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      devch_to_any[d] = |devch_to_evt_i[d];
    end
  end

  arp_regs_glb #(
      .NUM_PD      (NUM_PD),
      .NUM_SLOT    (NUM_SLOT),
      .NUM_CLK     (NUM_CLK),
      .NUM_PLL     (NUM_PLL),
      .NUM_DVFS    (NUM_DVFS),
      .NUM_SENSOR  (NUM_SENSOR),
      .NUM_RST     (NUM_RST),
      .NUM_BRIDGE  (NUM_BRIDGE),
      .NUM_WAKE    (NUM_WAKE),
      .QDEPTH      (QDEPTH),
      .NUM_CLUSTER (NUM_CLUSTER),
      .GLB_WORDS   (GLB_WORDS),
      .NUM_WKUP_CMP(NUM_WKUP_CMP)
  ) u_glb (
      .aon_clk_i       (aon_clk_i),
      .aon_rst_ni      (aon_rst_ni),
      .sel_i           (glb_sel),
      .wr_i            (reg_we && glb_sel),
      .ns_i            (ex_cmd.ns),
      .word_i          (ex_addr[6:2]),
      .wdata_i         (ex_wdata),
      .strb_i          (ex_strb),
      .pd_evt_i        (pd_evt_i),
      .dep_rsp_i       (dep_rsp_i),
      .inrush_cfg_err_i(inrush_cfg_err_i),
      .devch_to_i      (devch_to_any),
      .qovf_i          (qovf),
      .sub_evt_i       (sub_evt),
      .attr_i          (sec_attr),
      .attr_next_i     (sec_attr_next),
      .range_ns_i      (range_ns_i),
      .range_ns_next_i (range_ns_next_i),
      .dep_busy_i      (dep_busy_i),
      .inrush_in_use_i (inrush_in_use_i),
      .rst_released_i  (rst_released_i),
      .rst_reason_i    (rst_reason_i),
      .wake_i          (wake_i),
      .wake_sync_o     (wake_sync),
      .inrush_budget_o (inrush_budget_o),
      .inrush_age_o    (inrush_age_o),
      .ack_timeout_o   (ack_timeout_o),
      .devch_timeout_o (devch_timeout_o),
      .qstall_limit_o  (qstall_limit),
      .dly_tick_o      (dly_tick_o),
      .sys_rst_req_o   (sys_rst_req_o),
      .rd_word_o       (glb_word),
      .irq_s_o         (irq_s_o),
      .irq_ns_o        (irq_ns_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Per-domain register files
  // ----------------------------------------------------------------------------------------------
  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd
    arp_regs_pd #(
        .NUM_PD    (NUM_PD),
        .NUM_SLOT  (NUM_SLOT),
        .NUM_BRIDGE(NUM_BRIDGE),
        .NUM_WAKE  (NUM_WAKE),
        .PD_WORDS  (PD_WORDS),
        .SLOT_RST  (SLOT_TYPE_RST[d][NUM_SLOT-1:0])
    ) u_pd (
        .aon_clk_i  (aon_clk_i),
        .aon_rst_ni (aon_rst_ni),
        .sel_i      (pd_sel[d]),
        .wr_i       (reg_we && pd_sel[d]),
        .word_i     (ex_addr[5:2]),
        .wdata_i    (ex_wdata),
        .strb_i     (ex_strb),
        .sts_i      (pd_sts_i[d]),
        .dep_row_i  (dep_row_i[d]),
        .to_evt_i   (devch_to_evt_i[d]),
        .wake_sync_i(wake_sync),
        .cfg_o      (pd_cfg_o[d]),
        .slot_type_o(slot_type_o[d]),
        .wake_o     (pd_wake_o[d]),
        .fault_clr_o(fault_clr_o[d]),
        .rd_word_o  (pd_word[d])
    );
  end

  // ----------------------------------------------------------------------------------------------
  // Per-clock and per reset domain register files
  // ----------------------------------------------------------------------------------------------
  arp_regs_clkrst #(
      .NUM_CLK  (NUM_CLK),
      .NUM_RST  (NUM_RST),
      .CLK_WORDS(CLK_WORDS)
  ) u_clkrst (
      .aon_clk_i     (aon_clk_i),
      .aon_rst_ni    (aon_rst_ni),
      .clk_sel_i     (clk_sel),
      .rst_sel_i     (rst_sel),
      .clk_wr_i      (clk_sel & {NUM_CLK{reg_we}}),
      .clk_word_i    (ex_addr[2]),
      .rst_wr_i      (rst_sel & {NUM_RST{reg_we}}),
      .wdata_i       (ex_wdata),
      .strb_i        (ex_strb),
      .clk_cfg_o     (clk_cfg_o),
      .clk_sts_i     (clk_sts_i),
      .rst_cfg_o     (rst_cfg_o),
      .rst_released_i(rst_released_i),
      .rd_word_o     (clkrst_word)
  );

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_fault_clr_onehot0, $onehot0(fault_clr_o), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_wr_onehot0, !reg_we || $onehot0
                   ({glb_sel, |pd_sel, |clk_sel, |rst_sel, sub_sel}), aon_clk_i, aon_rst_ni)
  // The unit ranges see at most one strobe per cycle between them, and only for their own range
  logic [2*NUM_RANGE-1:0] sub_strobes;
  always_comb begin : p_sub_strobes
    for (int unsigned u = 0; u < NUM_RANGE; u++) begin
      sub_strobes[2*u]   = sub_req[u].wr;
      sub_strobes[2*u+1] = sub_req[u].rd;
    end
  end
  `ARP_ASSERT_EXPR(a_sub_onehot0, $onehot0(sub_strobes), aon_clk_i, aon_rst_ni)
  // A unit range is accessed only while the package maps it (the APB slave decodes it UNMAPPED
  // otherwise, so no command reaches it)
  logic [NUM_RANGE-1:0] sub_acc;
  assign sub_acc = (reg_we || rd) ? sub_sel : '0;
  `ARP_ASSERT_EXPR(a_sub_mapped, (sub_acc & ~REG_RANGES_MAPPED) == '0, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_irq_known, {irq_s_o, irq_ns_o}, aon_clk_i, aon_rst_ni)
  // The read in flight's fields are masked from the attributes of the cycle after its execute
  // cycle: no attribute write can execute in a read's cycle, so they are the same
  `ARP_ASSERT(a_rd_attr_stable, rd |=> $stable(sec_attr), aon_clk_i, aon_rst_ni)
  // A violation is always a non-secure command
  `ARP_ASSERT_EXPR(a_viol_ns, !(ex_valid && acc_viol) || ex_cmd.ns, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_pd_wake_known, pd_wake_o, aon_clk_i, aon_rst_ni)

  // Address bits above the word offsets are decoded by the dispatcher; the unit ranges' event
  // bits are read by the global register file
  logic unused_bits;
  assign unused_bits = ^{ex_addr[APB_ADDR_W-1:SUB_ADDR_W]};

endmodule
