// Arroyo-PMU register map.
// Function : byte addresses, field positions and the access class of every register, shared by the
//            APB4 slave (decode in apb_clk), the register block (aon_clk), the reference model and
//            the software header. The specification's register section is the readable form.
// Latency  : none (constants and constant functions only).
// Handshake: none.
package arp_reg_pkg;

  import arp_pkg::*;

  // ----------------------------------------------------------------------------------------------
  // Access classes (decided in apb_clk from the address alone)
  // ----------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RC_UNMAPPED = 3'd0,  // PSLVERR on any access
    RC_RW       = 3'd1,  // posted write, byte enables honoured
    RC_RO       = 3'd2,  // PSLVERR on write
    RC_W1C      = 3'd3,  // posted write, write one to clear
    RC_CMD      = 3'd4,  // posted command write, PSTRB must be 4'hF; reads return zero
    RC_CHECKED  = 3'd5   // checked write: waits for the aon response, which carries PSLVERR
  } arp_reg_class_e;

  // Epoch of the APB slave: advanced by an APB reset (presetn_i) that leaves a read or checked
  // write without its response. Commands carry it and responses return it, so that the slave
  // drops a response of an older epoch. Width: the commands that can be owed a response at once
  // (command FIFO, execute register, response register and response FIFO) are fewer than 2^5,
  // and the epoch advances at most once per such command, so it never wraps onto a live one
  // (the register block's microarchitecture gives the argument).
  localparam int unsigned REG_EPOCH_W = 5;

  // Command from the APB4 slave to the aon register block, through the asynchronous FIFO.
  typedef struct packed {
    logic [REG_EPOCH_W-1:0] epoch;
    logic                   ns;        // PPROT[1] of the transfer: non-secure access
    logic                   write;
    logic                   need_rsp;  // reads and checked writes wait for a response
    arp_reg_class_e         rclass;
    logic [APB_ADDR_W-1:0]  addr;
    logic [3:0]             strb;
    logic [DATA_W-1:0]      wdata;
  } arp_reg_cmd_t;

  // Response of a read or checked write, through the response FIFO.
  typedef struct packed {
    logic [REG_EPOCH_W-1:0] epoch;  // epoch of the command answered
    logic                   err;    // PSLVERR
    logic [DATA_W-1:0]      rdata;
  } arp_reg_rsp_t;

  localparam logic [31:0] ARP_ID_VALUE = 32'h4152_0100;  // identification, version 1.0

  // ----------------------------------------------------------------------------------------------
  // Global registers
  // ----------------------------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;  // RO
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG0 = 16'h0004;  // RO
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG1 = 16'h0008;  // RO
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_RAW = 16'h0010;  // W1C
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_EN = 16'h0014;  // RW
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0018;  // RO: RAW & EN
  localparam logic [APB_ADDR_W-1:0] REG_PD_DONE = 16'h0020;  // W1C, bit per domain
  localparam logic [APB_ADDR_W-1:0] REG_PD_DENY = 16'h0024;  // W1C, bit per domain
  localparam logic [APB_ADDR_W-1:0] REG_PD_FAULT = 16'h0028;  // W1C, bit per domain
  localparam logic [APB_ADDR_W-1:0] REG_PD_WAKE = 16'h002C;  // W1C, bit per domain
  localparam logic [APB_ADDR_W-1:0] REG_WAKE_IN = 16'h0030;  // RO, synchronized wake_i
  localparam logic [APB_ADDR_W-1:0] REG_INRUSH_BUDGET = 16'h0040;  // RW [9:0]
  localparam logic [APB_ADDR_W-1:0] REG_INRUSH_AGE = 16'h0044;  // RW [7:0]
  localparam logic [APB_ADDR_W-1:0] REG_INRUSH_STATUS = 16'h0048;  // RO
  localparam logic [APB_ADDR_W-1:0] REG_ACK_TIMEOUT = 16'h004C;  // RW [15:0]
  localparam logic [APB_ADDR_W-1:0] REG_DLY_PRESCALE = 16'h0050;  // RW [7:0]
  localparam logic [APB_ADDR_W-1:0] REG_DEP_STATUS = 16'h0054;  // RO
  localparam logic [APB_ADDR_W-1:0] REG_RST_REASON = 16'h0058;  // RO, reset by power-on only
  localparam logic [APB_ADDR_W-1:0] REG_SYS_RST = 16'h005C;  // CMD, key SYS_RST_KEY
  localparam logic [APB_ADDR_W-1:0] REG_RST_STATUS = 16'h0060;  // RO, bit per reset domain
  localparam logic [APB_ADDR_W-1:0] REG_DEVCH_TIMEOUT = 16'h0064;  // RW [15:0], 0 off
  localparam logic [APB_ADDR_W-1:0] REG_PD_DEVCH_TO = 16'h0068;  // W1C, bit per domain
  localparam logic [APB_ADDR_W-1:0] REG_PD_FCLR_DONE = 16'h0070;  // W1C, bit per domain
  localparam logic [APB_ADDR_W-1:0] REG_PD_FCLR_FAIL = 16'h0074;  // W1C, bit per domain
  localparam logic [APB_ADDR_W-1:0] REG_QSTALL_LIMIT = 16'h0078;  // RW, full-queue stall bound
  localparam logic [APB_ADDR_W-1:0] REG_PD_QOVF = 16'h007C;  // W1C, bit per domain
  // Full-queue stall bound: QSTALL_LIMIT [23:0], cycles a policy request may wait for room in a
  // full queue after its first execute cycle (0: dropped at once); reset 2^20 cycles
  localparam int unsigned QSTALL_W = 24;
  localparam logic [QSTALL_W-1:0] QSTALL_LIMIT_RST = 24'h10_0000;

  localparam logic [31:0] SYS_RST_KEY = 32'h5AFE_0001;

  // IRQ_RAW / IRQ_EN / IRQ_STATUS bits
  localparam int unsigned IRQ_DONE = 0;  // any PD_DONE bit set
  localparam int unsigned IRQ_DENIED = 1;  // any PD_DENY bit set
  localparam int unsigned IRQ_FAULT = 2;  // any PD_FAULT bit set
  localparam int unsigned IRQ_DEP_ERR = 3;  // a dependency write was refused
  localparam int unsigned IRQ_INRUSH_CFG = 4;  // a weight above the budget was granted alone
  localparam int unsigned IRQ_WAKE = 5;  // any PD_WAKE bit set
  localparam int unsigned IRQ_PLL = 6;  // any PLL_EVT bit set
  localparam int unsigned IRQ_DVFS = 7;  // any DVFS_EVT bit set
  localparam int unsigned IRQ_THERM_WARN = 8;  // a sensor entered or left warm
  localparam int unsigned IRQ_THERM_HOT = 9;  // a sensor entered or left hot
  localparam int unsigned IRQ_THERM_CRIT = 10;  // critical level, or an emergency step event
  localparam int unsigned IRQ_SENSOR_FAIL = 11;  // a sensor sample timed out
  localparam int unsigned IRQ_DEVCH_TO = 12;  // a device channel handshake passed its timeout
  localparam int unsigned IRQ_FCLR_DONE = 13;  // any PD_FCLR_DONE bit set
  localparam int unsigned IRQ_FCLR_FAIL = 14;  // any PD_FCLR_FAIL bit set
  localparam int unsigned IRQ_SEC_VIOL = 15;  // a violation of the security split
  localparam int unsigned IRQ_AVS = 16;  // any AVS_EVT bit set (event bit k: DVFS domain k)
  localparam int unsigned IRQ_GOV = 17;  // any GOV_EVT bit set (event bit k: DVFS domain k)
  localparam int unsigned IRQ_CLUSTER = 18;  // a CL_EVT bit set (cluster range event bit k)
  localparam int unsigned IRQ_ENERGY = 19;  // a budget decision set an EB_EVT bit
  localparam int unsigned IRQ_SYS = 20;  // a SYS_EVT bit set (system power-state controller)
  localparam int unsigned IRQ_WKUP = 21;  // a wake-up timer match (event bit j: comparator j)
  localparam int unsigned IRQ_DBG = 22;  // a DBG_EVT bit set (event bit d: power domain d)
  localparam int unsigned IRQ_QOVF = 23;  // any PD_QOVF bit set (a full-queue request dropped)
  localparam int unsigned IRQ_CLKMON = 24;  // a clock frequency monitor fault
  localparam int unsigned IRQ_TRACE = 25;  // trace buffer: trigger stop or stop when full
  localparam int unsigned NUM_IRQ = 26;
  // Sources served; the other bits are never set and IRQ_EN does not store them. A source of the
  // features after release 2.0 (23 to 25) sets its bit when its unit is served.
  localparam logic [NUM_IRQ-1:0] IRQ_IMPL = 26'h1FF_FFFF;

  // ----------------------------------------------------------------------------------------------
  // Per-domain registers: PD_BASE + d * PD_STRIDE + offset
  // ----------------------------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] PD_BASE = 16'h0800;
  localparam logic [APB_ADDR_W-1:0] PD_STRIDE = 16'h0040;
  localparam logic [5:0] PD_REQ = 6'h00;  // CMD  [2:0] mode, values above MODE_ON: PSLVERR
  localparam logic [5:0] PD_CTRL = 6'h04;  // RW
  localparam logic [5:0] PD_STATUS = 6'h08;  // RO
  localparam logic [5:0] PD_FAULT_CLR = 6'h0C;  // CMD  [0] 1: clear FAULT, drive to OFF
  localparam logic [5:0] PD_SLOT = 6'h10;  // RW   [2s+1:2s] arp_slot_e of slot s
  localparam logic [5:0] PD_WAKE_MASK = 6'h14;  // RW   bit per wake input
  localparam logic [5:0] PD_WEIGHT = 6'h18;  // RW   [7:0] logic, [15:8] RAM segment weight
  localparam logic [5:0] PD_DEP = 6'h1C;  // CHECKED, bit per parent domain
  localparam logic [5:0] PD_DLY0 = 6'h20;  // RW   delays of steps 0..3, a byte each
  localparam logic [5:0] PD_DLY1 = 6'h24;  // RW   steps 4..7
  localparam logic [5:0] PD_DLY2 = 6'h28;  // RW   steps 8..11
  localparam logic [5:0] PD_DLY3 = 6'h2C;  // RW   steps 12..15
  localparam logic [5:0] PD_TO_SLOT = 6'h30;  // W1C  [3:0] slot, [15:8] bridge slot timed out

  // PD_CTRL fields
  localparam int unsigned PD_CTRL_DYN_EN = 0;
  localparam int unsigned PD_CTRL_DIST_MODE = 1;
  localparam int unsigned PD_CTRL_LAT_CRIT = 2;
  localparam int unsigned PD_CTRL_ABORT_EN = 3;
  localparam int unsigned PD_CTRL_FLOOR_LSB = 4;  // [5:4]
  localparam int unsigned PD_CTRL_HYST_LSB = 16;  // [31:16]

  // PD_STATUS fields
  localparam int unsigned PD_ST_CUR_LSB = 0;  // [1:0]  settled mode
  localparam int unsigned PD_ST_TGT_LSB = 2;  // [3:2]  effective target
  localparam int unsigned PD_ST_BUSY = 4;
  localparam int unsigned PD_ST_FAULT = 5;
  localparam int unsigned PD_ST_RESULT_LSB = 6;  // [7:6]  arp_result_e of the last request
  localparam int unsigned PD_ST_QLEVEL_LSB = 8;  // [11:8] queue level
  localparam int unsigned PD_ST_CLK_IDLE = 12;
  localparam int unsigned PD_ST_RAISE = 13;
  localparam int unsigned PD_ST_PARENTS_RDY = 14;
  localparam int unsigned PD_ST_RESULT_HI = 15;  // arp_result_e bit 2 (ABORTED)
  localparam int unsigned PD_ST_FSTEP_LSB = 16;  // [19:16] arp_step_e that timed out
  localparam int unsigned PD_ST_FCODE_LSB = 20;  // [22:20] arp_fault_e
  localparam int unsigned PD_ST_ABORT_LSB = 24;  // [26:24] arp_abort_stage_e of the last ABORTED

  // ----------------------------------------------------------------------------------------------
  // Per-clock registers: CLK_BASE + c * CLK_STRIDE + offset
  // ----------------------------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] CLK_BASE = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] CLK_STRIDE = 16'h0008;
  localparam logic [2:0] CLK_CFG = 3'h0;  // RW  arp_clk_cfg_t: [3:0] src [7:4] div_m1
                                          //     [8] autogate_en [23:16] hyst
  localparam logic [2:0] CLK_STATUS = 3'h4;  // RO  [0] gate_open [1] qreqn [2] cfg_busy
                                             //     [7:4] src in use [11:8] div_m1 in use
  localparam int unsigned CLK_CFG_SRC_LSB = 0;
  localparam int unsigned CLK_CFG_DIV_LSB = 4;
  localparam int unsigned CLK_CFG_AUTOGATE = 8;
  localparam int unsigned CLK_CFG_HYST_LSB = 16;

  // ----------------------------------------------------------------------------------------------
  // Per reset domain registers: RST_BASE + r * 4
  // ----------------------------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] RST_BASE = 16'h1400;
  localparam logic [APB_ADDR_W-1:0] RST_STRIDE = 16'h0004;
  // RST_CFG: RW [2:0] stage, [8] sw_assert; RO [16] released (acknowledged in its target clock)
  localparam int unsigned RST_CFG_STAGE_LSB = 0;
  localparam int unsigned RST_CFG_SW_ASSERT = 8;
  localparam int unsigned RST_CFG_RELEASED = 16;

  // ----------------------------------------------------------------------------------------------
  // Unit ranges: 1 KiB each (SUB_ADDR_W offsets), range r at UNIT_BASE + r * UNIT_STRIDE. The
  // range index is the address bits above SUB_ADDR_W less UNIT_BASE's, so it decodes with one
  // comparator per range.
  // ----------------------------------------------------------------------------------------------
  localparam int unsigned RANGE_PLL = 0;  // PLL manager
  localparam int unsigned RANGE_DVFS = 1;  // DVFS controllers
  localparam int unsigned RANGE_THERM = 2;  // thermal manager
  localparam int unsigned RANGE_SEC = 3;  // security attributes and violation status
  localparam int unsigned RANGE_AVS = 4;  // adaptive voltage scaling
  localparam int unsigned RANGE_GOV = 5;  // DVFS governors
  localparam int unsigned RANGE_CLUSTER = 6;  // cluster idle units
  localparam int unsigned RANGE_ENERGY = 7;  // energy counters and budget throttling
  localparam int unsigned RANGE_ENERGY2 = 8;  // second energy range
  localparam int unsigned RANGE_SYS = 9;  // system power-state controller
  localparam int unsigned RANGE_WKUP = 10;  // wake-up timer
  localparam int unsigned RANGE_DBG = 11;  // debug power requests
  localparam int unsigned RANGE_STATS = 12;  // statistics unit
  localparam int unsigned RANGE_TRACE = 13;  // transition trace buffer
  localparam int unsigned RANGE_CLKMON = 14;  // clock frequency monitors
  localparam int unsigned NUM_RANGE = 15;
  localparam int unsigned RANGE_IDX_W = APB_ADDR_W - SUB_ADDR_W;

  localparam logic [APB_ADDR_W-1:0] UNIT_BASE = 16'h2000;
  localparam logic [APB_ADDR_W-1:0] UNIT_STRIDE = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] PLL_BASE = 16'h2000;
  localparam logic [APB_ADDR_W-1:0] DVFS_BASE = 16'h2400;
  localparam logic [APB_ADDR_W-1:0] THERMAL_BASE = 16'h2800;
  localparam logic [APB_ADDR_W-1:0] SEC_BASE = 16'h2C00;
  localparam logic [APB_ADDR_W-1:0] AVS_BASE = 16'h3000;
  localparam logic [APB_ADDR_W-1:0] GOV_BASE = 16'h3400;
  localparam logic [APB_ADDR_W-1:0] CLUSTER_BASE = 16'h3800;
  localparam logic [APB_ADDR_W-1:0] ENERGY_BASE = 16'h3C00;
  localparam logic [APB_ADDR_W-1:0] ENERGY2_BASE = 16'h4000;
  localparam logic [APB_ADDR_W-1:0] SYS_BASE = 16'h4400;
  localparam logic [APB_ADDR_W-1:0] WKUP_BASE = 16'h4800;
  localparam logic [APB_ADDR_W-1:0] DBG_BASE = 16'h4C00;
  localparam logic [APB_ADDR_W-1:0] STATS_BASE = 16'h5000;
  localparam logic [APB_ADDR_W-1:0] TRACE_BASE = 16'h5400;
  localparam logic [APB_ADDR_W-1:0] CLKMON_BASE = 16'h5800;

  // Unit ranges served, bit per range (RANGE_*). A range whose bit is clear decodes UNMAPPED as a
  // whole; a unit sets its bit and adds its class function to arp_unit_class. Ranges 0 to 11 are
  // served; the statistics, trace and clock monitor ranges (12 to 14) set their bits when their
  // units are served.
  localparam logic [NUM_RANGE-1:0] REG_RANGES_MAPPED = 15'b100_1111_1111_1111;

  // Address bits above SUB_ADDR_W of range r
  function automatic logic [RANGE_IDX_W-1:0] arp_range_hi(int unsigned r);
    return RANGE_IDX_W'((UNIT_BASE + APB_ADDR_W'(r) * UNIT_STRIDE) >> SUB_ADDR_W);
  endfunction

  // Configuration sizes the address decode needs (from the top parameters). A unit range of the
  // next release adds the sizes its class function takes.
  typedef struct packed {
    int unsigned num_pd;
    int unsigned num_clk;
    int unsigned num_rst;
    int unsigned num_pll;
    int unsigned num_dvfs;
    int unsigned num_opp;
    int unsigned num_sensor;
    int unsigned num_cluster;
    int unsigned num_rosc;     // ring-oscillator monitors per DVFS domain (AVS range)
    int unsigned num_wkup;     // wake-up timer comparators (timer range)
    int unsigned num_sys_row;  // rows of the system state table (system range)
  } arp_reg_cfg_t;

  // PLL range. Globals, then PLL p at PLL_P_BASE + p * PLL_P_STRIDE.
  localparam logic [SUB_ADDR_W-1:0] PLL_TIMING = 10'h000;  // RW  arp_pll_timing_t
  localparam logic [SUB_ADDR_W-1:0] PLL_EVT = 10'h004;  // W1C [7:0] locked [15:8] loss [23:16] err
  localparam logic [SUB_ADDR_W-1:0] PLL_P_BASE = 10'h080;
  localparam logic [SUB_ADDR_W-1:0] PLL_P_STRIDE = 10'h010;
  localparam logic [3:0] PLL_CTRL = 4'h0;  // RW  [0] enable, [15:8] setting code
  localparam logic [3:0] PLL_STATUS = 4'h4;  // RO  arp_pll_sts_t
  localparam logic [3:0] PLL_CMD = 4'h8;  // CMD [0] 1: clear the lock-loss count
  localparam logic [31:0] PLL_TIMING_RST = 32'h4210_0400;  // filter 4, 2 retries, off 16, 1024
  localparam int unsigned PLL_EVT_LOCKED_LSB = 0;
  localparam int unsigned PLL_EVT_LOSS_LSB = 8;
  localparam int unsigned PLL_EVT_ERR_LSB = 16;

  // DVFS range: DVFS domain k at DVFS_K_STRIDE * k.
  localparam logic [SUB_ADDR_W-1:0] DVFS_K_STRIDE = 10'h100;
  localparam logic [7:0] DVFS_REQ = 8'h00;  // CMD [3:0] requested OPP; >= NUM_OPP: PSLVERR
  localparam logic [7:0] DVFS_TIMING = 8'h04;  // RW  arp_dvfs_timing_t
  localparam logic [7:0] DVFS_STATUS = 8'h08;  // RO  arp_dvfs_sts_t
  localparam logic [7:0] DVFS_EVT = 8'h0C;  // W1C [0] done, [1] fault, [2] throttle started
  localparam logic [7:0] DVFS_CMD = 8'h10;  // CMD [0] 1: clear FAULT
  localparam logic [7:0] DVFS_DROOP = 8'h14;  // RW  [0] throttle enable, [31:16] hold cycles
  localparam logic [7:0] DVFS_DROOP_CNT = 8'h18;  // RO  throttles started, saturating
  localparam logic [7:0] DVFS_OPP0 = 8'h40;  // RW  OPP_i at 0x40 + 4 i (i < 16): arp_opp_t
  localparam logic [31:0] DVFS_TIMING_RST = 32'h0100_0010;  // timeout 256, settle 16
  localparam logic [31:0] DVFS_DROOP_RST = 32'h0040_0000;  // disabled, hold 64 cycles

  // Thermal range. Globals, then sensor s at TS_S_BASE + s * TS_S_STRIDE.
  localparam logic [SUB_ADDR_W-1:0] TH_CTRL = 10'h000;  // RW  [7:0] enable, [10:8] average k
  localparam logic [SUB_ADDR_W-1:0] TH_PERIOD = 10'h004;  // RW  [15:0] period, [31:16] timeout
  localparam logic [SUB_ADDR_W-1:0] TH_EMG_MASK = 10'h008;  // RW  bit per power domain
  localparam logic [SUB_ADDR_W-1:0] TH_EMG_TIMING = 10'h00C;  // RW  [15:0] trip timeout x16,
                                                              //     [31:16] deny retry interval
  localparam logic [SUB_ADDR_W-1:0] TH_TRIG = 10'h010;  // CMD key TH_TRIG_KEY: start emergency
  localparam logic [SUB_ADDR_W-1:0] TH_STATUS = 10'h014;  // RO
  localparam logic [SUB_ADDR_W-1:0] TH_EVT0 = 10'h018;  // W1C warm/hot enter/leave per sensor
  localparam logic [SUB_ADDR_W-1:0] TH_EVT1 = 10'h01C;  // W1C critical, failed, emergency steps
  localparam logic [SUB_ADDR_W-1:0] TH_MAP = 10'h020;  // RW  [4s+k] sensor s caps DVFS domain k
  localparam logic [SUB_ADDR_W-1:0] TH_CAP = 10'h024;  // RW  [8k+3:8k] warm cap, [8k+7:8k+4] hot
  localparam logic [SUB_ADDR_W-1:0] TS_S_BASE = 10'h080;
  localparam logic [SUB_ADDR_W-1:0] TS_S_STRIDE = 10'h010;
  localparam logic [3:0] TS_THR = 4'h0;  // RW  [9:0] warm, [25:16] hot threshold
  localparam logic [3:0] TS_CRIT = 4'h4;  // RW  [9:0] critical threshold
  localparam logic [3:0] TS_HYST = 4'h8;  // RW  [7:0] warm, [15:8] hot, [23:16] critical band
  localparam logic [3:0] TS_STATUS = 4'hC;  // RO  arp_ts_sts_t: [9:0] average, [11:10] level,
                                            //     [12] failed, [13] valid
  localparam logic [31:0] TH_TRIG_KEY = 32'h5AFE_0002;
  localparam logic [31:0] TH_PERIOD_RST = 32'h0100_0040;  // timeout 256, period 64
  localparam logic [31:0] TH_EMG_TIMING_RST = 32'h0040_0400;  // retry 64, trip timeout 16384
  localparam logic [31:0] TS_THR_RST = 32'h0320_02BC;  // hot 800, warm 700
  localparam logic [31:0] TS_CRIT_RST = 32'h0000_0384;  // critical 900
  localparam logic [31:0] TS_HYST_RST = 32'h0010_1010;  // 16 each

  // Cluster range: cluster k at CL_K_STRIDE * k (k < NUM_CLUSTER), offsets below.
  localparam logic [SUB_ADDR_W-1:0] CL_K_STRIDE = 10'h020;
  localparam logic [4:0] CL_CTRL = 5'h00;  // RW  [0] enable, [5:4] idle mode, [12:8] domain
  localparam logic [4:0] CL_MEMBERS = 5'h04;  // RW  bit per member domain
  localparam logic [4:0] CL_HYST = 5'h08;  // RW  [23:0] residency hysteresis
  localparam logic [4:0] CL_STATUS = 5'h0C;  // RO  arp_cl_sts_t fields below
  localparam logic [4:0] CL_MDOWN = 5'h10;  // RO  bit per member: down
  localparam logic [4:0] CL_COUNT = 5'h14;  // RO  [15:0] down entries, [31:16] aborts
  localparam logic [4:0] CL_EVT = 5'h18;  // W1C [0] down, [1] abort, [2] configuration error
  localparam logic [4:0] CL_CMD = 5'h1C;  // CMD [0] 1: clear CL_COUNT
  localparam int unsigned CL_CTRL_EN = 0;
  localparam int unsigned CL_CTRL_MODE_LSB = 4;  // [5:4]
  localparam int unsigned CL_CTRL_DOM_LSB = 8;  // [12:8]
  localparam int unsigned CL_STS_STATE_LSB = 0;  // [1:0] arp_cl_state_e
  localparam int unsigned CL_STS_MDOWN = 2;  // every member down
  localparam int unsigned CL_STS_CDOWN = 3;  // cluster domain settled below ON
  localparam int unsigned CL_STS_ERR = 4;  // configuration error
  localparam int unsigned CL_STS_CAUSE_LSB = 8;  // [12:8] arp_cl_err_t
  localparam int unsigned CL_COUNT_ABORT_LSB = 16;
  localparam int unsigned CL_EVT_DOWN = 0;
  localparam int unsigned CL_EVT_ABORT = 1;
  localparam int unsigned CL_EVT_CFG_ERR = 2;

  // AVS range: DVFS domain k at AVS_K_STRIDE * k (as the DVFS range). Monitor m at
  // AVS_CNT0 + 4 m, point i at AVS_TGT0 / AVS_VLIM0 / AVS_OFS0 + 4 i.
  localparam logic [SUB_ADDR_W-1:0] AVS_K_STRIDE = 10'h100;
  localparam logic [7:0] AVS_CTRL = 8'h00;  // RW  [0] enable, [5:4] up step, [15:8] monitors
  localparam logic [7:0] AVS_TIMING = 8'h04;  // RW  arp_avs_timing_t
  localparam logic [7:0] AVS_STATUS = 8'h08;  // RO  arp_avs_sts_t
  localparam logic [7:0] AVS_EVT = 8'h0C;  // W1C [0] limit, [1] timeout, [2] bound, [3] none
  localparam logic [7:0] AVS_CNT0 = 8'h10;  // RO  arp_avs_cnt_t of monitor m (m < 4)
  localparam logic [7:0] AVS_TGT0 = 8'h40;  // RW  [15:0] target count, [31:16] band
  localparam logic [7:0] AVS_VLIM0 = 8'h80;  // RW  [7:0] vmin, [15:8] vmax
  localparam logic [7:0] AVS_OFS0 = 8'hC0;  // RW  [8:0] learned offset (two's complement)
  localparam logic [31:0] AVS_TIMING_RST = 32'h0100_0040;  // timeout 256, period 64 x 16
  localparam logic [31:0] AVS_TGT_RST = 32'hFFFF_0000;  // band 0xFFFF, target 0: no step
  localparam logic [31:0] AVS_VLIM_RST = 32'h0000_FF00;  // vmax 0xFF, vmin 0
  localparam int unsigned AVS_EVT_LIMIT = 0;
  localparam int unsigned AVS_EVT_TIMEOUT = 1;
  localparam int unsigned AVS_EVT_BOUND = 2;
  localparam int unsigned AVS_EVT_NONE = 3;
  localparam int unsigned AVS_CTRL_STEP_LSB = 4;  // AVS_CTRL [5:4] up step
  localparam int unsigned AVS_CTRL_MEN_LSB = 8;  // AVS_CTRL [15:8] monitor enable, bit 8 + m
  localparam int unsigned AVS_CNT_FAILED = 18;  // AVS_CNT_m [18] failed

  // Governor range: DVFS domain k at GOV_K_STRIDE * k.
  localparam logic [SUB_ADDR_W-1:0] GOV_K_STRIDE = 10'h100;
  localparam logic [7:0] GOV_CTRL = 8'h00;  // RW  [0] en, [1] sel, [2] jump, [7:4] window exp
  localparam logic [7:0] GOV_THR = 8'h04;  // RW  [8:0] up, [24:16] down threshold
  localparam logic [7:0] GOV_HYST = 8'h08;  // RW  [7:0] up windows, [15:8] down windows
  localparam logic [7:0] GOV_PTS = 8'h0C;  // RW  [3:0] min, [11:8] max, [19:16] up point
  localparam logic [7:0] GOV_STATUS = 8'h10;  // RO  arp_gov_sts_t
  localparam logic [7:0] GOV_BUSY = 8'h14;  // RO  [26:0] busy count of the window in progress
  localparam logic [7:0] GOV_DECS = 8'h18;  // RO  [15:0] up, [31:16] down decisions
  localparam logic [7:0] GOV_EVT = 8'h1C;  // W1C [0] request
  localparam logic [7:0] GOV_CMD = 8'h20;  // CMD [0] 1: clear GOV_DECS
  localparam logic [31:0] GOV_THR_RST = 32'h0040_00C0;  // down 64, up 192 (of 256)
  localparam logic [31:0] GOV_HYST_RST = 32'h0000_0401;  // down 4 windows, up 1 window
  localparam int unsigned GOV_CTRL_EN = 0;
  localparam int unsigned GOV_CTRL_SEL = 1;
  localparam int unsigned GOV_CTRL_JUMP = 2;
  localparam int unsigned GOV_CTRL_WEXP_LSB = 4;  // [7:4]
  localparam int unsigned GOV_EVT_REQ = 0;

  // Reset value of GOV_PTS: minimum 0, maximum and up point NUM_OPP - 1.
  function automatic logic [31:0] arp_gov_pts_rst(int unsigned num_opp);
    logic [3:0] top;
    top = 4'(num_opp - 1);
    return {12'h000, top, 4'h0, top, 8'h00};
  endfunction

  // Energy range: power domain d at EN_D_STRIDE * d. Second energy range: DVFS domain k at
  // EB_K_STRIDE * k.
  localparam logic [SUB_ADDR_W-1:0] EN_D_STRIDE = 10'h020;
  localparam logic [4:0] EN_CNT_LO = 5'h00;  // RO  counter [31:0]; a read takes the snapshot
  localparam logic [4:0] EN_CNT_HI = 5'h04;  // RO  [15:0] snapshot of [47:32], [31] saturated
  localparam logic [4:0] EN_W_ON = 5'h08;  // RW  [15:0] ON_RUN, [31:16] ON_IDLE weight
  localparam logic [4:0] EN_W_RET = 5'h0C;  // RW  [15:0] MEM_RET, [31:16] FULL_RET weight
  localparam logic [4:0] EN_W_OFF = 5'h10;  // RW  [15:0] OFF weight
  localparam logic [4:0] EN_CMD = 5'h14;  // CMD [0] 1: clear the counter and its flag
  localparam logic [4:0] EN_PW = 5'h18;  // RO  [23:0] present weight, [26:24] class, [28] pending
  localparam logic [31:0] EN_W_ON_RST = 32'h0040_0100;  // ON_IDLE 64, ON_RUN 256
  localparam logic [31:0] EN_W_RET_RST = 32'h0010_0004;  // FULL_RET 16, MEM_RET 4
  localparam logic [31:0] EN_W_OFF_RST = 32'h0000_0000;
  localparam int unsigned EN_CNT_HI_SAT = 31;
  localparam int unsigned EN_PW_CLS_LSB = 24;
  localparam int unsigned EN_PW_PEND = 28;
  localparam logic [SUB_ADDR_W-1:0] EB_K_STRIDE = 10'h080;
  localparam logic [6:0] EB_CTRL = 7'h00;  // RW  [0] en, [12:8] window exponent, [19:16] floor,
                                           //     [27:24] release windows
  localparam logic [6:0] EB_GROUP = 7'h04;  // RW  bit per power domain
  localparam logic [6:0] EB_BUDGET = 7'h08;  // RW  budget, average weight per cycle
  localparam logic [6:0] EB_RELEASE = 7'h0C;  // RW  release level, average weight per cycle
  localparam logic [6:0] EB_STATUS = 7'h10;  // RO  [3:0] cap, [11:8] release count, [16] enabled,
                                             //     [17] over, [18] under
  localparam logic [6:0] EB_EVT = 7'h14;  // W1C [0] lowered, [1] at the floor, [2] raised
  localparam logic [6:0] EB_LAST_LO = 7'h18;  // RO  window energy [31:0]; a read takes the snapshot
  localparam logic [6:0] EB_LAST_HI = 7'h1C;  // RO  [20:0] snapshot of [52:32]
  localparam logic [6:0] EB_PF0 = 7'h20;  // RW  EB_PF_j at 0x20 + 4 j: points 2j, 2j + 1
  localparam logic [31:0] EB_CTRL_RST = 32'h0100_1000;  // off, window 2^16, floor 0, 1 window
  localparam logic [31:0] EB_BUDGET_RST = 32'hFFFF_FFFF;
  localparam logic [31:0] EB_RELEASE_RST = 32'h0000_0000;
  localparam logic [31:0] EB_PF_RST = 32'h0100_0100;  // 1.0 for both points
  localparam int unsigned EB_CTRL_EN = 0;
  localparam int unsigned EB_CTRL_WIN_LSB = 8;
  localparam int unsigned EB_CTRL_FLOOR_LSB = 16;
  localparam int unsigned EB_CTRL_NREL_LSB = 24;
  localparam int unsigned EB_ST_CAP_LSB = 0;
  localparam int unsigned EB_ST_RCNT_LSB = 8;
  localparam int unsigned EB_ST_EN = 16;
  localparam int unsigned EB_ST_OVER = 17;
  localparam int unsigned EB_ST_UNDER = 18;
  localparam int unsigned EB_EVT_LOWERED = 0;
  localparam int unsigned EB_EVT_FLOOR = 1;
  localparam int unsigned EB_EVT_RAISED = 2;

  // Wake-up timer range: timestamp words, then comparator j at WK_J_BASE + WK_J_STRIDE * j.
  localparam logic [SUB_ADDR_W-1:0] WK_TS_LO = 10'h000;  // RO  timestamp [31:0], secure snapshot
  localparam logic [SUB_ADDR_W-1:0] WK_TS_HI = 10'h004;  // RO  secure snapshot of [63:32]
  localparam logic [SUB_ADDR_W-1:0] WK_TS_NS_LO = 10'h008;  // RO  [31:0], non-secure snapshot
  localparam logic [SUB_ADDR_W-1:0] WK_TS_NS_HI = 10'h00C;  // RO  non-secure snapshot
  localparam logic [SUB_ADDR_W-1:0] WK_J_BASE = 10'h040;
  localparam logic [SUB_ADDR_W-1:0] WK_J_STRIDE = 10'h020;
  localparam logic [4:0] WK_CTRL = 5'h00;  // RW  [0] enable, [1] periodic
  localparam logic [4:0] WK_VAL_LO = 5'h04;  // RW  value [31:0]
  localparam logic [4:0] WK_VAL_HI = 5'h08;  // RW  value [63:32]
  localparam logic [4:0] WK_IVAL = 5'h0C;  // RW  interval (0 as 1)
  localparam logic [4:0] WK_MASK = 5'h10;  // RW  bit per power domain
  localparam logic [4:0] WK_EVT = 5'h14;  // W1C [0] match, [1] late
  localparam int unsigned WK_CTRL_EN = 0;
  localparam int unsigned WK_CTRL_PERIODIC = 1;
  localparam int unsigned WK_EVT_MATCH = 0;
  localparam int unsigned WK_EVT_LATE = 1;

  // Security range (every register secure only)
  localparam logic [SUB_ADDR_W-1:0] SEC_CTRL = 10'h000;  // RW  [0] PSLVERR on violations
  localparam logic [SUB_ADDR_W-1:0] SEC_LOCK = 10'h004;  // RW  [0] write-once attribute lock
  localparam logic [SUB_ADDR_W-1:0] SEC_PD_NS = 10'h008;  // RW  bit per power domain
  localparam logic [SUB_ADDR_W-1:0] SEC_DVFS_NS = 10'h00C;  // RW  bit per DVFS domain
  localparam logic [SUB_ADDR_W-1:0] SEC_PLL_NS = 10'h010;  // RW  bit per PLL
  localparam logic [SUB_ADDR_W-1:0] SEC_WKUP_NS = 10'h014;  // RW  bit per wake-up comparator
  localparam logic [SUB_ADDR_W-1:0] SEC_VIOL_INFO = 10'h020;  // RO  first violation
  localparam logic [SUB_ADDR_W-1:0] SEC_VIOL_COUNT = 10'h024;  // RO  saturating count
  localparam logic [SUB_ADDR_W-1:0] SEC_VIOL_CLR = 10'h028;  // CMD [0] clear info and count
  localparam logic [SUB_ADDR_W-1:0] SEC_VIOL_POP = 10'h02C;  // RO  read and clear the record
  localparam int unsigned SEC_CTRL_ERR_EN = 0;
  localparam int unsigned SEC_LOCK_BIT = 0;
  localparam int unsigned SEC_VIOL_INFO_WRITE = 16;  // the first violation was a write
  localparam int unsigned SEC_VIOL_INFO_VALID = 31;  // a violation was recorded
  localparam int unsigned SEC_VIOL_CNT_W = 8;
  localparam int unsigned SEC_VIOL_POP_CNT_LSB = 20;  // SEC_VIOL_POP [27:20]: the count
  localparam int unsigned SEC_EVT_VIOL = 0;  // sub_rsp evt bit of the security range

  // System power-state range (secure only). Globals, then row r at SYS_ROW_BASE + r *
  // SYS_ROW_STRIDE.
  localparam logic [SUB_ADDR_W-1:0] SYS_CTRL = 10'h000;  // RW  [0] sleep en, [1] partial back,
                                                         //     [10:8] sleep row
  localparam logic [SUB_ADDR_W-1:0] SYS_CMD = 10'h004;  // CMD [2:0] row, [8] hold, [31] release
  localparam logic [SUB_ADDR_W-1:0] SYS_WAKE_EN = 10'h008;  // RW  bit per wake input
  localparam logic [SUB_ADDR_W-1:0] SYS_WAKE_SRC = 10'h00C;  // RW  [7:0] timers, [16] S, [17] NS
  localparam logic [SUB_ADDR_W-1:0] SYS_STATUS = 10'h010;  // RO  arp_sys_sts_t fields
  localparam logic [SUB_ADDR_W-1:0] SYS_PARTIAL = 10'h014;  // RO  bit per power domain
  localparam logic [SUB_ADDR_W-1:0] SYS_COUNT = 10'h018;  // RO  [15:0] sleeps, [31:16] partial
  localparam logic [SUB_ADDR_W-1:0] SYS_EVT = 10'h01C;  // W1C arp_sys_evt_t bits
  localparam logic [SUB_ADDR_W-1:0] SYS_ROW_BASE = 10'h100;
  localparam logic [SUB_ADDR_W-1:0] SYS_ROW_STRIDE = 10'h020;
  localparam logic [4:0] SYS_ROW_MASK = 5'h00;  // RW  bit per power domain
  localparam logic [4:0] SYS_ROW_CFG = 5'h04;  // RW  [2:0] wake row, [11:8] DVFS domains
  localparam logic [4:0] SYS_ROW_OPP = 5'h08;  // RW  [4k+3:4k] point of DVFS domain k
  localparam logic [4:0] SYS_ROW_MODE0 = 5'h10;  // RW  [2d+1:2d] mode of domain d < 16
  localparam logic [4:0] SYS_ROW_MODE1 = 5'h14;  // RW  domains 16 to 31
  localparam int unsigned SYS_CTRL_SLEEP_EN = 0;
  localparam int unsigned SYS_CTRL_PART_BACK = 1;
  localparam int unsigned SYS_CTRL_ROW_LSB = 8;
  localparam int unsigned SYS_CMD_HOLD = 8;
  localparam int unsigned SYS_CMD_REL = 31;
  localparam int unsigned SYS_SRC_IRQ_S = 16;
  localparam int unsigned SYS_SRC_IRQ_NS = 17;
  localparam int unsigned SYS_ST_TGT_LSB = 4;
  localparam int unsigned SYS_ST_ENTRY = 8;
  localparam int unsigned SYS_ST_EXIT = 9;
  localparam int unsigned SYS_ST_PARTIAL = 10;
  localparam int unsigned SYS_ST_SLEEP = 11;
  localparam int unsigned SYS_ST_HOLD = 12;
  localparam int unsigned SYS_ST_REQ = 13;
  localparam int unsigned SYS_ST_CAUSE_LSB = 16;
  localparam int unsigned SYS_ROW_DVFS_LSB = 8;
  localparam int unsigned SYS_MODES_PER_WORD = 16;
  localparam int unsigned SYS_EVT_SRC = 0;  // sub_rsp evt bit of the system range

  // Debug power request range: split, bit d belonging to power domain d.
  localparam logic [SUB_ADDR_W-1:0] DBG_REQ = 10'h000;  // RO  bit per domain: request
  localparam logic [SUB_ADDR_W-1:0] DBG_ACK = 10'h004;  // RO  bit per domain: acknowledge
  localparam logic [SUB_ADDR_W-1:0] DBG_EVT = 10'h008;  // W1C bit per domain: rise, emergency fall

  // Clock monitor range: PLL p's monitor at CM_M_STRIDE * p (p < NUM_PLL), the reference clock's
  // at CM_REF_BASE; offsets inside a monitor's block below. PLL p's block belongs to PLL p, the
  // reference clock's block is secure only.
  localparam logic [SUB_ADDR_W-1:0] CM_M_STRIDE = 10'h020;
  localparam logic [SUB_ADDR_W-1:0] CM_REF_BASE = 10'h100;
  localparam logic [4:0] CM_CTRL = 5'h00;  // RW  [0] enable, [1] fallback enable, [7:4] run
  localparam logic [4:0] CM_WIN = 5'h04;  // RW  [15:0] window, aon_clk cycles (below 32 as 32)
  localparam logic [4:0] CM_LOW = 5'h08;  // RW  [19:0] low limit
  localparam logic [4:0] CM_HIGH = 5'h0C;  // RW  [19:0] high limit
  localparam logic [4:0] CM_STATUS = 5'h10;  // RO  arp_cm_sts_t fields below
  localparam logic [4:0] CM_EVT = 5'h14;  // W1C [0] range fault, [1] no-edge fault
  localparam int unsigned CM_CTRL_EN = 0;
  localparam int unsigned CM_CTRL_FB_EN = 1;
  localparam int unsigned CM_CTRL_RUN_LSB = 4;  // [7:4]
  localparam int unsigned CM_ST_NO_ANS = 20;
  localparam int unsigned CM_ST_OOR = 21;
  localparam int unsigned CM_ST_JUDGED = 22;
  localparam int unsigned CM_ST_JUDGE = 23;
  localparam int unsigned CM_ST_RUN_LSB = 24;  // [27:24]
  localparam int unsigned CM_EVT_RANGE = 0;
  localparam int unsigned CM_EVT_NO_EDGE = 1;
  localparam logic [31:0] CM_WIN_RST = 32'h0000_0400;  // 1024 cycles
  localparam logic [31:0] CM_HIGH_RST = 32'h000F_FFFF;
  localparam logic [4:0] CM_REF_IDX = 5'd8;  // block index a[9:5] of the reference clock's monitor

  // Attribute of every power domain, DVFS domain and PLL: bit set, the resource is non-secure
  typedef struct packed {
    logic [MAX_PD-1:0]   pd_ns;
    logic [MAX_DVFS-1:0] dvfs_ns;
    logic [MAX_PLL-1:0]  pll_ns;
  } arp_sec_attr_t;

  // Instances per unit range whose attribute the unit reports (range_ns_i of arp_regs)
  localparam int unsigned INST_W = 16;  // the clock monitor range: every PLL and the reference
  localparam int unsigned INST_IDX_W = 4;

  // Resource of a register (security split). The decode is from the address alone; the
  // attribute is looked up in aon_clk when the command executes.
  typedef enum logic [3:0] {
    RES_SECURE    = 4'd0,   // secure only
    RES_PUBLIC    = 4'd1,   // read by both worlds
    RES_PD        = 4'd2,   // power domain idx
    RES_DVFS      = 4'd3,   // DVFS domain idx
    RES_PLL       = 4'd4,   // PLL idx
    RES_CLK       = 4'd5,   // clock idx: the power domain CLK_PD[idx]
    RES_RST       = 4'd6,   // reset domain idx: the power domain RST_PD[idx]
    RES_INST      = 4'd7,   // instance idx of unit range rng: attribute reported by the unit
    RES_SPLIT_PD  = 4'd8,   // bit d: power domain d
    RES_SPLIT_RST = 4'd9,   // bit r: reset domain r
    RES_SPLIT_PLL = 4'd10,  // bits p, 8 + p, 16 + p: PLL p
    RES_BANKED    = 4'd11   // interrupt register, banked by world
  } arp_res_kind_e;

  typedef struct packed {
    arp_res_kind_e kind;
    logic [3:0]    rng;      // RES_INST: unit range
    logic [5:0]    idx;      // RES_PD, RES_DVFS, RES_PLL, RES_CLK, RES_RST, RES_INST
    logic          sel_pd;   // RES_INST: a non-secure write must also name a non-secure
    logic [4:0]    sel_lsb;  // power domain in its field [sel_lsb +: PD_IDX_W]
  } arp_res_t;

  // Fields a non-secure read of a split register returns (those of its non-secure resources): a
  // read keeps only this kind from its execute cycle, and its mask is formed from the attributes
  // when its data loads the response register, one cycle later (no attribute write executes in
  // a read's cycle, so the attributes are those of the read's cycle)
  typedef enum logic [1:0] {
    RMASK_ALL = 2'd0,  // every bit (a secure read, or a register that is not split)
    RMASK_PD  = 2'd1,  // bit d: power domain d
    RMASK_RST = 2'd2,  // bit r: reset domain r
    RMASK_PLL = 2'd3   // bits p, 8 + p, 16 + p: PLL p
  } arp_rmask_e;

  // Interrupt sources that have instances of a resource, so exist in the non-secure bank
  localparam logic [31:0] IRQ_NS_SOURCES = (32'd1 << IRQ_DONE) | (32'd1 << IRQ_DENIED) |
      (32'd1 << IRQ_FAULT) | (32'd1 << IRQ_WAKE) | (32'd1 << IRQ_PLL) | (32'd1 << IRQ_DVFS) |
      (32'd1 << IRQ_DEVCH_TO) | (32'd1 << IRQ_FCLR_DONE) | (32'd1 << IRQ_FCLR_FAIL) |
      (32'd1 << IRQ_AVS) | (32'd1 << IRQ_GOV) | (32'd1 << IRQ_CLUSTER) | (32'd1 << IRQ_ENERGY) |
      (32'd1 << IRQ_WKUP) | (32'd1 << IRQ_DBG) |
  // Full-queue stall bound (power domain d) and clock monitors (PLL p's monitor)
  (32'd1 << IRQ_QOVF) | (32'd1 << IRQ_CLKMON);

  // Interrupt sources that are secure only: a non-secure write of one to their IRQ_RAW bit is a
  // violation (the bits of sources not built, or past NUM_IRQ, are not)
  localparam logic [31:0] IRQ_SECURE_SOURCES = (32'd1 << IRQ_DEP_ERR) | (32'd1 << IRQ_INRUSH_CFG) |
      (32'd1 << IRQ_THERM_WARN) | (32'd1 << IRQ_THERM_HOT) | (32'd1 << IRQ_THERM_CRIT) |
      (32'd1 << IRQ_SENSOR_FAIL) | (32'd1 << IRQ_SEC_VIOL) | (32'd1 << IRQ_SYS);

  // Resource class of each interrupt source: the instances its events name
  typedef enum logic [2:0] {
    IRQ_RES_GLOBAL = 3'd0,  // secure only: one instance
    IRQ_RES_PD     = 3'd1,  // instance d: power domain d
    IRQ_RES_PLL    = 3'd2,  // instance p: PLL p
    IRQ_RES_DVFS   = 3'd3,  // instance k: DVFS domain k
    IRQ_RES_INST   = 3'd4   // instance i of a unit range: the attribute the unit reports
  } arp_irq_res_e;

  localparam int unsigned IRQ_INST_W = MAX_PD;  // instances of one source, at most

  function automatic arp_irq_res_e arp_irq_res(int unsigned k);
    unique case (k)
      IRQ_DONE, IRQ_DENIED, IRQ_FAULT, IRQ_WAKE, IRQ_DEVCH_TO, IRQ_FCLR_DONE, IRQ_FCLR_FAIL:
      return IRQ_RES_PD;
      IRQ_DBG: return IRQ_RES_PD;
      IRQ_QOVF: return IRQ_RES_PD;  // full-queue stall bound: power domain d
      IRQ_PLL: return IRQ_RES_PLL;
      IRQ_DVFS, IRQ_AVS, IRQ_GOV, IRQ_ENERGY: return IRQ_RES_DVFS;
      IRQ_CLUSTER: return IRQ_RES_INST;  // cluster c: its cluster domain's attribute
      IRQ_WKUP: return IRQ_RES_INST;  // comparator j: its own attribute (SEC_WKUP_NS bit j)
      // Clock monitor m: PLL m's attribute (m < NUM_PLL), the reference clock's secure (m =
      // NUM_PLL), as the clock monitor range reports them
      IRQ_CLKMON: return IRQ_RES_INST;
      default: return IRQ_RES_GLOBAL;
    endcase
  endfunction

  // Unit range whose reported instance attributes (range_ns) give the banks of a source of class
  // IRQ_RES_INST
  function automatic int unsigned arp_irq_inst_range(int unsigned k);
    if (k == IRQ_CLKMON) return RANGE_CLKMON;
    return (k == IRQ_WKUP) ? RANGE_WKUP : RANGE_CLUSTER;
  endfunction

  // Instances of a source of class IRQ_RES_INST for a configuration
  function automatic int unsigned arp_irq_inst_num(int unsigned k, int unsigned num_cluster,
                                                   int unsigned num_wkup, int unsigned num_pll);
    if (k == IRQ_CLKMON) return num_pll + 1;  // every PLL's monitor and the reference clock's
    return (k == IRQ_WKUP) ? num_wkup : num_cluster;
  endfunction

  // Instances that exist, per source, for a configuration
  function automatic logic [NUM_IRQ-1:0][IRQ_INST_W-1:0] arp_irq_inst_mask(
      int unsigned num_pd, int unsigned num_pll, int unsigned num_dvfs, int unsigned num_cluster,
      int unsigned num_wkup = 1);
    logic [NUM_IRQ-1:0][IRQ_INST_W-1:0] m;
    m = '0;
    for (int unsigned k = 0; k < NUM_IRQ; k++) begin
      unique case (arp_irq_res(
          k
      ))
        IRQ_RES_PD:   for (int unsigned i = 0; i < num_pd; i++) m[k][i] = 1'b1;
        IRQ_RES_PLL:  for (int unsigned i = 0; i < num_pll; i++) m[k][i] = 1'b1;
        IRQ_RES_DVFS: for (int unsigned i = 0; i < num_dvfs; i++) m[k][i] = 1'b1;
        IRQ_RES_INST: begin
          for (
              int unsigned i = 0; i < arp_irq_inst_num(k, num_cluster, num_wkup, num_pll); i++
          ) begin
            m[k][i] = 1'b1;
          end
        end
        default:      m[k][0] = 1'b1;
      endcase
    end
    return m;
  endfunction

  // The instances of mask m of the sources served (IRQ_IMPL): a source not served has no pending
  // bit stored
  function automatic logic [NUM_IRQ-1:0][IRQ_INST_W-1:0] arp_irq_impl_mask(
      logic [NUM_IRQ-1:0][IRQ_INST_W-1:0] m);
    logic [NUM_IRQ-1:0][IRQ_INST_W-1:0] r;
    for (int unsigned k = 0; k < NUM_IRQ; k++) r[k] = IRQ_IMPL[k] ? m[k] : '0;
    return r;
  endfunction

  // Access class inside a unit range (offset a of the range, bits [1:0] zero).
  function automatic arp_reg_class_e arp_pll_class(logic [SUB_ADDR_W-1:0] a, int unsigned num_pll);
    if (a == PLL_TIMING) return RC_RW;
    if (a == PLL_EVT) return RC_W1C;
    if (a[9:7] == PLL_P_BASE[9:7] && 32'(a[6:4]) < num_pll) begin
      unique case (a[3:0])
        PLL_CTRL:   return RC_RW;
        PLL_STATUS: return RC_RO;
        PLL_CMD:    return RC_CMD;
        default:    return RC_UNMAPPED;
      endcase
    end
    return RC_UNMAPPED;
  endfunction

  function automatic arp_reg_class_e arp_dvfs_class(logic [SUB_ADDR_W-1:0] a, int unsigned num_dvfs,
                                                    int unsigned num_opp);
    logic [7:0] off;
    off = a[7:0];
    if (32'(a[9:8]) >= num_dvfs) return RC_UNMAPPED;
    if (off[7:6] == DVFS_OPP0[7:6]) return (32'(off[5:2]) < num_opp) ? RC_RW : RC_UNMAPPED;
    unique case (off)
      DVFS_REQ, DVFS_CMD: return RC_CMD;
      DVFS_TIMING:        return RC_RW;
      DVFS_DROOP:         return RC_RW;
      DVFS_STATUS:        return RC_RO;
      DVFS_DROOP_CNT:     return RC_RO;
      DVFS_EVT:           return RC_W1C;
      default:            return RC_UNMAPPED;
    endcase
  endfunction

  function automatic arp_reg_class_e arp_avs_class(logic [SUB_ADDR_W-1:0] a, int unsigned num_dvfs,
                                                   int unsigned num_opp, int unsigned num_rosc);
    logic [7:0] off;
    off = a[7:0];
    if (32'(a[9:8]) >= num_dvfs) return RC_UNMAPPED;
    if (off[7:6] != 2'b00) return (32'(off[5:2]) < num_opp) ? RC_RW : RC_UNMAPPED;
    if (off[7:4] == AVS_CNT0[7:4]) return (32'(off[3:2]) < num_rosc) ? RC_RO : RC_UNMAPPED;
    unique case (off)
      AVS_CTRL, AVS_TIMING: return RC_RW;
      AVS_STATUS:           return RC_RO;
      AVS_EVT:              return RC_W1C;
      default:              return RC_UNMAPPED;
    endcase
  endfunction

  function automatic arp_reg_class_e arp_gov_class(logic [SUB_ADDR_W-1:0] a, int unsigned num_dvfs);
    if (32'(a[9:8]) >= num_dvfs) return RC_UNMAPPED;
    unique case (a[7:0])
      GOV_CTRL, GOV_THR, GOV_HYST, GOV_PTS: return RC_RW;
      GOV_STATUS, GOV_BUSY, GOV_DECS:       return RC_RO;
      GOV_EVT:                              return RC_W1C;
      GOV_CMD:                              return RC_CMD;
      default:                              return RC_UNMAPPED;
    endcase
  endfunction

  function automatic arp_reg_class_e arp_therm_class(logic [SUB_ADDR_W-1:0] a,
                                                     int unsigned num_sensor);
    if (a[9:7] == TS_S_BASE[9:7]) begin
      if (32'(a[6:4]) >= num_sensor) return RC_UNMAPPED;
      return (a[3:0] == TS_STATUS) ? RC_RO : RC_RW;
    end
    unique case (a)
      TH_CTRL, TH_PERIOD, TH_EMG_MASK, TH_EMG_TIMING, TH_MAP, TH_CAP: return RC_RW;
      TH_TRIG:                                                        return RC_CMD;
      TH_STATUS:                                                      return RC_RO;
      TH_EVT0, TH_EVT1:                                               return RC_W1C;
      default:                                                        return RC_UNMAPPED;
    endcase
  endfunction

  function automatic arp_reg_class_e arp_cluster_class(logic [SUB_ADDR_W-1:0] a,
                                                       int unsigned num_cluster);
    if (32'(a[9:5]) >= num_cluster) return RC_UNMAPPED;
    unique case (a[4:0])
      CL_CTRL, CL_MEMBERS, CL_HYST:  return RC_RW;
      CL_STATUS, CL_MDOWN, CL_COUNT: return RC_RO;
      CL_EVT:                        return RC_W1C;
      CL_CMD:                        return RC_CMD;
      default:                       return RC_UNMAPPED;
    endcase
  endfunction

  function automatic arp_reg_class_e arp_energy_class(logic [SUB_ADDR_W-1:0] a,
                                                      int unsigned num_pd);
    if (32'(a[9:5]) >= num_pd) return RC_UNMAPPED;
    unique case (a[4:0])
      EN_CNT_LO, EN_CNT_HI, EN_PW: return RC_RO;
      EN_W_ON, EN_W_RET, EN_W_OFF: return RC_RW;
      EN_CMD:                      return RC_CMD;
      default:                     return RC_UNMAPPED;
    endcase
  endfunction

  function automatic arp_reg_class_e arp_energy2_class(logic [SUB_ADDR_W-1:0] a,
                                                       int unsigned num_dvfs, int unsigned num_opp);
    logic [6:0] off;
    off = a[6:0];
    if (a[9] || (32'(a[8:7]) >= num_dvfs)) return RC_UNMAPPED;
    if (off[6:5] == EB_PF0[6:5]) return (2 * 32'(off[4:2]) < num_opp) ? RC_RW : RC_UNMAPPED;
    unique case (off)
      EB_CTRL, EB_GROUP, EB_BUDGET, EB_RELEASE: return RC_RW;
      EB_STATUS, EB_LAST_LO, EB_LAST_HI:        return RC_RO;
      EB_EVT:                                   return RC_W1C;
      default:                                  return RC_UNMAPPED;
    endcase
  endfunction

  // Comparator block index of a timer-range offset at or above WK_J_BASE (j < MAX_WKUP_CMP).
  function automatic int unsigned arp_wkup_idx(logic [SUB_ADDR_W-1:0] a);
    return 32'(a[8:5]) - 32'(WK_J_BASE[8:5]);
  endfunction

  function automatic arp_reg_class_e arp_wkup_class(logic [SUB_ADDR_W-1:0] a,
                                                    int unsigned num_wkup);
    if (a[9:6] == 4'h0) begin
      unique case (a[5:0])
        WK_TS_LO[5:0], WK_TS_HI[5:0], WK_TS_NS_LO[5:0], WK_TS_NS_HI[5:0]: return RC_RO;
        default:                                                          return RC_UNMAPPED;
      endcase
    end
    if (a[9] || (arp_wkup_idx(a) >= num_wkup)) return RC_UNMAPPED;
    unique case (a[4:0])
      WK_CTRL, WK_VAL_LO, WK_VAL_HI, WK_IVAL, WK_MASK: return RC_RW;
      WK_EVT:                                          return RC_W1C;
      default:                                         return RC_UNMAPPED;
    endcase
  endfunction

  function automatic arp_reg_class_e arp_sys_class(logic [SUB_ADDR_W-1:0] a, int unsigned num_pd,
                                                   int unsigned num_sys_row);
    logic [4:0] off;
    off = a[4:0];
    if (a[9:8] == SYS_ROW_BASE[9:8]) begin
      if (32'(a[7:5]) >= num_sys_row) return RC_UNMAPPED;
      unique case (off)
        SYS_ROW_MASK, SYS_ROW_CFG, SYS_ROW_OPP, SYS_ROW_MODE0: return RC_RW;
        SYS_ROW_MODE1: return (num_pd > SYS_MODES_PER_WORD) ? RC_RW : RC_UNMAPPED;
        default: return RC_UNMAPPED;
      endcase
    end
    unique case (a)
      SYS_CTRL, SYS_WAKE_EN, SYS_WAKE_SRC: return RC_RW;
      SYS_CMD:                             return RC_CMD;
      SYS_STATUS, SYS_PARTIAL, SYS_COUNT:  return RC_RO;
      SYS_EVT:                             return RC_W1C;
      default:                             return RC_UNMAPPED;
    endcase
  endfunction

  function automatic arp_reg_class_e arp_dbg_class(logic [SUB_ADDR_W-1:0] a);
    unique case (a)
      DBG_REQ, DBG_ACK: return RC_RO;
      DBG_EVT:          return RC_W1C;
      default:          return RC_UNMAPPED;
    endcase
  endfunction

  // Clock monitor range: the block of PLL p (p < num_pll) or of the reference clock
  function automatic arp_reg_class_e arp_clkmon_class(logic [SUB_ADDR_W-1:0] a,
                                                      int unsigned num_pll);
    if ((a[9:5] != CM_REF_IDX) && (a[9:8] != 2'b00 || 32'(a[7:5]) >= num_pll)) return RC_UNMAPPED;
    unique case (a[4:0])
      CM_CTRL, CM_WIN, CM_LOW, CM_HIGH: return RC_RW;
      CM_STATUS:                        return RC_RO;
      CM_EVT:                           return RC_W1C;
      default:                          return RC_UNMAPPED;
    endcase
  endfunction

  function automatic arp_reg_class_e arp_sec_class(logic [SUB_ADDR_W-1:0] a);
    unique case (a)
      SEC_CTRL, SEC_LOCK, SEC_PD_NS, SEC_DVFS_NS, SEC_PLL_NS, SEC_WKUP_NS: return RC_RW;
      SEC_VIOL_INFO, SEC_VIOL_COUNT, SEC_VIOL_POP:                         return RC_RO;
      SEC_VIOL_CLR:                                                        return RC_CMD;
      default:                                                             return RC_UNMAPPED;
    endcase
  endfunction

  // Access class at offset a of unit range r (the range's REG_RANGES_MAPPED bit is set).
  function automatic arp_reg_class_e arp_unit_class(int unsigned r, logic [SUB_ADDR_W-1:0] a,
                                                    arp_reg_cfg_t cfg);
    unique case (r)
      RANGE_PLL:     return arp_pll_class(a, cfg.num_pll);
      RANGE_DVFS:    return arp_dvfs_class(a, cfg.num_dvfs, cfg.num_opp);
      RANGE_THERM:   return arp_therm_class(a, cfg.num_sensor);
      RANGE_AVS:     return arp_avs_class(a, cfg.num_dvfs, cfg.num_opp, cfg.num_rosc);
      RANGE_GOV:     return arp_gov_class(a, cfg.num_dvfs);
      RANGE_SEC:     return arp_sec_class(a);
      RANGE_CLUSTER: return arp_cluster_class(a, cfg.num_cluster);
      RANGE_ENERGY:  return arp_energy_class(a, cfg.num_pd);
      RANGE_ENERGY2: return arp_energy2_class(a, cfg.num_dvfs, cfg.num_opp);
      RANGE_WKUP:    return arp_wkup_class(a, cfg.num_wkup);
      RANGE_SYS:     return arp_sys_class(a, cfg.num_pd, cfg.num_sys_row);
      RANGE_DBG:     return arp_dbg_class(a);
      RANGE_CLKMON:  return arp_clkmon_class(a, cfg.num_pll);
      default:       return RC_UNMAPPED;
    endcase
  endfunction

  // Address of a per-domain register.
  function automatic logic [APB_ADDR_W-1:0] arp_pd_addr(int unsigned d, logic [5:0] off);
    return APB_ADDR_W'(PD_BASE + APB_ADDR_W'(d) * PD_STRIDE + APB_ADDR_W'(off));
  endfunction

  function automatic logic [APB_ADDR_W-1:0] arp_clk_addr(int unsigned c, logic [2:0] off);
    return APB_ADDR_W'(CLK_BASE + APB_ADDR_W'(c) * CLK_STRIDE + APB_ADDR_W'(off));
  endfunction

  function automatic logic [APB_ADDR_W-1:0] arp_rst_addr(int unsigned r);
    return APB_ADDR_W'(RST_BASE + APB_ADDR_W'(r) * RST_STRIDE);
  endfunction

  // Bit mask of the byte lanes a write enables.
  function automatic logic [DATA_W-1:0] arp_strb_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Merge of a write into a register's current read word under its byte enables (RW registers).
  function automatic logic [DATA_W-1:0] arp_wmerge(logic [DATA_W-1:0] cur, logic [DATA_W-1:0] wdata,
                                                   logic [3:0] strb);
    logic [DATA_W-1:0] bmask;
    bmask = arp_strb_mask(strb);
    return (cur & ~bmask) | (wdata & bmask);
  endfunction

  // Next value of a write-one-to-clear register (word q, bits set by hardware this cycle set): a
  // write (we) clears the ones of wdata in its enabled byte lanes, and a bit set in the same
  // cycle stays set.
  function automatic logic [DATA_W-1:0] arp_w1c_next(logic [DATA_W-1:0] q, logic [DATA_W-1:0] set,
                                                     logic we, logic [DATA_W-1:0] wdata,
                                                     logic [3:0] strb);
    logic [DATA_W-1:0] clr;
    clr = we ? (wdata & arp_strb_mask(strb)) : '0;
    return (q & ~clr) | set;
  endfunction

  // Access class of a byte address for a configuration. Address bits [1:0] are ignored.
  // The per-block index is taken from the address bits (strides are powers of two), so this
  // decodes with comparators only.
  function automatic arp_reg_class_e arp_reg_class(logic [APB_ADDR_W-1:0] addr, arp_reg_cfg_t cfg);
    logic [APB_ADDR_W-1:0] a;
    logic [           5:0] pd_off;
    logic [           4:0] pd_idx;
    logic [           5:0] clk_idx;
    logic [           4:0] rst_idx;
    a       = {addr[APB_ADDR_W-1:2], 2'b00};
    pd_off  = a[5:0];
    pd_idx  = a[10:6];
    clk_idx = a[8:3];
    rst_idx = a[6:2];
    if (a[APB_ADDR_W-1:8] == 8'h00) begin
      unique case (a[7:0])
        REG_ID[7:0], REG_CONFIG0[7:0], REG_CONFIG1[7:0], REG_IRQ_STATUS[7:0],
        REG_WAKE_IN[7:0], REG_INRUSH_STATUS[7:0], REG_DEP_STATUS[7:0], REG_RST_REASON[7:0],
        REG_RST_STATUS[7:0]:
        return RC_RO;
        REG_IRQ_RAW[7:0], REG_PD_DONE[7:0], REG_PD_DENY[7:0], REG_PD_FAULT[7:0], REG_PD_WAKE[7:0],
        REG_PD_DEVCH_TO[7:0], REG_PD_FCLR_DONE[7:0], REG_PD_FCLR_FAIL[7:0]:
        return RC_W1C;
        REG_PD_QOVF[7:0]: return RC_W1C;  // full-queue stall bound
        REG_IRQ_EN[7:0], REG_INRUSH_BUDGET[7:0], REG_INRUSH_AGE[7:0], REG_ACK_TIMEOUT[7:0],
        REG_DLY_PRESCALE[7:0], REG_DEVCH_TIMEOUT[7:0]:
        return RC_RW;
        REG_QSTALL_LIMIT[7:0]: return RC_RW;  // full-queue stall bound
        REG_SYS_RST[7:0]: return RC_CMD;
        default: return RC_UNMAPPED;
      endcase
    end else if (a[APB_ADDR_W-1:11] == PD_BASE[APB_ADDR_W-1:11]) begin
      // 0x0800 .. 0x0FFF: per-domain block
      if (32'(pd_idx) >= cfg.num_pd) return RC_UNMAPPED;
      unique case (pd_off)
        PD_REQ, PD_FAULT_CLR: return RC_CMD;
        PD_CTRL, PD_SLOT, PD_WAKE_MASK, PD_WEIGHT, PD_DLY0, PD_DLY1, PD_DLY2, PD_DLY3: return RC_RW;
        PD_STATUS: return RC_RO;
        PD_TO_SLOT: return RC_W1C;
        PD_DEP: return RC_CHECKED;
        default: return RC_UNMAPPED;
      endcase
    end else if (a[APB_ADDR_W-1:9] == CLK_BASE[APB_ADDR_W-1:9]) begin
      if (32'(clk_idx) >= cfg.num_clk) return RC_UNMAPPED;
      return (a[2] == 1'b0) ? RC_RW : RC_RO;
    end else if (a[APB_ADDR_W-1:7] == RST_BASE[APB_ADDR_W-1:7]) begin
      if (32'(rst_idx) >= cfg.num_rst) return RC_UNMAPPED;
      return RC_RW;
    end
    for (int unsigned r = 0; r < NUM_RANGE; r++) begin
      if (a[APB_ADDR_W-1:SUB_ADDR_W] == arp_range_hi(r)) begin
        if (!REG_RANGES_MAPPED[r]) return RC_UNMAPPED;
        return arp_unit_class(r, a[SUB_ADDR_W-1:0], cfg);
      end
    end
    return RC_UNMAPPED;
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Security split: resource of a mapped address (the specification's attribute table)
  // ----------------------------------------------------------------------------------------------
  function automatic arp_res_t arp_res(arp_res_kind_e kind, int unsigned idx);
    arp_res_t res;
    res      = '0;
    res.kind = kind;
    res.idx  = 6'(idx);
    return res;
  endfunction

  // Resource of offset a of the cluster range: instance a[9:5]; a write of CL_CTRL must also
  // name a non-secure cluster domain in its field.
  function automatic arp_res_t arp_cluster_res(logic [SUB_ADDR_W-1:0] a);
    arp_res_t res;
    res         = arp_res(RES_INST, 32'(a[9:5]));
    res.rng     = 4'(RANGE_CLUSTER);
    res.sel_pd  = (a[4:0] == CL_CTRL);
    res.sel_lsb = 5'(CL_CTRL_DOM_LSB);
    return res;
  endfunction

  // Resource at offset a of unit range r. A unit of the next release adds its range here.
  function automatic arp_res_t arp_unit_res(int unsigned r, logic [SUB_ADDR_W-1:0] a);
    unique case (r)
      RANGE_PLL: begin
        if (a == PLL_EVT) return arp_res(RES_SPLIT_PLL, 0);
        if (a[9:7] == PLL_P_BASE[9:7]) return arp_res(RES_PLL, 32'(a[6:4]));
        return arp_res(RES_SECURE, 0);  // PLL_TIMING, shared by every PLL
      end
      RANGE_DVFS:    return arp_res(RES_DVFS, 32'(a[9:8]));
      // AVS and governor ranges: DVFS domain k's block at 0x100 k
      RANGE_AVS:     return arp_res(RES_DVFS, 32'(a[9:8]));
      RANGE_GOV:     return arp_res(RES_DVFS, 32'(a[9:8]));
      // Cluster c's block at 0x20 c: the attribute of its cluster domain, which the unit
      // reports; CL_CTRL names that domain in its own field
      RANGE_CLUSTER: return arp_cluster_res(a);
      // Energy counters: power domain d's block; budget throttling: DVFS domain k's block
      RANGE_ENERGY:  return arp_res(RES_PD, 32'(a[9:5]));
      RANGE_ENERGY2: return arp_res(RES_DVFS, 32'(a[8:7]));
      // Wake-up timer: the timestamp words are public, comparator j's block has its attribute
      RANGE_WKUP: begin
        arp_res_t res;
        if (a[9:6] == 4'h0) return arp_res(RES_PUBLIC, 0);
        res     = arp_res(RES_INST, arp_wkup_idx(a));
        res.rng = 4'(RANGE_WKUP);
        return res;
      end
      // Debug requests: bit d of every register belongs to power domain d
      RANGE_DBG:     return arp_res(RES_SPLIT_PD, 0);
      // Clock monitors: PLL p's block belongs to PLL p, the reference clock's is secure only
      RANGE_CLKMON: begin
        if (a[9:5] == CM_REF_IDX) return arp_res(RES_SECURE, 0);
        return arp_res(RES_PLL, 32'(a[7:5]));
      end
      default:       return arp_res(RES_SECURE, 0);  // thermal, security and system ranges
    endcase
  endfunction

  // Resource of a mapped byte address (bits [1:0] ignored). Addresses that decode UNMAPPED never
  // reach the execute stage; they return RES_SECURE.
  function automatic arp_res_t arp_reg_res(logic [APB_ADDR_W-1:0] addr);
    logic [APB_ADDR_W-1:0] a;
    a = {addr[APB_ADDR_W-1:2], 2'b00};
    if (a[APB_ADDR_W-1:8] == 8'h00) begin
      unique case (a[7:0])
        REG_ID[7:0], REG_CONFIG0[7:0], REG_CONFIG1[7:0]: return arp_res(RES_PUBLIC, 0);
        REG_IRQ_RAW[7:0], REG_IRQ_EN[7:0], REG_IRQ_STATUS[7:0]: return arp_res(RES_BANKED, 0);
        REG_PD_DONE[7:0], REG_PD_DENY[7:0], REG_PD_FAULT[7:0], REG_PD_WAKE[7:0],
        REG_PD_DEVCH_TO[7:0], REG_PD_FCLR_DONE[7:0], REG_PD_FCLR_FAIL[7:0]:
        return arp_res(RES_SPLIT_PD, 0);
        REG_PD_QOVF[7:0]: return arp_res(RES_SPLIT_PD, 0);  // full-queue stall bound
        REG_RST_STATUS[7:0]: return arp_res(RES_SPLIT_RST, 0);
        default: return arp_res(RES_SECURE, 0);
      endcase
    end else if (a[APB_ADDR_W-1:11] == PD_BASE[APB_ADDR_W-1:11]) begin
      // Inrush weights and the dependency matrix are secure only in every domain's block
      if (a[5:0] == PD_WEIGHT || a[5:0] == PD_DEP) return arp_res(RES_SECURE, 0);
      return arp_res(RES_PD, 32'(a[10:6]));
    end else if (a[APB_ADDR_W-1:9] == CLK_BASE[APB_ADDR_W-1:9]) begin
      return arp_res(RES_CLK, 32'(a[8:3]));
    end else if (a[APB_ADDR_W-1:7] == RST_BASE[APB_ADDR_W-1:7]) begin
      return arp_res(RES_RST, 32'(a[6:2]));
    end
    for (int unsigned r = 0; r < NUM_RANGE; r++) begin
      if (a[APB_ADDR_W-1:SUB_ADDR_W] == arp_range_hi(r)) return arp_unit_res(r, a[SUB_ADDR_W-1:0]);
    end
    return arp_res(RES_SECURE, 0);
  endfunction

endpackage
