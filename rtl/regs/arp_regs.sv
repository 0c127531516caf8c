// Register and interrupt block, always-on side (aon_clk).
// Function : the registers of the register map (global, per domain, per clock, per reset domain),
//            the command dispatcher (arp_reg_dispatch), the pipelined read mux (arp_reg_rdmux)
//            and the interrupt block (arp_irq); wake input synchronizers and per-domain wake
//            masks; the delay tick prescaler; fault-clear and system-reset pulses.
// Latency  : aon_clk cycles. A command enters the execute stage in the cycle after its pop. A
//            register write loads the register at the end of the execute cycle. A read's response
//            is in the response register two cycles after the execute cycle (read-mux stage, then
//            response register) and enters the response FIFO at the end of that cycle.
// Handshake: command FIFO read side and response FIFO write side valid/ready; pol_push_o and
//            dep_wr_o valid/ready; dep_rsp_i.done, pd_evt_i, inrush_cfg_err_i are one-cycle
//            pulses in; fault_clr_o, sys_rst_req_o and dly_tick_o are one-cycle pulses out
//            (flops). Event bits are set by hardware with priority over a same-cycle clear.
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
    parameter logic [MAX_PD-1:0][MAX_SLOT-1:0][1:0] SLOT_TYPE_RST = '0  // arp_slot_e reset value
) (
    // Always-on clock and reset
    input  logic                                              aon_clk_i,
    input  logic                                              aon_rst_ni,
    // Command FIFO, read side
    input  logic                                              cmd_valid_i,
    output logic                                              cmd_ready_o,
    input  arp_reg_cmd_t                                      cmd_i,
    // Response FIFO, write side
    output logic                                              rsp_valid_o,
    input  logic                                              rsp_ready_i,
    output arp_reg_rsp_t                                      rsp_o,
    // Policy units: request queue pushes, configuration, fault clear, status and events
    output arp_pol_push_t  [   NUM_PD-1:0]                    pol_push_o,
    input  logic           [   NUM_PD-1:0]                    pol_push_ready_i,
    output arp_pd_cfg_t    [   NUM_PD-1:0]                    pd_cfg_o,
    output logic           [   NUM_PD-1:0][NUM_SLOT-1:0][1:0] slot_type_o,
    output logic           [   NUM_PD-1:0]                    fault_clr_o,
    input  arp_pd_sts_t    [   NUM_PD-1:0]                    pd_sts_i,
    input  arp_pd_evt_t    [   NUM_PD-1:0]                    pd_evt_i,
    // Wake inputs (asynchronous) and per-domain wake levels
    input  logic           [ NUM_WAKE-1:0]                    wake_i,
    output logic           [   NUM_PD-1:0]                    pd_wake_o,
    // Dependency matrix
    output arp_dep_wr_t                                       dep_wr_o,
    input  logic                                              dep_wr_ready_i,
    input  arp_dep_rsp_t                                      dep_rsp_i,
    input  logic           [   NUM_PD-1:0][  NUM_PD-1:0]      dep_row_i,
    input  logic                                              dep_busy_i,
    // Inrush arbiter
    output logic           [ BUDGET_W-1:0]                    inrush_budget_o,
    output logic           [    AGE_W-1:0]                    inrush_age_o,
    input  logic           [ BUDGET_W-1:0]                    inrush_in_use_i,
    input  logic                                              inrush_cfg_err_i,
    // Sequencers: acknowledge timeout and delay tick
    output logic           [TIMEOUT_W-1:0]                    ack_timeout_o,
    output logic                                              dly_tick_o,
    // Clock controller
    output arp_clk_cfg_t   [  NUM_CLK-1:0]                    clk_cfg_o,
    input  arp_clk_sts_t   [  NUM_CLK-1:0]                    clk_sts_i,
    // Reset controller
    output arp_rst_cfg_t   [  NUM_RST-1:0]                    rst_cfg_o,
    input  logic           [  NUM_RST-1:0]                    rst_released_i,
    input  arp_rst_cause_t                                    rst_reason_i,
    output logic                                              sys_rst_req_o,
    // Interrupt line (level)
    output logic                                              irq_o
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
  if (QDEPTH < 1 || QDEPTH > MAX_QDEPTH) begin : g_chk_qdepth
    $error("arp_regs: QDEPTH out of range");
  end

  // ----------------------------------------------------------------------------------------------
  // Word indices inside each block (byte offset / 4)
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned GLB_WORDS = 32;
  localparam int unsigned PD_WORDS = 16;
  localparam int unsigned CLK_WORDS = 2;

  localparam logic [4:0] GW_ID = REG_ID[6:2];
  localparam logic [4:0] GW_CONFIG0 = REG_CONFIG0[6:2];
  localparam logic [4:0] GW_CONFIG1 = REG_CONFIG1[6:2];
  localparam logic [4:0] GW_IRQ_RAW = REG_IRQ_RAW[6:2];
  localparam logic [4:0] GW_IRQ_EN = REG_IRQ_EN[6:2];
  localparam logic [4:0] GW_IRQ_STATUS = REG_IRQ_STATUS[6:2];
  localparam logic [4:0] GW_PD_DONE = REG_PD_DONE[6:2];
  localparam logic [4:0] GW_PD_DENY = REG_PD_DENY[6:2];
  localparam logic [4:0] GW_PD_FAULT = REG_PD_FAULT[6:2];
  localparam logic [4:0] GW_PD_WAKE = REG_PD_WAKE[6:2];
  localparam logic [4:0] GW_WAKE_IN = REG_WAKE_IN[6:2];
  localparam logic [4:0] GW_INRUSH_BUDGET = REG_INRUSH_BUDGET[6:2];
  localparam logic [4:0] GW_INRUSH_AGE = REG_INRUSH_AGE[6:2];
  localparam logic [4:0] GW_INRUSH_STATUS = REG_INRUSH_STATUS[6:2];
  localparam logic [4:0] GW_ACK_TIMEOUT = REG_ACK_TIMEOUT[6:2];
  localparam logic [4:0] GW_DLY_PRESCALE = REG_DLY_PRESCALE[6:2];
  localparam logic [4:0] GW_DEP_STATUS = REG_DEP_STATUS[6:2];
  localparam logic [4:0] GW_RST_REASON = REG_RST_REASON[6:2];
  localparam logic [4:0] GW_SYS_RST = REG_SYS_RST[6:2];
  localparam logic [4:0] GW_RST_STATUS = REG_RST_STATUS[6:2];

  localparam logic [3:0] PW_CTRL = PD_CTRL[5:2];
  localparam logic [3:0] PW_STATUS = PD_STATUS[5:2];
  localparam logic [3:0] PW_FAULT_CLR = PD_FAULT_CLR[5:2];
  localparam logic [3:0] PW_SLOT = PD_SLOT[5:2];
  localparam logic [3:0] PW_WAKE_MASK = PD_WAKE_MASK[5:2];
  localparam logic [3:0] PW_WEIGHT = PD_WEIGHT[5:2];
  localparam logic [3:0] PW_DEP = PD_DEP[5:2];
  localparam logic [3:0] PW_DLY0 = PD_DLY0[5:2];

  localparam logic CW_CFG = CLK_CFG[2];
  localparam logic CW_STATUS = CLK_STATUS[2];

  // CLK_STATUS field positions
  localparam int unsigned CLK_ST_GATE_OPEN = 0;
  localparam int unsigned CLK_ST_QREQN = 1;
  localparam int unsigned CLK_ST_CFG_BUSY = 2;
  localparam int unsigned CLK_ST_SRC_LSB = 4;
  localparam int unsigned CLK_ST_DIV_LSB = 8;

  // INRUSH_STATUS and DEP_STATUS field positions
  localparam int unsigned INRUSH_ST_CFG_ERR = 16;
  localparam int unsigned DEP_ST_BUSY = 0;
  localparam int unsigned DEP_ST_REFUSED = 1;

  // Reset values
  localparam logic [BUDGET_W-1:0] INRUSH_BUDGET_RST = 10'h3FF;
  localparam logic [AGE_W-1:0] INRUSH_AGE_RST = 8'h40;
  localparam logic [TIMEOUT_W-1:0] ACK_TIMEOUT_RST = 16'h1000;
  localparam arp_clk_cfg_t CLK_CFG_RST = '{hyst: '0, autogate_en: 1'b1, div_m1: '0, src: '0};
  localparam arp_pd_cfg_t PD_CFG_RST = '{
      dyn_en: 1'b0,
      floor_mode: MODE_OFF,
      idle_hyst: '0,
      dist_mode: DIST_EXPANDER,
      lat_crit: 1'b0,
      lgc_weight: 8'h01,
      ram_weight: 8'h01,
      dly: '0
  };

  // Byte-enable merge of a write into a register's current read word (RW registers)
  function automatic logic [DATA_W-1:0] wmerge(logic [DATA_W-1:0] cur, logic [DATA_W-1:0] wdata,
                                               logic [DATA_W-1:0] bmask);
    return (cur & ~bmask) | (wdata & bmask);
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Dispatcher and execute-stage write strobes
  // ----------------------------------------------------------------------------------------------
  logic reg_we;
  logic rd;
  logic [APB_ADDR_W-1:0] ex_addr;
  logic [DATA_W-1:0] ex_wdata;
  logic [3:0] ex_strb;
  logic glb_sel;
  logic [NUM_PD-1:0] pd_sel;
  logic [NUM_CLK-1:0] clk_sel;
  logic [NUM_RST-1:0] rst_sel;
  logic rd_valid;
  logic [DATA_W-1:0] rd_data;

  logic [DATA_W-1:0] bmask;  // byte enables as a bit mask
  logic [DATA_W-1:0] w1c_mask;  // bits a W1C write clears (low bits used)
  logic [4:0] gw_idx;
  logic [3:0] pw_idx;
  logic glb_wr;

  // Read words (zero where no register is mapped)
  logic [GLB_WORDS-1:0][DATA_W-1:0] glb_word;
  logic [NUM_PD-1:0][PD_WORDS-1:0][DATA_W-1:0] pd_word;
  logic [NUM_CLK-1:0][CLK_WORDS-1:0][DATA_W-1:0] clk_word;
  logic [NUM_RST-1:0][DATA_W-1:0] rst_word;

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
      .dep_wr_o        (dep_wr_o),
      .dep_wr_ready_i  (dep_wr_ready_i),
      .dep_rsp_i       (dep_rsp_i),
      .reg_we_o        (reg_we),
      .rd_o            (rd),
      .ex_addr_o       (ex_addr),
      .ex_wdata_o      (ex_wdata),
      .ex_strb_o       (ex_strb),
      .glb_sel_o       (glb_sel),
      .pd_sel_o        (pd_sel),
      .clk_sel_o       (clk_sel),
      .rst_sel_o       (rst_sel),
      .rd_valid_i      (rd_valid),
      .rd_data_i       (rd_data)
  );

  arp_reg_rdmux #(
      .NUM_PD   (NUM_PD),
      .NUM_CLK  (NUM_CLK),
      .NUM_RST  (NUM_RST),
      .GLB_WORDS(GLB_WORDS),
      .PD_WORDS (PD_WORDS),
      .CLK_WORDS(CLK_WORDS)
  ) u_rdmux (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .rd_i      (rd),
      .word_i    (ex_addr[6:2]),
      .glb_sel_i (glb_sel),
      .pd_sel_i  (pd_sel),
      .clk_sel_i (clk_sel),
      .rst_sel_i (rst_sel),
      .glb_word_i(glb_word),
      .pd_word_i (pd_word),
      .clk_word_i(clk_word),
      .rst_word_i(rst_word),
      .rd_valid_o(rd_valid),
      .rd_data_o (rd_data)
  );

  always_comb begin : p_write_strobes
    bmask    = {{8{ex_strb[3]}}, {8{ex_strb[2]}}, {8{ex_strb[1]}}, {8{ex_strb[0]}}};
    w1c_mask = ex_wdata & bmask;
    gw_idx   = ex_addr[6:2];
    pw_idx   = ex_addr[5:2];
    glb_wr   = reg_we && glb_sel;
  end

  // ----------------------------------------------------------------------------------------------
  // Interrupts
  // ----------------------------------------------------------------------------------------------
  logic [NUM_IRQ-1:0] irq_evt;
  logic [NUM_IRQ-1:0] irq_raw_clr;
  logic               irq_en_we;
  logic [NUM_IRQ-1:0] irq_en_new;
  logic [NUM_IRQ-1:0] irq_raw;
  logic [NUM_IRQ-1:0] irq_en;
  logic [NUM_IRQ-1:0] irq_status;
  logic [ NUM_PD-1:0] evt_done;
  logic [ NUM_PD-1:0] evt_denied;
  logic [ NUM_PD-1:0] evt_fault;
  logic [ NUM_PD-1:0] evt_wake;

  always_comb begin : p_evt_split
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      evt_done[d]   = pd_evt_i[d].done;
      evt_denied[d] = pd_evt_i[d].denied;
      evt_fault[d]  = pd_evt_i[d].fault;
      evt_wake[d]   = pd_evt_i[d].wake;
    end
  end

  // Sources 6 to 10 belong to the PLL manager, DVFS controller and thermal manager, which are not
  // built: they stay zero.
  always_comb begin : p_irq_sources
    irq_evt                 = '0;
    irq_evt[IRQ_DONE]       = |evt_done;
    irq_evt[IRQ_DENIED]     = |evt_denied;
    irq_evt[IRQ_FAULT]      = |evt_fault;
    irq_evt[IRQ_DEP_ERR]    = dep_rsp_i.done && dep_rsp_i.error;
    irq_evt[IRQ_INRUSH_CFG] = inrush_cfg_err_i;
    irq_evt[IRQ_WAKE]       = |evt_wake;
  end

  always_comb begin : p_irq_writes
    irq_raw_clr = (glb_wr && (gw_idx == GW_IRQ_RAW)) ? w1c_mask[NUM_IRQ-1:0] : '0;
    irq_en_we   = glb_wr && (gw_idx == GW_IRQ_EN);
    irq_en_new  = NUM_IRQ'(wmerge(glb_word[GW_IRQ_EN], ex_wdata, bmask));
  end

  arp_irq #(
      .NUM_SRC(NUM_IRQ)
  ) u_irq (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .evt_i     (irq_evt),
      .raw_clr_i (irq_raw_clr),
      .en_we_i   (irq_en_we),
      .en_i      (irq_en_new),
      .raw_o     (irq_raw),
      .en_o      (irq_en),
      .status_o  (irq_status),
      .irq_o     (irq_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Global registers
  // ----------------------------------------------------------------------------------------------
  logic [    NUM_PD-1:0] pd_done_q;
  logic [    NUM_PD-1:0] pd_done_d;
  logic [    NUM_PD-1:0] pd_deny_q;
  logic [    NUM_PD-1:0] pd_deny_d;
  logic [    NUM_PD-1:0] pd_fault_q;
  logic [    NUM_PD-1:0] pd_fault_d;
  logic [    NUM_PD-1:0] pd_wake_evt_q;
  logic [    NUM_PD-1:0] pd_wake_evt_d;
  logic [  BUDGET_W-1:0] inrush_budget_q;
  logic [     AGE_W-1:0] inrush_age_q;
  logic [ TIMEOUT_W-1:0] ack_timeout_q;
  logic [PRESCALE_W-1:0] dly_prescale_q;
  logic [  BUDGET_W-1:0] budget_m;
  logic [     AGE_W-1:0] age_m;
  logic [ TIMEOUT_W-1:0] timeout_m;
  logic [PRESCALE_W-1:0] prescale_m;
  logic                  budget_we;
  logic                  age_we;
  logic                  timeout_we;
  logic                  prescale_we;
  logic                  dep_refused_q;
  logic                  dep_refused_d;
  logic                  sys_rst_q;
  logic                  sys_rst_d;
  logic [  NUM_WAKE-1:0] wake_sync;

  // Per-domain event registers: W1C, a hardware set wins over a same-cycle clear
  always_comb begin : p_pd_evt_next
    logic [NUM_PD-1:0] clr_done;
    logic [NUM_PD-1:0] clr_deny;
    logic [NUM_PD-1:0] clr_fault;
    logic [NUM_PD-1:0] clr_wake;
    clr_done      = (glb_wr && (gw_idx == GW_PD_DONE)) ? w1c_mask[NUM_PD-1:0] : '0;
    clr_deny      = (glb_wr && (gw_idx == GW_PD_DENY)) ? w1c_mask[NUM_PD-1:0] : '0;
    clr_fault     = (glb_wr && (gw_idx == GW_PD_FAULT)) ? w1c_mask[NUM_PD-1:0] : '0;
    clr_wake      = (glb_wr && (gw_idx == GW_PD_WAKE)) ? w1c_mask[NUM_PD-1:0] : '0;
    pd_done_d     = (pd_done_q & ~clr_done) | evt_done;
    pd_deny_d     = (pd_deny_q & ~clr_deny) | evt_denied;
    pd_fault_d    = (pd_fault_q & ~clr_fault) | evt_fault;
    pd_wake_evt_d = (pd_wake_evt_q & ~clr_wake) | evt_wake;
  end

  always_comb begin : p_glb_cfg_next
    budget_we   = glb_wr && (gw_idx == GW_INRUSH_BUDGET);
    age_we      = glb_wr && (gw_idx == GW_INRUSH_AGE);
    timeout_we  = glb_wr && (gw_idx == GW_ACK_TIMEOUT);
    prescale_we = glb_wr && (gw_idx == GW_DLY_PRESCALE);
    budget_m    = BUDGET_W'(wmerge(glb_word[GW_INRUSH_BUDGET], ex_wdata, bmask));
    age_m       = AGE_W'(wmerge(glb_word[GW_INRUSH_AGE], ex_wdata, bmask));
    timeout_m   = TIMEOUT_W'(wmerge(glb_word[GW_ACK_TIMEOUT], ex_wdata, bmask));
    prescale_m  = PRESCALE_W'(wmerge(glb_word[GW_DLY_PRESCALE], ex_wdata, bmask));
  end

  // Last dependency write refused: updated by every answer of the matrix
  always_comb begin : p_dep_status_next
    dep_refused_d = dep_rsp_i.done ? dep_rsp_i.error : dep_refused_q;
  end

  // Software system reset: the APB slave accepts only the key; checked again here
  always_comb begin : p_sys_rst_next
    sys_rst_d = glb_wr && (gw_idx == GW_SYS_RST) && (ex_wdata == SYS_RST_KEY);
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      pd_done_q     <= '0;
      pd_deny_q     <= '0;
      pd_fault_q    <= '0;
      pd_wake_evt_q <= '0;
      dep_refused_q <= 1'b0;
      sys_rst_q     <= 1'b0;
    end else begin
      pd_done_q     <= pd_done_d;
      pd_deny_q     <= pd_deny_d;
      pd_fault_q    <= pd_fault_d;
      pd_wake_evt_q <= pd_wake_evt_d;
      dep_refused_q <= dep_refused_d;
      sys_rst_q     <= sys_rst_d;
    end
  end

  // Global configuration registers: each loaded by its own write
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      inrush_budget_q <= INRUSH_BUDGET_RST;
      inrush_age_q    <= INRUSH_AGE_RST;
      ack_timeout_q   <= ACK_TIMEOUT_RST;
      dly_prescale_q  <= '0;
    end else begin
      if (budget_we) inrush_budget_q <= budget_m;
      if (age_we) inrush_age_q <= age_m;
      if (timeout_we) ack_timeout_q <= timeout_m;
      if (prescale_we) dly_prescale_q <= prescale_m;
    end
  end

  always_comb begin : p_glb_words
    glb_word = '0;
    glb_word[GW_ID] = ARP_ID_VALUE;
    glb_word[GW_CONFIG0] = {8'(NUM_RST), 8'(NUM_CLK), 8'(NUM_SLOT), 8'(NUM_PD)};
    glb_word[GW_CONFIG1] = {
      4'h0, 4'(QDEPTH), 8'(NUM_WAKE), 4'(NUM_BRIDGE), 4'(NUM_SENSOR), 4'(NUM_DVFS), 4'(NUM_PLL)
    };
    glb_word[GW_IRQ_RAW] = DATA_W'(irq_raw);
    glb_word[GW_IRQ_EN] = DATA_W'(irq_en);
    glb_word[GW_IRQ_STATUS] = DATA_W'(irq_status);
    glb_word[GW_PD_DONE] = DATA_W'(pd_done_q);
    glb_word[GW_PD_DENY] = DATA_W'(pd_deny_q);
    glb_word[GW_PD_FAULT] = DATA_W'(pd_fault_q);
    glb_word[GW_PD_WAKE] = DATA_W'(pd_wake_evt_q);
    glb_word[GW_WAKE_IN] = DATA_W'(wake_sync);
    glb_word[GW_INRUSH_BUDGET] = DATA_W'(inrush_budget_q);
    glb_word[GW_INRUSH_AGE] = DATA_W'(inrush_age_q);
    // The sticky configuration-error flag is IRQ_RAW's INRUSH_CFG bit: set by the same pulse and
    // cleared by the same IRQ_RAW write
    glb_word[GW_INRUSH_STATUS][BUDGET_W-1:0] = inrush_in_use_i;
    glb_word[GW_INRUSH_STATUS][INRUSH_ST_CFG_ERR] = irq_raw[IRQ_INRUSH_CFG];
    glb_word[GW_ACK_TIMEOUT] = DATA_W'(ack_timeout_q);
    glb_word[GW_DLY_PRESCALE] = DATA_W'(dly_prescale_q);
    glb_word[GW_DEP_STATUS][DEP_ST_BUSY] = dep_busy_i;
    glb_word[GW_DEP_STATUS][DEP_ST_REFUSED] = dep_refused_q;
    glb_word[GW_RST_REASON] = DATA_W'(rst_reason_i);
    glb_word[GW_SYS_RST] = '0;  // command register: reads zero
    glb_word[GW_RST_STATUS] = DATA_W'(rst_released_i);
  end

  assign inrush_budget_o = inrush_budget_q;
  assign inrush_age_o    = inrush_age_q;
  assign ack_timeout_o   = ack_timeout_q;
  assign sys_rst_req_o   = sys_rst_q;

  // ----------------------------------------------------------------------------------------------
  // Delay tick: one pulse every (DLY_PRESCALE + 1) cycles. The compare is ">=" so that lowering
  // the prescaler below the running count restarts the count at once.
  // ----------------------------------------------------------------------------------------------
  logic [PRESCALE_W-1:0] dly_cnt_q;
  logic [PRESCALE_W-1:0] dly_cnt_d;
  logic                  dly_tick_q;
  logic                  dly_tick_d;

  always_comb begin : p_dly_tick_next
    dly_tick_d = (dly_cnt_q >= dly_prescale_q);
    dly_cnt_d  = dly_tick_d ? '0 : dly_cnt_q + PRESCALE_W'(1);
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      dly_cnt_q  <= '0;
      dly_tick_q <= 1'b0;
    end else begin
      dly_cnt_q  <= dly_cnt_d;
      dly_tick_q <= dly_tick_d;
    end
  end

  assign dly_tick_o = dly_tick_q;

  // ----------------------------------------------------------------------------------------------
  // Wake inputs: one two-flop synchronizer per pin (each bit is an independent level)
  // ----------------------------------------------------------------------------------------------
  for (genvar w = 0; w < NUM_WAKE; w++) begin : g_wake
    arp_sync2 #(
        .WIDTH    (1),
        .RESET_VAL(1'b0)
    ) u_wake_sync (
        .clk_i (aon_clk_i),
        .rst_ni(aon_rst_ni),
        .d_i   (wake_i[w]),
        .q_o   (wake_sync[w])
    );
  end

  // ----------------------------------------------------------------------------------------------
  // Per-domain registers
  // ----------------------------------------------------------------------------------------------
  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd
    localparam logic [NUM_SLOT-1:0][1:0] SLOT_RST = SLOT_TYPE_RST[d][NUM_SLOT-1:0];

    arp_pd_cfg_t                              cfg_q;
    arp_pd_cfg_t                              cfg_d;
    logic                                     cfg_en;
    logic        [  NUM_SLOT-1:0][       1:0] slot_q;
    logic        [  NUM_WAKE-1:0]             wake_mask_q;
    logic                                     wake_q;
    logic                                     wake_d;
    logic                                     fault_clr_q;
    logic                                     fault_clr_d;
    logic                                     pd_wr;
    logic                                     ctrl_we;
    logic                                     slot_we;
    logic                                     mask_we;
    logic                                     weight_we;
    logic        [           3:0]             dly_we;
    logic        [    DATA_W-1:0]             ctrl_m;
    logic        [2*NUM_SLOT-1:0]             slot_m;
    logic        [  NUM_WAKE-1:0]             mask_m;
    logic        [          15:0]             weight_m;
    logic        [           3:0][DATA_W-1:0] dly_m;

    always_comb begin : p_pd_strobes
      pd_wr     = reg_we && pd_sel[d];
      ctrl_we   = pd_wr && (pw_idx == PW_CTRL);
      slot_we   = pd_wr && (pw_idx == PW_SLOT);
      mask_we   = pd_wr && (pw_idx == PW_WAKE_MASK);
      weight_we = pd_wr && (pw_idx == PW_WEIGHT);
      for (int unsigned i = 0; i < 4; i++) begin
        dly_we[i] = pd_wr && (pw_idx == PW_DLY0 + 4'(i));
      end
      fault_clr_d = pd_wr && (pw_idx == PW_FAULT_CLR) && ex_wdata[0];
    end

    always_comb begin : p_pd_merge
      ctrl_m   = wmerge(pd_word[d][PW_CTRL], ex_wdata, bmask);
      slot_m   = (2 * NUM_SLOT)'(wmerge(pd_word[d][PW_SLOT], ex_wdata, bmask));
      mask_m   = NUM_WAKE'(wmerge(pd_word[d][PW_WAKE_MASK], ex_wdata, bmask));
      weight_m = 16'(wmerge(pd_word[d][PW_WEIGHT], ex_wdata, bmask));
      for (int unsigned i = 0; i < 4; i++) begin
        dly_m[i] = wmerge(pd_word[d][PW_DLY0+4'(i)], ex_wdata, bmask);
      end
    end

    // Configuration seen by the policy unit, device channel, sequencer and arbiter
    always_comb begin : p_pd_cfg_next
      cfg_d = cfg_q;
      if (ctrl_we) begin
        cfg_d.dyn_en     = ctrl_m[PD_CTRL_DYN_EN];
        cfg_d.dist_mode  = arp_dist_e'(ctrl_m[PD_CTRL_DIST_MODE]);
        cfg_d.lat_crit   = ctrl_m[PD_CTRL_LAT_CRIT];
        cfg_d.floor_mode = arp_mode_e'(ctrl_m[PD_CTRL_FLOOR_LSB+:MODE_W]);
        cfg_d.idle_hyst  = ctrl_m[PD_CTRL_HYST_LSB+:HYST_W];
      end
      if (weight_we) begin
        cfg_d.lgc_weight = weight_m[0+:WEIGHT_W];
        cfg_d.ram_weight = weight_m[8+:WEIGHT_W];
      end
      for (int unsigned i = 0; i < 4; i++) begin
        if (dly_we[i]) cfg_d.dly[4*i+:4] = dly_m[i];
      end
      cfg_en = ctrl_we || weight_we || (|dly_we);
    end

    always_comb begin : p_pd_wake_next
      wake_d = |(wake_sync & wake_mask_q);
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        cfg_q <= PD_CFG_RST;
      end else if (cfg_en) begin
        cfg_q <= cfg_d;
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        slot_q      <= SLOT_RST;
        wake_mask_q <= '0;
      end else begin
        if (slot_we) slot_q <= slot_m;
        if (mask_we) wake_mask_q <= mask_m;
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        wake_q      <= 1'b0;
        fault_clr_q <= 1'b0;
      end else begin
        wake_q      <= wake_d;
        fault_clr_q <= fault_clr_d;
      end
    end

    always_comb begin : p_pd_words
      pd_word[d]                                        = '0;
      pd_word[d][PW_CTRL][PD_CTRL_DYN_EN]               = cfg_q.dyn_en;
      pd_word[d][PW_CTRL][PD_CTRL_DIST_MODE]            = cfg_q.dist_mode;
      pd_word[d][PW_CTRL][PD_CTRL_LAT_CRIT]             = cfg_q.lat_crit;
      pd_word[d][PW_CTRL][PD_CTRL_FLOOR_LSB+:MODE_W]    = cfg_q.floor_mode;
      pd_word[d][PW_CTRL][PD_CTRL_HYST_LSB+:HYST_W]     = cfg_q.idle_hyst;
      pd_word[d][PW_STATUS][PD_ST_CUR_LSB+:MODE_W]      = pd_sts_i[d].cur_mode;
      pd_word[d][PW_STATUS][PD_ST_TGT_LSB+:MODE_W]      = pd_sts_i[d].tgt_mode;
      pd_word[d][PW_STATUS][PD_ST_BUSY]                 = pd_sts_i[d].busy;
      pd_word[d][PW_STATUS][PD_ST_FAULT]                = pd_sts_i[d].fault;
      pd_word[d][PW_STATUS][PD_ST_RESULT_LSB+:2]        = pd_sts_i[d].last_result;
      pd_word[d][PW_STATUS][PD_ST_QLEVEL_LSB+:QLEVEL_W] = pd_sts_i[d].q_level;
      pd_word[d][PW_STATUS][PD_ST_CLK_IDLE]             = pd_sts_i[d].clk_idle;
      pd_word[d][PW_STATUS][PD_ST_RAISE]                = pd_sts_i[d].raise;
      pd_word[d][PW_STATUS][PD_ST_PARENTS_RDY]          = pd_sts_i[d].parents_ready;
      pd_word[d][PW_STATUS][PD_ST_FSTEP_LSB+:STEP_W]    = pd_sts_i[d].fault_step;
      pd_word[d][PW_STATUS][PD_ST_FCODE_LSB+:3]         = pd_sts_i[d].fault_code;
      pd_word[d][PW_SLOT][2*NUM_SLOT-1:0]               = slot_q;
      pd_word[d][PW_WAKE_MASK][NUM_WAKE-1:0]            = wake_mask_q;
      pd_word[d][PW_WEIGHT][0+:WEIGHT_W]                = cfg_q.lgc_weight;
      pd_word[d][PW_WEIGHT][8+:WEIGHT_W]                = cfg_q.ram_weight;
      pd_word[d][PW_DEP][NUM_PD-1:0]                    = dep_row_i[d];
      for (int unsigned i = 0; i < 4; i++) begin
        pd_word[d][PW_DLY0+4'(i)] = cfg_q.dly[4*i+:4];
      end
    end

    // Slot type 3 reads back as written and acts as absent
    for (genvar s = 0; s < NUM_SLOT; s++) begin : g_slot
      assign slot_type_o[d][s] = (slot_q[s] == 2'd3) ? SLOT_ABSENT : slot_q[s];
    end

    assign pd_cfg_o[d]    = cfg_q;
    assign pd_wake_o[d]   = wake_q;
    assign fault_clr_o[d] = fault_clr_q;
  end

  // ----------------------------------------------------------------------------------------------
  // Per-clock registers
  // ----------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CLK; c++) begin : g_clk
    arp_clk_cfg_t              cfg_q;
    logic                      cfg_we;
    logic         [DATA_W-1:0] cfg_m;

    always_comb begin : p_clk_cfg_next
      cfg_we = reg_we && clk_sel[c] && (ex_addr[2] == CW_CFG);
      cfg_m  = wmerge(clk_word[c][CW_CFG], ex_wdata, bmask);
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        cfg_q <= CLK_CFG_RST;
      end else if (cfg_we) begin
        cfg_q.src         <= cfg_m[CLK_CFG_SRC_LSB+:SRC_W];
        cfg_q.div_m1      <= cfg_m[CLK_CFG_DIV_LSB+:DIV_W];
        cfg_q.autogate_en <= cfg_m[CLK_CFG_AUTOGATE];
        cfg_q.hyst        <= cfg_m[CLK_CFG_HYST_LSB+:CLK_HYST_W];
      end
    end

    always_comb begin : p_clk_words
      clk_word[c]                                       = '0;
      clk_word[c][CW_CFG][CLK_CFG_SRC_LSB+:SRC_W]       = cfg_q.src;
      clk_word[c][CW_CFG][CLK_CFG_DIV_LSB+:DIV_W]       = cfg_q.div_m1;
      clk_word[c][CW_CFG][CLK_CFG_AUTOGATE]             = cfg_q.autogate_en;
      clk_word[c][CW_CFG][CLK_CFG_HYST_LSB+:CLK_HYST_W] = cfg_q.hyst;
      clk_word[c][CW_STATUS][CLK_ST_GATE_OPEN]          = clk_sts_i[c].gate_open;
      clk_word[c][CW_STATUS][CLK_ST_QREQN]              = clk_sts_i[c].qreqn;
      clk_word[c][CW_STATUS][CLK_ST_CFG_BUSY]           = clk_sts_i[c].cfg_busy;
      clk_word[c][CW_STATUS][CLK_ST_SRC_LSB+:SRC_W]     = clk_sts_i[c].src;
      clk_word[c][CW_STATUS][CLK_ST_DIV_LSB+:DIV_W]     = clk_sts_i[c].div_m1;
    end

    assign clk_cfg_o[c] = cfg_q;
  end

  // ----------------------------------------------------------------------------------------------
  // Per reset domain registers
  // ----------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RST; r++) begin : g_rst
    arp_rst_cfg_t              cfg_q;
    logic                      cfg_we;
    logic         [DATA_W-1:0] cfg_m;

    always_comb begin : p_rst_cfg_next
      cfg_we = reg_we && rst_sel[r];
      cfg_m  = wmerge(rst_word[r], ex_wdata, bmask);
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        cfg_q <= '0;
      end else if (cfg_we) begin
        cfg_q.stage     <= cfg_m[RST_CFG_STAGE_LSB+:STAGE_W];
        cfg_q.sw_assert <= cfg_m[RST_CFG_SW_ASSERT];
      end
    end

    always_comb begin : p_rst_words
      rst_word[r]                             = '0;
      rst_word[r][RST_CFG_STAGE_LSB+:STAGE_W] = cfg_q.stage;
      rst_word[r][RST_CFG_SW_ASSERT]          = cfg_q.sw_assert;
      rst_word[r][RST_CFG_RELEASED]           = rst_released_i[r];
    end

    assign rst_cfg_o[r] = cfg_q;
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_fault_clr_onehot0, $onehot0(fault_clr_o), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_pd_wr_onehot0, !reg_we || $onehot0({glb_sel, |pd_sel, |clk_sel, |rst_sel}),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_irq_known, irq_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_pd_wake_known, pd_wake_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_dly_tick_known, dly_tick_o, aon_clk_i, aon_rst_ni)

  // Address bits above the word offsets are decoded by the dispatcher; W1C registers are at most
  // 32 bits wide, so the upper mask bits are unused in the smaller configurations
  logic unused_bits;
  assign unused_bits = ^{ex_addr[APB_ADDR_W-1:7], ex_addr[1:0], w1c_mask};

endmodule
