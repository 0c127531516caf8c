// Register names of the test bench, typed in from the specification's register section: byte
// addresses of the global registers, offsets of the per-domain, per-clock, per-reset-domain and
// unit-range registers, field positions and keys. The register model and every top-level test use
// these names; nothing here is taken from the design's packages.
package arp_tb_reg_pkg;

  // ---- Global registers (byte addresses) ------------------------------------------------------
  localparam logic [15:0] REG_ID = 16'h0000;  // RO identification and version
  localparam logic [15:0] REG_CONFIG0 = 16'h0004;  // RO NUM_PD, NUM_SLOT, NUM_CLK, NUM_RST
  localparam logic [15:0] REG_CONFIG1 = 16'h0008;  // RO NUM_PLL ... QDEPTH
  localparam logic [15:0] REG_IRQ_RAW = 16'h0010;  // W1C bit per interrupt source
  localparam logic [15:0] REG_IRQ_EN = 16'h0014;  // RW
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0018;  // RO IRQ_RAW & IRQ_EN
  localparam logic [15:0] REG_PD_DONE = 16'h0020;  // W1C bit per domain
  localparam logic [15:0] REG_PD_DENY = 16'h0024;  // W1C bit per domain
  localparam logic [15:0] REG_PD_FAULT = 16'h0028;  // W1C bit per domain
  localparam logic [15:0] REG_PD_WAKE = 16'h002C;  // W1C bit per domain
  localparam logic [15:0] REG_WAKE_IN = 16'h0030;  // RO synchronized wake inputs
  localparam logic [15:0] REG_INRUSH_BUDGET = 16'h0040;  // RW [9:0]
  localparam logic [15:0] REG_INRUSH_AGE = 16'h0044;  // RW [7:0]
  localparam logic [15:0] REG_INRUSH_STATUS = 16'h0048;  // RO [9:0] in use, [16] above budget
  localparam logic [15:0] REG_ACK_TIMEOUT = 16'h004C;  // RW [15:0], 0 off
  localparam logic [15:0] REG_DLY_PRESCALE = 16'h0050;  // RW [7:0]
  localparam logic [15:0] REG_DEP_STATUS = 16'h0054;  // RO [0] busy, [1] last write refused
  localparam logic [15:0] REG_RST_REASON = 16'h0058;  // RO causes of the last reset
  localparam logic [15:0] REG_SYS_RST = 16'h005C;  // CMD, key SYS_RST_KEY
  localparam logic [15:0] REG_RST_STATUS = 16'h0060;  // RO bit per reset domain
  localparam logic [15:0] REG_DEVCH_TIMEOUT = 16'h0064;  // RW [15:0] device channel timeout
  localparam logic [15:0] REG_PD_DEVCH_TO = 16'h0068;  // W1C bit per domain
  localparam logic [15:0] REG_PD_FCLR_DONE = 16'h0070;  // W1C bit per domain
  localparam logic [15:0] REG_PD_FCLR_FAIL = 16'h0074;  // W1C bit per domain

  // Full-queue stall bound (specification: full-queue stall bound, registers)
  localparam logic [15:0] REG_QSTALL_LIMIT = 16'h0078;  // RW [23:0] LIMIT, secure only
  localparam logic [15:0] REG_PD_QOVF = 16'h007C;  // W1C bit per domain: a request dropped
  localparam logic [31:0] QSTALL_LIMIT_RST = 32'h0010_0000;
  localparam logic [31:0] QSTALL_LIMIT_MASK = 32'h00FF_FFFF;

  localparam logic [31:0] ID_VALUE = 32'h4152_0100;
  localparam logic [31:0] SYS_RST_KEY = 32'h5AFE_0001;
  localparam logic [31:0] TH_TRIG_KEY = 32'h5AFE_0002;

  // Interrupt sources (bit of IRQ_RAW, IRQ_EN, IRQ_STATUS)
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_DENIED = 1;
  localparam int unsigned IRQ_FAULT = 2;
  localparam int unsigned IRQ_DEP_ERR = 3;
  localparam int unsigned IRQ_INRUSH_CFG = 4;
  localparam int unsigned IRQ_WAKE = 5;
  localparam int unsigned IRQ_PLL = 6;
  localparam int unsigned IRQ_DVFS = 7;
  localparam int unsigned IRQ_THERM_WARN = 8;
  localparam int unsigned IRQ_THERM_HOT = 9;
  localparam int unsigned IRQ_THERM_CRIT = 10;
  localparam int unsigned IRQ_SENSOR_FAIL = 11;
  localparam int unsigned IRQ_DEVCH_TO = 12;
  localparam int unsigned IRQ_FCLR_DONE = 13;
  localparam int unsigned IRQ_FCLR_FAIL = 14;
  localparam int unsigned IRQ_SEC_VIOL = 15;
  localparam int unsigned IRQ_AVS = 16;
  localparam int unsigned IRQ_GOV = 17;
  localparam int unsigned IRQ_CLUSTER = 18;
  localparam int unsigned IRQ_ENERGY = 19;
  localparam int unsigned IRQ_SYS = 20;  // a SYS_EVT bit set, secure only
  localparam int unsigned IRQ_WKUP = 21;  // a wake-up timer match, comparator j
  localparam int unsigned IRQ_DBG = 22;  // a DBG_EVT bit set, power domain d
  localparam int unsigned IRQ_QOVF = 23;  // a PD_REQ dropped at the stall bound, power domain d
  localparam int unsigned IRQ_CLKMON = 24;  // a clock monitor fault: PLL p, or NUM_PLL (ref_clk)
  localparam int unsigned IRQ_TRACE = 25;  // the trace buffer stopped, secure only
  localparam int unsigned NUM_IRQ = 15;
  localparam logic [31:0] IRQ_ALL = 32'((64'd1 << NUM_IRQ) - 1);

  // ---- Per-domain registers: PD_BASE + PD_STRIDE * d + offset -------------------------------
  localparam logic [15:0] PD_BASE = 16'h0800;
  localparam logic [15:0] PD_STRIDE = 16'h0040;
  localparam logic [5:0] PD_REQ = 6'h00;  // CMD [2:0] mode
  localparam logic [5:0] PD_CTRL = 6'h04;  // RW
  localparam logic [5:0] PD_STATUS = 6'h08;  // RO
  localparam logic [5:0] PD_FAULT_CLR = 6'h0C;  // CMD [0] clear FAULT
  localparam logic [5:0] PD_SLOT = 6'h10;  // RW [2s+1:2s] slot type
  localparam logic [5:0] PD_WAKE_MASK = 6'h14;  // RW bit per wake input
  localparam logic [5:0] PD_WEIGHT = 6'h18;  // RW [7:0] logic, [15:8] RAM segment weight
  localparam logic [5:0] PD_DEP = 6'h1C;  // CHECKED bit per parent
  localparam logic [5:0] PD_DLY0 = 6'h20;  // RW delays of steps 0 to 3, a byte each
  localparam logic [5:0] PD_DLY1 = 6'h24;  // steps 4 to 7
  localparam logic [5:0] PD_DLY2 = 6'h28;  // steps 8 to 11
  localparam logic [5:0] PD_DLY3 = 6'h2C;  // steps 12 to 15
  localparam logic [5:0] PD_TO_SLOT = 6'h30;  // W1C [3:0] slot, [15:8] bridge slot timed out

  // Modes (arp_mode_e values) and results
  localparam int MODE_OFF = 0;
  localparam int MODE_MEM_RET = 1;
  localparam int MODE_FULL_RET = 2;
  localparam int MODE_ON = 3;
  localparam int RESULT_NONE = 0;
  localparam int RESULT_DONE = 1;
  localparam int RESULT_DENIED = 2;
  localparam int RESULT_FAULT = 3;

  // PD_CTRL fields
  localparam int unsigned PD_CTRL_DYN_EN = 0;
  localparam int unsigned PD_CTRL_DIST_MODE = 1;  // 0 expander, 1 sequencer
  localparam int unsigned PD_CTRL_LAT_CRIT = 2;
  localparam int unsigned PD_CTRL_FLOOR_LSB = 4;  // [5:4]
  localparam int unsigned PD_CTRL_HYST_LSB = 16;  // [31:16]

  // PD_STATUS fields
  localparam int unsigned PD_ST_CUR_LSB = 0;  // [1:0]
  localparam int unsigned PD_ST_TGT_LSB = 2;  // [3:2]
  localparam int unsigned PD_ST_BUSY = 4;
  localparam int unsigned PD_ST_FAULT = 5;
  localparam int unsigned PD_ST_RESULT_LSB = 6;  // [7:6]
  localparam int unsigned PD_ST_QLEVEL_LSB = 8;  // [11:8]
  localparam int unsigned PD_ST_CLK_IDLE = 12;
  localparam int unsigned PD_ST_RAISE = 13;
  localparam int unsigned PD_ST_PARENTS_RDY = 14;
  localparam int unsigned PD_ST_FSTEP_LSB = 16;  // [19:16]
  localparam int unsigned PD_ST_FCODE_LSB = 20;  // [22:20]

  // PD_WEIGHT fields
  localparam int unsigned PD_WEIGHT_LGC_LSB = 0;  // [7:0]
  localparam int unsigned PD_WEIGHT_RAM_LSB = 8;  // [15:8]

  // Slot types (PD_SLOT field values)
  localparam logic [1:0] SLOT_ABSENT = 2'd0;
  localparam logic [1:0] SLOT_PCH = 2'd1;
  localparam logic [1:0] SLOT_QCH = 2'd2;

  // Step names (index of a PD_DLYn byte)
  localparam int unsigned STEP_SAVE = 13;
  localparam int unsigned STEP_RESTORE = 14;
  localparam int unsigned STEP_ISO = 15;

  // ---- Per-clock registers: CLK_BASE + CLK_STRIDE * c + offset ------------------------------
  localparam logic [15:0] CLK_BASE = 16'h1000;
  localparam logic [15:0] CLK_STRIDE = 16'h0008;
  localparam logic [2:0] CLK_CFG = 3'h0;  // RW
  localparam logic [2:0] CLK_STATUS = 3'h4;  // RO
  localparam int unsigned CLK_CFG_SRC_LSB = 0;  // [3:0] 0 reference clock, 1 + p PLL p
  localparam int unsigned CLK_CFG_DIV_LSB = 4;  // [7:4] ratio minus one
  localparam int unsigned CLK_CFG_AUTOGATE = 8;
  localparam int unsigned CLK_CFG_HYST_LSB = 16;  // [23:16]
  localparam int unsigned CLK_ST_GATE_OPEN = 0;
  localparam int unsigned CLK_ST_QREQN = 1;
  localparam int unsigned CLK_ST_BUSY = 2;
  localparam int unsigned CLK_ST_SRC_LSB = 4;  // [7:4]
  localparam int unsigned CLK_ST_DIV_LSB = 8;  // [11:8]

  // ---- Per reset domain registers: RST_BASE + RST_STRIDE * r --------------------------------
  localparam logic [15:0] RST_BASE = 16'h1400;
  localparam logic [15:0] RST_STRIDE = 16'h0004;
  localparam int unsigned RST_CFG_STAGE_LSB = 0;  // [2:0]
  localparam int unsigned RST_CFG_SW_ASSERT = 8;
  localparam int unsigned RST_CFG_RELEASED = 16;  // RO

  // ---- Unit ranges (1 KiB each) ---------------------------------------------------------------
  localparam logic [15:0] PLL_BASE = 16'h2000;
  localparam logic [15:0] DVFS_BASE = 16'h2400;
  localparam logic [15:0] THERMAL_BASE = 16'h2800;
  localparam logic [15:0] UNIT_RANGE = 16'h0400;

  // PLL range: globals, then PLL p at PLL_P_BASE + PLL_P_STRIDE * p
  localparam logic [9:0] PLL_TIMING = 10'h000;  // RW
  localparam logic [9:0] PLL_EVT = 10'h004;  // W1C [7:0] locked, [15:8] loss, [23:16] error
  localparam logic [9:0] PLL_P_BASE = 10'h080;
  localparam logic [9:0] PLL_P_STRIDE = 10'h010;
  localparam logic [3:0] PLL_CTRL = 4'h0;  // RW [0] enable, [15:8] setting code
  localparam logic [3:0] PLL_STATUS = 4'h4;  // RO
  localparam logic [3:0] PLL_CMD = 4'h8;  // CMD [0] clear the lock-loss count
  localparam logic [31:0] PLL_TIMING_RST = 32'h4210_0400;
  localparam int unsigned PLL_CTRL_EN = 0;
  localparam int unsigned PLL_CTRL_CFG_LSB = 8;  // [15:8]

  // DVFS range: DVFS domain k at DVFS_K_STRIDE * k
  localparam logic [9:0] DVFS_K_STRIDE = 10'h100;
  localparam logic [7:0] DVFS_REQ = 8'h00;  // CMD [3:0] requested operating point
  localparam logic [7:0] DVFS_TIMING = 8'h04;  // RW [15:0] settle, [31:16] timeout
  localparam logic [7:0] DVFS_STATUS = 8'h08;  // RO
  localparam logic [7:0] DVFS_EVT = 8'h0C;  // W1C [0] done, [1] fault
  localparam logic [7:0] DVFS_CMD = 8'h10;  // CMD [0] clear FAULT
  localparam logic [7:0] DVFS_OPP0 = 8'h40;  // RW operating point i at DVFS_OPP0 + 4 i
  localparam logic [31:0] DVFS_TIMING_RST = 32'h0100_0010;

  // Droop throttle (specification: droop throttle, registers), per DVFS domain
  localparam logic [7:0] DVFS_DROOP = 8'h14;  // RW [0] EN, [31:16] HOLD
  localparam logic [7:0] DVFS_DROOP_CNT = 8'h18;  // RO throttles started, saturating
  localparam logic [31:0] DVFS_DROOP_RST = 32'h0040_0000;
  localparam logic [31:0] DVFS_DROOP_MASK = 32'hFFFF_0001;
  localparam int unsigned DVFS_DROOP_EN = 0;
  localparam int unsigned DVFS_DROOP_HOLD_LSB = 16;  // [31:16]
  localparam int unsigned DVFS_ST_THROTTLE = 24;  // DVFS_STATUS [24]: the hold (thr_hold)
  localparam int unsigned DVFS_EVT_THROTTLE = 2;  // DVFS_EVT [2]: a throttle started

  // Thermal range: globals, then sensor s at TS_S_BASE + TS_S_STRIDE * s
  localparam logic [9:0] TH_CTRL = 10'h000;  // RW [7:0] sensor enable, [10:8] average k
  localparam logic [9:0] TH_PERIOD = 10'h004;  // RW [15:0] period, [31:16] timeout
  localparam logic [9:0] TH_EMG_MASK = 10'h008;  // RW bit per power domain
  localparam logic [9:0] TH_EMG_TIMING = 10'h00C;  // RW [15:0] trip timeout, [31:16] retry
  localparam logic [9:0] TH_TRIG = 10'h010;  // CMD key TH_TRIG_KEY
  localparam logic [9:0] TH_STATUS = 10'h014;  // RO
  localparam logic [9:0] TH_EVT0 = 10'h018;  // W1C
  localparam logic [9:0] TH_EVT1 = 10'h01C;  // W1C
  localparam logic [9:0] TH_MAP = 10'h020;  // RW [4s+k] sensor s caps DVFS domain k
  localparam logic [9:0] TH_CAP = 10'h024;  // RW [8k+3:8k] warm cap, [8k+7:8k+4] hot cap
  localparam logic [9:0] TS_S_BASE = 10'h080;
  localparam logic [9:0] TS_S_STRIDE = 10'h010;
  localparam logic [3:0] TS_THR = 4'h0;  // RW [9:0] warm, [25:16] hot
  localparam logic [3:0] TS_CRIT = 4'h4;  // RW [9:0] critical
  localparam logic [3:0] TS_HYST = 4'h8;  // RW [7:0] warm, [15:8] hot, [23:16] critical band
  localparam logic [3:0] TS_STATUS = 4'hC;  // RO
  localparam logic [31:0] TH_PERIOD_RST = 32'h0100_0040;
  localparam logic [31:0] TH_EMG_TIMING_RST = 32'h0040_0400;
  localparam logic [31:0] TS_THR_RST = 32'h0320_02BC;
  localparam logic [31:0] TS_CRIT_RST = 32'h0000_0384;
  localparam logic [31:0] TS_HYST_RST = 32'h0010_1010;

  // Next-release unit ranges: AVS and governor (DVFS domain k at 0x100 k), cluster (cluster k at
  // 0x20 k), energy (power domain d at 0x20 d) and second energy range (DVFS domain k at 0x80 k)
  localparam logic [15:0] AVS_BASE = 16'h3000;
  localparam logic [15:0] GOV_BASE = 16'h3400;
  localparam logic [15:0] CLUSTER_BASE = 16'h3800;
  localparam logic [15:0] ENERGY_BASE = 16'h3C00;
  localparam logic [15:0] ENERGY2_BASE = 16'h4000;
  localparam logic [7:0] AVS_CTRL = 8'h00;  // RW [0] enable
  localparam logic [7:0] AVS_TIMING = 8'h04;  // RW
  localparam logic [7:0] AVS_STATUS = 8'h08;  // RO
  localparam logic [7:0] AVS_EVT = 8'h0C;  // W1C
  localparam logic [7:0] AVS_CNT0 = 8'h10;  // RO monitor m at + 4 m
  localparam logic [7:0] AVS_TGT0 = 8'h40;  // RW point i at + 4 i
  localparam logic [7:0] AVS_VLIM0 = 8'h80;  // RW
  localparam logic [7:0] AVS_OFS0 = 8'hC0;  // RW [8:0]
  localparam logic [31:0] AVS_TIMING_RST = 32'h0100_0040;
  localparam logic [31:0] AVS_TGT_RST = 32'hFFFF_0000;
  localparam logic [31:0] AVS_VLIM_RST = 32'h0000_FF00;
  localparam logic [7:0] GOV_CTRL = 8'h00;  // RW
  localparam logic [7:0] GOV_THR = 8'h04;  // RW
  localparam logic [7:0] GOV_HYST = 8'h08;  // RW
  localparam logic [7:0] GOV_PTS = 8'h0C;  // RW
  localparam logic [7:0] GOV_STATUS = 8'h10;  // RO
  localparam logic [7:0] GOV_BUSY = 8'h14;  // RO
  localparam logic [7:0] GOV_DECS = 8'h18;  // RO
  localparam logic [7:0] GOV_EVT = 8'h1C;  // W1C
  localparam logic [7:0] GOV_CMD = 8'h20;  // CMD
  localparam logic [31:0] GOV_THR_RST = 32'h0040_00C0;
  localparam logic [31:0] GOV_HYST_RST = 32'h0000_0401;
  localparam logic [4:0] CL_CTRL = 5'h00;  // RW
  localparam logic [4:0] CL_MEMBERS = 5'h04;  // RW
  localparam logic [4:0] CL_HYST = 5'h08;  // RW
  localparam logic [4:0] CL_STATUS = 5'h0C;  // RO
  localparam logic [4:0] CL_MDOWN = 5'h10;  // RO
  localparam logic [4:0] CL_COUNT = 5'h14;  // RO
  localparam logic [4:0] CL_EVT = 5'h18;  // W1C
  localparam logic [4:0] CL_CMD = 5'h1C;  // CMD
  localparam logic [4:0] EN_CNT_LO = 5'h00;  // RO
  localparam logic [4:0] EN_CNT_HI = 5'h04;  // RO
  localparam logic [4:0] EN_W_ON = 5'h08;  // RW
  localparam logic [4:0] EN_W_RET = 5'h0C;  // RW
  localparam logic [4:0] EN_W_OFF = 5'h10;  // RW [15:0]
  localparam logic [4:0] EN_CMD = 5'h14;  // CMD
  localparam logic [4:0] EN_PW = 5'h18;  // RO
  localparam logic [31:0] EN_W_ON_RST = 32'h0040_0100;
  localparam logic [31:0] EN_W_RET_RST = 32'h0010_0004;
  localparam logic [6:0] EB_CTRL = 7'h00;  // RW
  localparam logic [6:0] EB_GROUP = 7'h04;  // RW
  localparam logic [6:0] EB_BUDGET = 7'h08;  // RW
  localparam logic [6:0] EB_RELEASE = 7'h0C;  // RW
  localparam logic [6:0] EB_STATUS = 7'h10;  // RO
  localparam logic [6:0] EB_EVT = 7'h14;  // W1C
  localparam logic [6:0] EB_LAST_LO = 7'h18;  // RO
  localparam logic [6:0] EB_LAST_HI = 7'h1C;  // RO
  localparam logic [6:0] EB_PF0 = 7'h20;  // RW points 2j, 2j + 1 at + 4 j
  localparam logic [31:0] EB_CTRL_RST = 32'h0100_1000;
  localparam logic [31:0] EB_PF_RST = 32'h0100_0100;

  // Release-after-the-next unit ranges: system power-state controller (row r at SYS_ROW0 +
  // SYS_ROW_STRIDE * r), wake-up timer (comparator j at WK_CMP0 + WK_CMP_STRIDE * j) and debug
  // power requests
  localparam logic [15:0] SYS_BASE = 16'h4400;
  localparam logic [15:0] WKUP_BASE = 16'h4800;
  localparam logic [15:0] DBG_BASE = 16'h4C00;
  localparam logic [9:0] SYS_CTRL = 10'h000;  // RW [0] SLEEP_EN, [1] PARTIAL_BACK, [10:8] row
  localparam logic [9:0] SYS_CMD = 10'h004;  // CMD [2:0] row, [8] HOLD, [31] RELEASE
  localparam logic [9:0] SYS_WAKE_EN = 10'h008;  // RW bit per wake input
  localparam logic [9:0] SYS_WAKE_SRC = 10'h00C;  // RW [7:0] comparators, [16] S, [17] NS line
  localparam logic [9:0] SYS_STATUS = 10'h010;  // RO
  localparam logic [9:0] SYS_PARTIAL = 10'h014;  // RO bit per power domain
  localparam logic [9:0] SYS_COUNT = 10'h018;  // RO [15:0] sleep entries, [31:16] partial
  localparam logic [9:0] SYS_EVT = 10'h01C;  // W1C [0] MOVE_DONE .. [3] CMD_ERR
  localparam logic [9:0] SYS_ROW0 = 10'h100;
  localparam logic [9:0] SYS_ROW_STRIDE = 10'h020;
  localparam logic [4:0] SYS_ROW_MASK = 5'h00;  // RW bit per power domain
  localparam logic [4:0] SYS_ROW_CFG = 5'h04;  // RW [2:0] wake row, [11:8] DVFS domains
  localparam logic [4:0] SYS_ROW_OPP = 5'h08;  // RW [4k+3:4k] point of DVFS domain k
  localparam logic [4:0] SYS_ROW_MODE0 = 5'h10;  // RW [2d+1:2d] mode of domain d < 16
  localparam logic [4:0] SYS_ROW_MODE1 = 5'h14;  // RW domains 16 and up
  localparam int unsigned SYS_CTRL_SLEEP_EN = 0;
  localparam int unsigned SYS_CTRL_PARTIAL_BACK = 1;
  localparam int unsigned SYS_CTRL_ROW_LSB = 8;  // [10:8]
  localparam int unsigned SYS_CMD_HOLD = 8;
  localparam int unsigned SYS_CMD_RELEASE = 31;
  localparam int unsigned SYS_SRC_IRQ_S = 16;
  localparam int unsigned SYS_SRC_IRQ_NS = 17;
  localparam int unsigned SYS_ST_ENTRY = 8;
  localparam int unsigned SYS_ST_EXIT = 9;
  localparam int unsigned SYS_ST_PARTIAL = 10;
  localparam int unsigned SYS_ST_SLEEP = 11;
  localparam int unsigned SYS_ST_HOLD = 12;
  localparam int unsigned SYS_ST_REQ = 13;
  localparam int unsigned SYS_ST_CAUSE_LSB = 16;  // [20:16]
  localparam int unsigned SYS_EVT_MOVE_DONE = 0;
  localparam int unsigned SYS_EVT_WAKE_DONE = 1;
  localparam int unsigned SYS_EVT_PARTIAL = 2;
  localparam int unsigned SYS_EVT_CMD_ERR = 3;
  localparam logic [9:0] WK_TS_LO = 10'h000;  // RO timestamp [31:0], loads the secure snapshot
  localparam logic [9:0] WK_TS_HI = 10'h004;  // RO the secure snapshot of [63:32]
  localparam logic [9:0] WK_TS_NS_LO = 10'h008;  // RO as WK_TS_LO, the non-secure snapshot
  localparam logic [9:0] WK_TS_NS_HI = 10'h00C;  // RO the non-secure snapshot
  localparam logic [9:0] WK_CMP0 = 10'h040;
  localparam logic [9:0] WK_CMP_STRIDE = 10'h020;
  localparam logic [4:0] WK_CTRL = 5'h00;  // RW [0] enable, [1] periodic
  localparam logic [4:0] WK_VAL_LO = 5'h04;  // RW
  localparam logic [4:0] WK_VAL_HI = 5'h08;  // RW
  localparam logic [4:0] WK_IVAL = 5'h0C;  // RW interval (0 as 1)
  localparam logic [4:0] WK_MASK = 5'h10;  // RW bit per power domain
  localparam logic [4:0] WK_EVT = 5'h14;  // W1C [0] match, [1] late
  localparam logic [9:0] DBG_REQ = 10'h000;  // RO bit per domain: synchronized request
  localparam logic [9:0] DBG_ACK = 10'h004;  // RO bit per domain: acknowledge
  localparam logic [9:0] DBG_EVT = 10'h008;  // W1C bit per domain

  // Features after release 2.0 (specification: shared definitions, statistics unit, transition
  // trace buffer): statistics range (12; power domain d's block at ST_STRIDE * d, the globals at
  // 0x300) and trace range (13, secure only)
  localparam logic [15:0] STATS_BASE = 16'h5000;
  localparam logic [15:0] TRACE_BASE = 16'h5400;
  localparam logic [9:0] ST_STRIDE = 10'h010;
  localparam logic [3:0] ST_SEL = 4'h0;  // RW [3:0] counter index
  localparam logic [3:0] ST_LO = 4'h4;  // RO bits 31:0 of the counter, takes the snapshot
  localparam logic [3:0] ST_HI = 4'h8;  // RO [15:0] bits 47:32 of the snapshot, [31] its flag
  localparam logic [3:0] ST_CMD = 4'hC;  // CMD [0] clear the domain's counters
  localparam logic [9:0] STATS_CTRL = 10'h300;  // RW [0] EN, [1] FREEZE
  localparam logic [9:0] STATS_CMD = 10'h304;  // CMD [0] clear every domain
  localparam logic [9:0] STATS_STATUS = 10'h308;  // RO [0] INIT_DONE, [1] counting
  localparam logic [9:0] TR_CTRL = 10'h000;  // RW [0] EN, [1] STOP, [2] TRIG_EN
  localparam logic [9:0] TR_TYPE_EN = 10'h004;  // RW bit per record type 0 to 12
  localparam logic [9:0] TR_PD_MASK = 10'h008;  // RW bit per power domain
  localparam logic [9:0] TR_TRIG_TYPES = 10'h00C;  // RW bit per record type
  localparam logic [9:0] TR_TRIG_POST = 10'h010;  // RW [15:0]
  localparam logic [9:0] TR_STATUS = 10'h014;  // RO
  localparam logic [9:0] TR_TRIG_POS = 10'h018;  // RO [15:0] word, [31] valid
  localparam logic [9:0] TR_LOST = 10'h01C;  // RO [15:0] saturating
  localparam logic [9:0] TR_RPTR = 10'h020;  // RW [AW-1:0], a write fetches
  localparam logic [9:0] TR_DATA_LO = 10'h024;  // RO
  localparam logic [9:0] TR_DATA_HI = 10'h028;  // RO, the read advances RPTR and fetches
  localparam logic [9:0] TR_CMD = 10'h02C;  // CMD [0] restart, [1] clear TR_LOST
  localparam logic [9:0] TR_INFO = 10'h030;  // RO [15:0] depth, [23:16] sources
  localparam logic [31:0] TR_TYPE_EN_RST = 32'h0000_1FFF;
  // Records of the trace's RAM: Phone 1,024, Bring-up 128 (trace section, parameters)
`ifdef ARP_CFG_PHONE
  localparam int unsigned TRACE_DEPTH = 1024;
`else
  localparam int unsigned TRACE_DEPTH = 128;
`endif

  // Clock frequency monitors (specification: clock frequency monitors, registers): range 14;
  // PLL p's monitor block at CM_M_STRIDE * p, the reference clock's at CM_REF_BASE
  localparam logic [15:0] CLKMON_BASE = 16'h5800;
  localparam logic [9:0] CM_M_STRIDE = 10'h020;
  localparam logic [9:0] CM_REF_BASE = 10'h100;
  localparam logic [4:0] CM_CTRL = 5'h00;  // RW [0] EN, [1] FB_EN (PLL monitors), [7:4] RUN
  localparam logic [4:0] CM_WIN = 5'h04;  // RW [15:0] window, aon_clk cycles (below 32 as 32)
  localparam logic [4:0] CM_LOW = 5'h08;  // RW [19:0] low limit
  localparam logic [4:0] CM_HIGH = 5'h0C;  // RW [19:0] high limit
  localparam logic [4:0] CM_STATUS = 5'h10;  // RO the last decision
  localparam logic [4:0] CM_EVT = 5'h14;  // W1C [0] RANGE, [1] NO_EDGE
  localparam logic [31:0] CM_WIN_RST = 32'h0000_0400;
  localparam logic [31:0] CM_HIGH_RST = 32'h000F_FFFF;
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

  // Security range (every register secure only)
  localparam logic [15:0] SEC_BASE = 16'h2C00;
  localparam logic [9:0] SEC_CTRL = 10'h000;  // RW [0] ERR_EN
  localparam logic [9:0] SEC_LOCK = 10'h004;  // RW [0] lock: set by a one, cleared by power-on
  localparam logic [9:0] SEC_PD_NS = 10'h008;  // RW bit per power domain: 1 non-secure
  localparam logic [9:0] SEC_DVFS_NS = 10'h00C;  // RW bit per DVFS domain
  localparam logic [9:0] SEC_PLL_NS = 10'h010;  // RW bit per PLL
  localparam logic [9:0] SEC_WKUP_NS = 10'h014;  // RW bit per wake-up timer comparator
  localparam logic [9:0] SEC_VIOL_INFO = 10'h020;  // RO [15:0] address, [16] write, [31] valid
  localparam logic [9:0] SEC_VIOL_COUNT = 10'h024;  // RO [7:0] saturating count
  localparam logic [9:0] SEC_VIOL_CLR = 10'h028;  // CMD [0] 1: clear the record and the count
  // RO read and clear: [15:0] address, [16] write, [27:20] count, [31] valid
  localparam logic [9:0] SEC_VIOL_POP = 10'h02C;
  localparam int unsigned SEC_POP_CNT_LSB = 20;
  localparam int unsigned SEC_CTRL_ERR_EN = 0;
  localparam int unsigned SEC_VIOL_WRITE = 16;
  localparam int unsigned SEC_VIOL_VALID = 31;
  localparam int unsigned SEC_VIOL_MAX = 255;

  // ---- Addresses ------------------------------------------------------------------------------
  function automatic logic [15:0] pd_reg(int unsigned d, logic [5:0] off);
    return 16'(PD_BASE + d * PD_STRIDE + off);
  endfunction

  function automatic logic [15:0] clk_reg(int unsigned c, logic [2:0] off);
    return 16'(CLK_BASE + c * CLK_STRIDE + off);
  endfunction

  function automatic logic [15:0] rst_reg(int unsigned r);
    return 16'(RST_BASE + r * RST_STRIDE);
  endfunction

  function automatic logic [15:0] pll_reg(int unsigned p, logic [3:0] off);
    return 16'(PLL_BASE + PLL_P_BASE + p * PLL_P_STRIDE + off);
  endfunction

  function automatic logic [15:0] dvfs_reg(int unsigned k, logic [7:0] off);
    return 16'(DVFS_BASE + k * DVFS_K_STRIDE + off);
  endfunction

  function automatic logic [15:0] dvfs_opp_reg(int unsigned k, int unsigned i);
    return 16'(DVFS_BASE + k * DVFS_K_STRIDE + DVFS_OPP0 + 4 * i);
  endfunction

  function automatic logic [15:0] sec_reg(logic [9:0] off);
    return 16'(SEC_BASE + off);
  endfunction

  function automatic logic [15:0] sys_reg(logic [9:0] off);
    return 16'(SYS_BASE + off);
  endfunction

  function automatic logic [15:0] sys_row_reg(int unsigned r, logic [4:0] off);
    return 16'(SYS_BASE + SYS_ROW0 + r * SYS_ROW_STRIDE + off);
  endfunction

  function automatic logic [15:0] wk_reg(logic [9:0] off);
    return 16'(WKUP_BASE + off);
  endfunction

  function automatic logic [15:0] wk_cmp_reg(int unsigned j, logic [4:0] off);
    return 16'(WKUP_BASE + WK_CMP0 + j * WK_CMP_STRIDE + off);
  endfunction

  function automatic logic [15:0] dbg_reg(logic [9:0] off);
    return 16'(DBG_BASE + off);
  endfunction

  function automatic logic [15:0] st_reg(int unsigned d, logic [3:0] off);
    return 16'(STATS_BASE + d * ST_STRIDE + off);
  endfunction

  function automatic logic [15:0] stats_reg(logic [9:0] off);
    return 16'(STATS_BASE + off);
  endfunction

  function automatic logic [15:0] tr_reg(logic [9:0] off);
    return 16'(TRACE_BASE + off);
  endfunction

  // Register off of clock monitor m (m = NUM_PLL: the reference clock's monitor)
  function automatic logic [15:0] cm_reg(int unsigned m, logic [4:0] off);
    if (m >= arp_tb_cfg_pkg::NUM_PLL) return 16'(CLKMON_BASE + CM_REF_BASE + off);
    return 16'(CLKMON_BASE + m * CM_M_STRIDE + off);
  endfunction

  function automatic logic [15:0] ts_reg(int unsigned s, logic [3:0] off);
    return 16'(THERMAL_BASE + TS_S_BASE + s * TS_S_STRIDE + off);
  endfunction

endpackage
