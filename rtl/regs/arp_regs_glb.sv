// Global register file of the register block (aon_clk).
// Function : the global registers of the register map (identification, configuration, interrupt
//            raw/enable/status through arp_irq, per-domain event bits, inrush, timeouts, delay
//            prescaler, dependency and reset status, system reset, device channel timeout),
//            the wake input synchronizers, the delay tick, the system-reset pulse, and the
//            full-queue stall bound's QSTALL_LIMIT and PD_QOVF. The interrupt registers are
//            banked: a command reaches the bank of its world (ns_i), and each source's events are
//            mapped to its instances and their attributes.
// Latency  : aon_clk cycles. A write (wr_i with word_i) loads its register at the end of the
//            cycle; an event pulse sets its bit at the end of its cycle. rd_word_o (the word at
//            word_i while sel_i) is combinational from the registers and status inputs (the read
//            mux registers it).
// Handshake: wr_i, pd_evt_i, dep_rsp_i.done, inrush_cfg_err_i, devch_to_i, qovf_i and sub_evt_i
//            are one-cycle strobes; dly_tick_o and sys_rst_req_o are one-cycle pulses from flops.
//            Event bits are set by hardware with priority over a same-cycle clear.
module arp_regs_glb
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_PD       = 3,
    parameter int unsigned NUM_SLOT     = 2,
    parameter int unsigned NUM_CLK      = 8,
    parameter int unsigned NUM_PLL      = 2,
    parameter int unsigned NUM_DVFS     = 1,
    parameter int unsigned NUM_SENSOR   = 2,
    parameter int unsigned NUM_RST      = 4,
    parameter int unsigned NUM_BRIDGE   = 2,
    parameter int unsigned NUM_WAKE     = 4,
    parameter int unsigned QDEPTH       = 2,
    parameter int unsigned NUM_CLUSTER  = 1,
    parameter int unsigned GLB_WORDS    = 32,
    // Wake-up timer comparators (instances of the WKUP source)
    parameter int unsigned NUM_WKUP_CMP = 1
) (
    // Always-on clock and reset
    input  logic                                          aon_clk_i,
    input  logic                                          aon_rst_ni,
    // Execute stage: global block addressed (read or write), its write, the world of its command
    input  logic                                          sel_i,
    input  logic                                          wr_i,
    input  logic                                          ns_i,
    input  logic           [          4:0]                word_i,
    input  logic           [   DATA_W-1:0]                wdata_i,
    input  logic           [          3:0]                strb_i,
    // Events
    input  arp_pd_evt_t    [   NUM_PD-1:0]                pd_evt_i,
    input  arp_dep_rsp_t                                  dep_rsp_i,
    input  logic                                          inrush_cfg_err_i,
    input  logic           [   NUM_PD-1:0]                devch_to_i,        // any slot of domain d
    input  logic           [   NUM_PD-1:0]                qovf_i,            // dropped at the bound
    input  logic           [NUM_RANGE-1:0][SUB_EVT_W-1:0] sub_evt_i,         // unit range events
    // Security attributes in effect and at the end of this cycle (interrupt banks and lines)
    input  arp_sec_attr_t                                 attr_i,
    input  arp_sec_attr_t                                 attr_next_i,
    // Instance attributes the unit ranges report, in effect and at the end of this cycle
    input  logic           [NUM_RANGE-1:0][   INST_W-1:0] range_ns_i,
    input  logic           [NUM_RANGE-1:0][   INST_W-1:0] range_ns_next_i,
    // Status inputs
    input  logic                                          dep_busy_i,
    input  logic           [ BUDGET_W-1:0]                inrush_in_use_i,
    input  logic           [  NUM_RST-1:0]                rst_released_i,
    input  arp_rst_cause_t                                rst_reason_i,
    // Wake inputs (asynchronous) and their synchronized levels
    input  logic           [ NUM_WAKE-1:0]                wake_i,
    output logic           [ NUM_WAKE-1:0]                wake_sync_o,
    // Configuration and pulses
    output logic           [ BUDGET_W-1:0]                inrush_budget_o,
    output logic           [    AGE_W-1:0]                inrush_age_o,
    output logic           [TIMEOUT_W-1:0]                ack_timeout_o,
    output logic           [TIMEOUT_W-1:0]                devch_timeout_o,
    output logic           [ QSTALL_W-1:0]                qstall_limit_o,    // QSTALL_LIMIT
    output logic                                          dly_tick_o,
    output logic                                          sys_rst_req_o,
    // Read word at word_i while sel_i (zero where no register is mapped and while not selected;
    // the interrupt registers of the bank of ns_i) and the interrupt lines
    output logic           [   DATA_W-1:0]                rd_word_o,
    output logic                                          irq_s_o,
    output logic                                          irq_ns_o
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_regs_glb: NUM_PD out of range");
  end
  if (NUM_RST < 1 || NUM_RST > MAX_RST) begin : g_chk_num_rst
    $error("arp_regs_glb: NUM_RST out of range");
  end
  if (NUM_WAKE < 1 || NUM_WAKE > MAX_WAKE) begin : g_chk_num_wake
    $error("arp_regs_glb: NUM_WAKE out of range");
  end
  if (NUM_CLUSTER < 1 || NUM_CLUSTER > MAX_CLUSTER || NUM_CLUSTER > INST_W) begin : g_chk_num_cl
    $error("arp_regs_glb: NUM_CLUSTER out of range");
  end
  if (GLB_WORDS != 32) begin : g_chk_glb_words
    $error("arp_regs_glb: GLB_WORDS must match the register map's address decode");
  end

  // Word indices (byte offset / 4)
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
  localparam logic [4:0] GW_DEVCH_TIMEOUT = REG_DEVCH_TIMEOUT[6:2];
  localparam logic [4:0] GW_PD_DEVCH_TO = REG_PD_DEVCH_TO[6:2];
  localparam logic [4:0] GW_PD_FCLR_DONE = REG_PD_FCLR_DONE[6:2];
  localparam logic [4:0] GW_PD_FCLR_FAIL = REG_PD_FCLR_FAIL[6:2];
  localparam logic [4:0] GW_QSTALL_LIMIT = REG_QSTALL_LIMIT[6:2];
  localparam logic [4:0] GW_PD_QOVF = REG_PD_QOVF[6:2];

  // INRUSH_STATUS and DEP_STATUS field positions
  localparam int unsigned INRUSH_ST_CFG_ERR = 16;
  localparam int unsigned DEP_ST_BUSY = 0;
  localparam int unsigned DEP_ST_REFUSED = 1;

  // Reset values
  localparam logic [BUDGET_W-1:0] INRUSH_BUDGET_RST = 10'h3FF;
  localparam logic [AGE_W-1:0] INRUSH_AGE_RST = 8'h40;
  localparam logic [TIMEOUT_W-1:0] ACK_TIMEOUT_RST = 16'h1000;

  logic [   DATA_W-1:0]             w1c_mask;  // bits a W1C write clears (low bits used)
  // Words of the block (zero where no register is mapped): the byte-lane merges and the read
  // select take them inside this file, where their constant bits are seen
  logic [GLB_WORDS-1:0][DATA_W-1:0] word;

  always_comb begin : p_w1c_mask
    w1c_mask = wdata_i & {{8{strb_i[3]}}, {8{strb_i[2]}}, {8{strb_i[1]}}, {8{strb_i[0]}}};
  end

  // ----------------------------------------------------------------------------------------------
  // Interrupts: one pending bit per source and instance (arp_irq), two banks and two lines
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned IW = IRQ_INST_W;
  localparam logic [NUM_IRQ-1:0][IW-1:0] IRQ_INST_ALL = arp_irq_inst_mask(
      NUM_PD, NUM_PLL, NUM_DVFS, NUM_CLUSTER, NUM_WKUP_CMP
  );
  // Pending bits are stored only for the sources served (IRQ_IMPL): the others' ranges are not
  // served, so their events are tied off and their bits would stay zero
  localparam logic [NUM_IRQ-1:0][IW-1:0] IRQ_INST_MASK = arp_irq_impl_mask(IRQ_INST_ALL);

  logic [NUM_IRQ-1:0][IW-1:0] irq_evt;  // event pulses, by source and instance
  logic [NUM_IRQ-1:0][IW-1:0] irq_ns;  // attribute of each instance, in effect
  logic [NUM_IRQ-1:0][IW-1:0] irq_ns_next;  // and at the end of this cycle
  logic [NUM_IRQ-1:0]         irq_clr_s;
  logic [NUM_IRQ-1:0]         irq_clr_ns;
  logic                       irq_en_s_we;
  logic                       irq_en_ns_we;
  logic [NUM_IRQ-1:0]         irq_en_new;
  logic [NUM_IRQ-1:0]         irq_raw_s;
  logic [NUM_IRQ-1:0]         irq_raw_ns;
  logic [NUM_IRQ-1:0]         irq_en_s;
  logic [NUM_IRQ-1:0]         irq_en_ns;
  logic [NUM_IRQ-1:0]         irq_status_s;
  logic [NUM_IRQ-1:0]         irq_status_ns;
  logic [NUM_IRQ-1:0]         irq_raw_bank;  // the bank of the command in the execute stage
  logic [NUM_IRQ-1:0]         irq_en_bank;
  logic [NUM_IRQ-1:0]         irq_status_bank;
  logic [ NUM_PD-1:0]         evt_done;
  logic [ NUM_PD-1:0]         evt_denied;
  logic [ NUM_PD-1:0]         evt_fault;
  logic [ NUM_PD-1:0]         evt_wake;
  logic [ NUM_PD-1:0]         evt_fclr_done;
  logic [ NUM_PD-1:0]         evt_fclr_fail;

  always_comb begin : p_evt_split
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      evt_done[d]   = pd_evt_i[d].done;
      evt_denied[d] = pd_evt_i[d].denied;
      evt_fault[d]  = pd_evt_i[d].fault;
      evt_wake[d]   = pd_evt_i[d].wake;
    end
  end

  always_comb begin : p_evt_split_fclr
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      evt_fclr_done[d] = pd_evt_i[d].fclr_done;
      evt_fclr_fail[d] = pd_evt_i[d].fclr_fail;
    end
  end

  // Events by instance: per power domain; PLL range evt[p] for PLL p, DVFS range evt[k] for DVFS
  // domain k, cluster range evt[c] for cluster c; the secure-only sources have one instance
  // (bit 0): thermal range evt[3:0] (warm, hot, critical, sensor failure) and the security
  // range's violation event
  always_comb begin : p_irq_sources
    irq_evt                     = '0;
    irq_evt[IRQ_DONE]           = IW'(evt_done);
    irq_evt[IRQ_DENIED]         = IW'(evt_denied);
    irq_evt[IRQ_FAULT]          = IW'(evt_fault);
    irq_evt[IRQ_DEP_ERR][0]     = dep_rsp_i.done && dep_rsp_i.error;
    irq_evt[IRQ_INRUSH_CFG][0]  = inrush_cfg_err_i;
    irq_evt[IRQ_WAKE]           = IW'(evt_wake);
    irq_evt[IRQ_PLL]            = IW'(sub_evt_i[RANGE_PLL][NUM_PLL-1:0]);
    irq_evt[IRQ_DVFS]           = IW'(sub_evt_i[RANGE_DVFS][NUM_DVFS-1:0]);
    irq_evt[IRQ_THERM_WARN][0]  = sub_evt_i[RANGE_THERM][0];
    irq_evt[IRQ_THERM_HOT][0]   = sub_evt_i[RANGE_THERM][1];
    irq_evt[IRQ_THERM_CRIT][0]  = sub_evt_i[RANGE_THERM][2];
    irq_evt[IRQ_SENSOR_FAIL][0] = sub_evt_i[RANGE_THERM][3];
    irq_evt[IRQ_DEVCH_TO]       = IW'(devch_to_i);
    irq_evt[IRQ_FCLR_DONE]      = IW'(evt_fclr_done);
    irq_evt[IRQ_FCLR_FAIL]      = IW'(evt_fclr_fail);
    irq_evt[IRQ_SEC_VIOL][0]    = sub_evt_i[RANGE_SEC][SEC_EVT_VIOL];
    // Cluster range evt[c] for cluster c
    irq_evt[IRQ_CLUSTER]        = IW'(sub_evt_i[RANGE_CLUSTER][NUM_CLUSTER-1:0]);
    // AVS and governor ranges evt[k] for DVFS domain k
    irq_evt[IRQ_AVS]            = IW'(sub_evt_i[RANGE_AVS][NUM_DVFS-1:0]);
    irq_evt[IRQ_GOV]            = IW'(sub_evt_i[RANGE_GOV][NUM_DVFS-1:0]);
    // Second energy range evt[k] for DVFS domain k
    irq_evt[IRQ_ENERGY]         = IW'(sub_evt_i[RANGE_ENERGY2][NUM_DVFS-1:0]);
    // Wake-up timer: event bit j, comparator j
    irq_evt[IRQ_WKUP]           = IW'(sub_evt_i[RANGE_WKUP][NUM_WKUP_CMP-1:0]);
    // System power-state range: one secure instance
    irq_evt[IRQ_SYS][0]         = sub_evt_i[RANGE_SYS][SYS_EVT_SRC];
    // Debug range evt[d] for power domain d
    irq_evt[IRQ_DBG]            = IW'(sub_evt_i[RANGE_DBG][NUM_PD-1:0]);
    // Full-queue stall bound: a request of power domain d dropped
    irq_evt[IRQ_QOVF]           = IW'(qovf_i);
    // Clock monitor range evt[m]: PLL m's monitor (m < NUM_PLL), the reference clock's (NUM_PLL)
    irq_evt[IRQ_CLKMON]         = IW'(sub_evt_i[RANGE_CLKMON][NUM_PLL:0]);
  end

  // Attribute of each instance: the power domain, PLL or DVFS domain it is, or the attribute its
  // unit range reports (a cluster: its cluster domain's); secure-only sources stay secure (zero)
  always_comb begin : p_irq_attr
    irq_ns      = '0;
    irq_ns_next = '0;
    for (int unsigned k = 0; k < NUM_IRQ; k++) begin
      unique case (arp_irq_res(
          k
      ))
        IRQ_RES_PD: begin
          irq_ns[k]      = IW'(attr_i.pd_ns[NUM_PD-1:0]);
          irq_ns_next[k] = IW'(attr_next_i.pd_ns[NUM_PD-1:0]);
        end
        IRQ_RES_PLL: begin
          irq_ns[k]      = IW'(attr_i.pll_ns[NUM_PLL-1:0]);
          irq_ns_next[k] = IW'(attr_next_i.pll_ns[NUM_PLL-1:0]);
        end
        IRQ_RES_DVFS: begin
          irq_ns[k]      = IW'(attr_i.dvfs_ns[NUM_DVFS-1:0]);
          irq_ns_next[k] = IW'(attr_next_i.dvfs_ns[NUM_DVFS-1:0]);
        end
        // The unit range's reported attributes, of the instances that exist
        IRQ_RES_INST: begin
          irq_ns[k]      = IW'(range_ns_i[arp_irq_inst_range(k)]) & IRQ_INST_MASK[k];
          irq_ns_next[k] = IW'(range_ns_next_i[arp_irq_inst_range(k)]) & IRQ_INST_MASK[k];
        end
        default: begin
          irq_ns[k]      = '0;
          irq_ns_next[k] = '0;
        end
      endcase
    end
  end

  // Writes reach the bank of the command's world; the non-secure bank holds only the sources
  // that have instances (IRQ_NS_SOURCES)
  always_comb begin : p_irq_writes
    irq_clr_s  = '0;
    irq_clr_ns = '0;
    if (wr_i && (word_i == GW_IRQ_RAW)) begin
      if (ns_i) irq_clr_ns = w1c_mask[NUM_IRQ-1:0] & IRQ_NS_SOURCES[NUM_IRQ-1:0];
      else irq_clr_s = w1c_mask[NUM_IRQ-1:0];
    end
    irq_en_s_we  = wr_i && (word_i == GW_IRQ_EN) && !ns_i;
    irq_en_ns_we = wr_i && (word_i == GW_IRQ_EN) && ns_i;
    irq_en_new   = NUM_IRQ'(arp_wmerge(DATA_W'(irq_en_bank), wdata_i, strb_i)) & IRQ_IMPL;
  end

  arp_irq #(
      .NUM_SRC  (NUM_IRQ),
      .INST_W   (IW),
      .INST_MASK(IRQ_INST_MASK),
      .NS_SRC   (IRQ_NS_SOURCES[NUM_IRQ-1:0]),
      .SRC_IMPL (IRQ_IMPL)
  ) u_irq (
      .aon_clk_i  (aon_clk_i),
      .aon_rst_ni (aon_rst_ni),
      .evt_i      (irq_evt),
      .ns_i       (irq_ns),
      .ns_next_i  (irq_ns_next),
      .clr_s_i    (irq_clr_s),
      .clr_ns_i   (irq_clr_ns),
      .en_s_we_i  (irq_en_s_we),
      .en_ns_we_i (irq_en_ns_we),
      .en_i       (irq_en_new),
      .raw_s_o    (irq_raw_s),
      .raw_ns_o   (irq_raw_ns),
      .en_s_o     (irq_en_s),
      .en_ns_o    (irq_en_ns),
      .status_s_o (irq_status_s),
      .status_ns_o(irq_status_ns),
      .irq_s_o    (irq_s_o),
      .irq_ns_o   (irq_ns_o)
  );

  always_comb begin : p_irq_bank
    irq_raw_bank    = ns_i ? irq_raw_ns : irq_raw_s;
    irq_en_bank     = ns_i ? irq_en_ns : irq_en_s;
    irq_status_bank = ns_i ? irq_status_ns : irq_status_s;
  end

  // ----------------------------------------------------------------------------------------------
  // Per-domain event registers: W1C, a hardware set wins over a same-cycle clear
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0] pd_done_q;
  logic [NUM_PD-1:0] pd_done_d;
  logic [NUM_PD-1:0] pd_deny_q;
  logic [NUM_PD-1:0] pd_deny_d;
  logic [NUM_PD-1:0] pd_fault_q;
  logic [NUM_PD-1:0] pd_fault_d;
  logic [NUM_PD-1:0] pd_wake_evt_q;
  logic [NUM_PD-1:0] pd_wake_evt_d;
  logic [NUM_PD-1:0] pd_devch_to_q;
  logic [NUM_PD-1:0] pd_devch_to_d;

  always_comb begin : p_pd_evt_next
    logic [NUM_PD-1:0] clr_done;
    logic [NUM_PD-1:0] clr_deny;
    logic [NUM_PD-1:0] clr_fault;
    logic [NUM_PD-1:0] clr_wake;
    logic [NUM_PD-1:0] clr_to;
    clr_done      = (wr_i && (word_i == GW_PD_DONE)) ? w1c_mask[NUM_PD-1:0] : '0;
    clr_deny      = (wr_i && (word_i == GW_PD_DENY)) ? w1c_mask[NUM_PD-1:0] : '0;
    clr_fault     = (wr_i && (word_i == GW_PD_FAULT)) ? w1c_mask[NUM_PD-1:0] : '0;
    clr_wake      = (wr_i && (word_i == GW_PD_WAKE)) ? w1c_mask[NUM_PD-1:0] : '0;
    clr_to        = (wr_i && (word_i == GW_PD_DEVCH_TO)) ? w1c_mask[NUM_PD-1:0] : '0;
    pd_done_d     = (pd_done_q & ~clr_done) | evt_done;
    pd_deny_d     = (pd_deny_q & ~clr_deny) | evt_denied;
    pd_fault_d    = (pd_fault_q & ~clr_fault) | evt_fault;
    pd_wake_evt_d = (pd_wake_evt_q & ~clr_wake) | evt_wake;
    pd_devch_to_d = (pd_devch_to_q & ~clr_to) | devch_to_i;
  end

  // ----------------------------------------------------------------------------------------------
  // Configuration registers: each loaded by its own write
  // ----------------------------------------------------------------------------------------------
  logic [  BUDGET_W-1:0] inrush_budget_q;
  logic [     AGE_W-1:0] inrush_age_q;
  logic [ TIMEOUT_W-1:0] ack_timeout_q;
  logic [ TIMEOUT_W-1:0] devch_timeout_q;
  logic [PRESCALE_W-1:0] dly_prescale_q;
  logic                  budget_we;
  logic                  age_we;
  logic                  timeout_we;
  logic                  devch_to_we;
  logic                  prescale_we;
  logic [  BUDGET_W-1:0] budget_m;
  logic [     AGE_W-1:0] age_m;
  logic [ TIMEOUT_W-1:0] timeout_m;
  logic [ TIMEOUT_W-1:0] devch_to_m;
  logic [PRESCALE_W-1:0] prescale_m;
  logic                  dep_refused_q;
  logic                  dep_refused_d;
  logic                  sys_rst_q;
  logic                  sys_rst_d;

  always_comb begin : p_glb_cfg_next
    budget_we   = wr_i && (word_i == GW_INRUSH_BUDGET);
    age_we      = wr_i && (word_i == GW_INRUSH_AGE);
    timeout_we  = wr_i && (word_i == GW_ACK_TIMEOUT);
    devch_to_we = wr_i && (word_i == GW_DEVCH_TIMEOUT);
    prescale_we = wr_i && (word_i == GW_DLY_PRESCALE);
    budget_m    = BUDGET_W'(arp_wmerge(word[GW_INRUSH_BUDGET], wdata_i, strb_i));
    age_m       = AGE_W'(arp_wmerge(word[GW_INRUSH_AGE], wdata_i, strb_i));
    timeout_m   = TIMEOUT_W'(arp_wmerge(word[GW_ACK_TIMEOUT], wdata_i, strb_i));
    devch_to_m  = TIMEOUT_W'(arp_wmerge(word[GW_DEVCH_TIMEOUT], wdata_i, strb_i));
    prescale_m  = PRESCALE_W'(arp_wmerge(word[GW_DLY_PRESCALE], wdata_i, strb_i));
  end

  // Last dependency write refused: updated by every answer of the matrix
  always_comb begin : p_dep_status_next
    dep_refused_d = dep_rsp_i.done ? dep_rsp_i.error : dep_refused_q;
  end

  // Fault clear outcomes, W1C like the other per-domain event registers
  logic [NUM_PD-1:0] fclr_done_q;
  logic [NUM_PD-1:0] fclr_done_d;
  logic [NUM_PD-1:0] fclr_fail_q;
  logic [NUM_PD-1:0] fclr_fail_d;

  always_comb begin : p_fclr_next
    logic [NUM_PD-1:0] clr_fdone;
    logic [NUM_PD-1:0] clr_ffail;
    clr_fdone   = (wr_i && (word_i == GW_PD_FCLR_DONE)) ? w1c_mask[NUM_PD-1:0] : '0;
    clr_ffail   = (wr_i && (word_i == GW_PD_FCLR_FAIL)) ? w1c_mask[NUM_PD-1:0] : '0;
    fclr_done_d = (fclr_done_q & ~clr_fdone) | evt_fclr_done;
    fclr_fail_d = (fclr_fail_q & ~clr_ffail) | evt_fclr_fail;
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      fclr_done_q <= '0;
      fclr_fail_q <= '0;
    end else begin
      fclr_done_q <= fclr_done_d;
      fclr_fail_q <= fclr_fail_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Full-queue stall bound: QSTALL_LIMIT (to the dispatcher) and PD_QOVF (W1C, a drop of domain
  // d sets bit d with priority over a same-cycle clear)
  // ----------------------------------------------------------------------------------------------
  logic [QSTALL_W-1:0] qstall_limit_q;
  logic                qstall_limit_we;
  logic [QSTALL_W-1:0] qstall_limit_m;
  logic [  NUM_PD-1:0] pd_qovf_q;
  logic [  NUM_PD-1:0] pd_qovf_d;

  always_comb begin : p_qstall_next
    logic [NUM_PD-1:0] clr_qovf;
    qstall_limit_we = wr_i && (word_i == GW_QSTALL_LIMIT);
    qstall_limit_m  = QSTALL_W'(arp_wmerge(word[GW_QSTALL_LIMIT], wdata_i, strb_i));
    clr_qovf        = (wr_i && (word_i == GW_PD_QOVF)) ? w1c_mask[NUM_PD-1:0] : '0;
    pd_qovf_d       = (pd_qovf_q & ~clr_qovf) | qovf_i;
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      qstall_limit_q <= QSTALL_LIMIT_RST;
      pd_qovf_q      <= '0;
    end else begin
      if (qstall_limit_we) qstall_limit_q <= qstall_limit_m;
      pd_qovf_q <= pd_qovf_d;
    end
  end

  assign qstall_limit_o = qstall_limit_q;

  // Software system reset: the APB slave accepts only the key; checked again here
  always_comb begin : p_sys_rst_next
    sys_rst_d = wr_i && (word_i == GW_SYS_RST) && (wdata_i == SYS_RST_KEY);
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      pd_done_q     <= '0;
      pd_deny_q     <= '0;
      pd_fault_q    <= '0;
      pd_wake_evt_q <= '0;
      pd_devch_to_q <= '0;
      dep_refused_q <= 1'b0;
      sys_rst_q     <= 1'b0;
    end else begin
      pd_done_q     <= pd_done_d;
      pd_deny_q     <= pd_deny_d;
      pd_fault_q    <= pd_fault_d;
      pd_wake_evt_q <= pd_wake_evt_d;
      pd_devch_to_q <= pd_devch_to_d;
      dep_refused_q <= dep_refused_d;
      sys_rst_q     <= sys_rst_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      inrush_budget_q <= INRUSH_BUDGET_RST;
      inrush_age_q    <= INRUSH_AGE_RST;
      ack_timeout_q   <= ACK_TIMEOUT_RST;
      devch_timeout_q <= '0;
      dly_prescale_q  <= '0;
    end else begin
      if (budget_we) inrush_budget_q <= budget_m;
      if (age_we) inrush_age_q <= age_m;
      if (timeout_we) ack_timeout_q <= timeout_m;
      if (devch_to_we) devch_timeout_q <= devch_to_m;
      if (prescale_we) dly_prescale_q <= prescale_m;
    end
  end

  assign inrush_budget_o = inrush_budget_q;
  assign inrush_age_o    = inrush_age_q;
  assign ack_timeout_o   = ack_timeout_q;
  assign devch_timeout_o = devch_timeout_q;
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
        .q_o   (wake_sync_o[w])
    );
  end

  // ----------------------------------------------------------------------------------------------
  // Read words
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_glb_words
    word = '0;
    word[GW_ID] = ARP_ID_VALUE;
    word[GW_CONFIG0] = {8'(NUM_RST), 8'(NUM_CLK), 8'(NUM_SLOT), 8'(NUM_PD)};
    word[GW_CONFIG1] = {
      4'h0, 4'(QDEPTH), 8'(NUM_WAKE), 4'(NUM_BRIDGE), 4'(NUM_SENSOR), 4'(NUM_DVFS), 4'(NUM_PLL)
    };
    word[GW_IRQ_RAW] = DATA_W'(irq_raw_bank);
    word[GW_IRQ_EN] = DATA_W'(irq_en_bank);
    word[GW_IRQ_STATUS] = DATA_W'(irq_status_bank);
    word[GW_PD_DONE] = DATA_W'(pd_done_q);
    word[GW_PD_DENY] = DATA_W'(pd_deny_q);
    word[GW_PD_FAULT] = DATA_W'(pd_fault_q);
    word[GW_PD_WAKE] = DATA_W'(pd_wake_evt_q);
    word[GW_WAKE_IN] = DATA_W'(wake_sync_o);
    word[GW_INRUSH_BUDGET] = DATA_W'(inrush_budget_q);
    word[GW_INRUSH_AGE] = DATA_W'(inrush_age_q);
    // The sticky configuration-error flag is IRQ_RAW's INRUSH_CFG bit: set by the same pulse and
    // cleared by the same IRQ_RAW write
    word[GW_INRUSH_STATUS][BUDGET_W-1:0] = inrush_in_use_i;
    word[GW_INRUSH_STATUS][INRUSH_ST_CFG_ERR] = irq_raw_s[IRQ_INRUSH_CFG];
    word[GW_ACK_TIMEOUT] = DATA_W'(ack_timeout_q);
    word[GW_DLY_PRESCALE] = DATA_W'(dly_prescale_q);
    word[GW_DEP_STATUS][DEP_ST_BUSY] = dep_busy_i;
    word[GW_DEP_STATUS][DEP_ST_REFUSED] = dep_refused_q;
    word[GW_RST_REASON] = DATA_W'(rst_reason_i);
    word[GW_SYS_RST] = '0;  // command register: reads zero
    word[GW_RST_STATUS] = DATA_W'(rst_released_i);
    word[GW_DEVCH_TIMEOUT] = DATA_W'(devch_timeout_q);
    word[GW_PD_DEVCH_TO] = DATA_W'(pd_devch_to_q);
    word[GW_PD_FCLR_DONE] = DATA_W'(fclr_done_q);
    word[GW_PD_FCLR_FAIL] = DATA_W'(fclr_fail_q);
    word[GW_QSTALL_LIMIT] = DATA_W'(qstall_limit_q);
    word[GW_PD_QOVF] = DATA_W'(pd_qovf_q);
  end

  // Read select from the word offset
  assign rd_word_o = sel_i ? word[word_i] : '0;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_KNOWN(a_irq_known, {irq_s_o, irq_ns_o}, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_dly_tick_known, dly_tick_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_sys_rst_known, sys_rst_req_o, aon_clk_i, aon_rst_ni)
  // A device channel timeout pulse of a domain sets its PD_DEVCH_TO bit and IRQ_DEVCH_TO
  `ARP_ASSERT(a_devch_to_sets,
              |devch_to_i |=> ((pd_devch_to_q & $past(devch_to_i)) == $past(devch_to_i)
              ) && (irq_raw_s[IRQ_DEVCH_TO] || irq_raw_ns[IRQ_DEVCH_TO]), aon_clk_i, aon_rst_ni)

  // A fault clear outcome of a domain sets its per-domain bit and its interrupt source
  `ARP_ASSERT(a_fclr_sets, |{evt_fclr_done, evt_fclr_fail} |=> ((fclr_done_q & $past(evt_fclr_done)
                           ) == $past(evt_fclr_done)) && ((fclr_fail_q & $past(evt_fclr_fail)
                           ) == $past(evt_fclr_fail)), aon_clk_i, aon_rst_ni)

  // A request dropped at the stall bound sets its domain's PD_QOVF bit and IRQ_QOVF
  `ARP_ASSERT(a_qovf_sets, |qovf_i |=> ((pd_qovf_q & $past(qovf_i)) == $past(qovf_i)
                           ) && (irq_raw_s[IRQ_QOVF] || irq_raw_ns[IRQ_QOVF]), aon_clk_i,
              aon_rst_ni)

  // W1C registers are at most 32 bits wide, so the upper mask bits are unused in the smaller
  // configurations; the range event bits past those named have no interrupt (the ranges of the
  // next release connect theirs when they are served)
  logic unused_bits;
  assign unused_bits = ^{w1c_mask, sub_evt_i, attr_i, attr_next_i};

  // Instance attributes of ranges other than the cluster and timer ranges, and bits past their
  // configured instances, belong to no interrupt instance.
  logic unused_range_ns;
  assign unused_range_ns = ^{range_ns_i, range_ns_next_i};

endmodule
