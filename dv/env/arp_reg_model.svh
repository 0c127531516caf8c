// Register-map model, typed in from the specification's register section (names in
// arp_tb_reg_pkg): the access class of every address, including the PLL, DVFS and thermal ranges,
// the device channel timeout registers and the system state, wake-up timer and debug ranges,
// reset values, read-back masks of the read/write fields and their stored values.
// Dynamic read-only fields (status, events) are predicted by the reference model, not here, but
// for the wake-up timer and debug ranges, whose every register is predicted here at the cycle its
// read executes (live registers, from the facts the timer and debug reference models give).
class arp_reg_model;
  typedef enum {
    C_UNMAPPED,
    C_RW,
    C_RO,
    C_W1C,
    C_CMD,
    C_CHECKED
  } cls_e;

  // Kinds of register, for the reference model's dispatch
  typedef enum {
    K_NONE,
    K_ID,
    K_CONFIG0,
    K_CONFIG1,
    K_IRQ_RAW,
    K_IRQ_EN,
    K_IRQ_STATUS,
    K_PD_DONE,
    K_PD_DENY,
    K_PD_FAULT,
    K_PD_WAKE,
    K_WAKE_IN,
    K_INRUSH_BUDGET,
    K_INRUSH_AGE,
    K_INRUSH_STATUS,
    K_ACK_TIMEOUT,
    K_DLY_PRESCALE,
    K_DEP_STATUS,
    K_RST_REASON,
    K_SYS_RST,
    K_RST_STATUS,
    K_DEVCH_TIMEOUT,
    K_PD_DEVCH_TO,
    K_PD_FCLR_DONE,
    K_PD_FCLR_FAIL,
    K_PD_REQ,
    K_PD_CTRL,
    K_PD_STATUS,
    K_PD_FAULT_CLR,
    K_PD_SLOT,
    K_PD_WAKE_MASK,
    K_PD_WEIGHT,
    K_PD_DEP,
    K_PD_DLY,
    K_PD_TO_SLOT,
    K_CLK_CFG,
    K_CLK_STATUS,
    K_RST_CFG,
    K_PLL_TIMING,
    K_PLL_EVT,
    K_PLL_CTRL,
    K_PLL_STATUS,
    K_PLL_CMD,
    K_DVFS_REQ,
    K_DVFS_TIMING,
    K_DVFS_STATUS,
    K_DVFS_EVT,
    K_DVFS_CMD,
    K_DVFS_OPP,
    K_TH_CTRL,
    K_TH_PERIOD,
    K_TH_EMG_MASK,
    K_TH_EMG_TIMING,
    K_TH_TRIG,
    K_TH_STATUS,
    K_TH_EVT0,
    K_TH_EVT1,
    K_TH_MAP,
    K_TH_CAP,
    K_TS_THR,
    K_TS_CRIT,
    K_TS_HYST,
    K_TS_STATUS,
    K_SEC_CTRL,
    K_SEC_LOCK,
    K_SEC_PD_NS,
    K_SEC_DVFS_NS,
    K_SEC_PLL_NS,
    K_SEC_WKUP_NS,
    K_SEC_VIOL_INFO,
    K_SEC_VIOL_COUNT,
    K_SEC_VIOL_CLR,
    K_SEC_VIOL_POP,
    K_AVS_CTRL,
    K_AVS_TIMING,
    K_AVS_STATUS,
    K_AVS_EVT,
    K_AVS_CNT,
    K_AVS_TGT,
    K_AVS_VLIM,
    K_AVS_OFS,
    K_GOV_CTRL,
    K_GOV_THR,
    K_GOV_HYST,
    K_GOV_PTS,
    K_GOV_STATUS,
    K_GOV_BUSY,
    K_GOV_DECS,
    K_GOV_EVT,
    K_GOV_CMD,
    K_CL_CTRL,
    K_CL_MEMBERS,
    K_CL_HYST,
    K_CL_STATUS,
    K_CL_MDOWN,
    K_CL_COUNT,
    K_CL_EVT,
    K_CL_CMD,
    K_EN_CNT_LO,
    K_EN_CNT_HI,
    K_EN_W_ON,
    K_EN_W_RET,
    K_EN_W_OFF,
    K_EN_CMD,
    K_EN_PW,
    K_EB_CTRL,
    K_EB_GROUP,
    K_EB_BUDGET,
    K_EB_RELEASE,
    K_EB_STATUS,
    K_EB_EVT,
    K_EB_LAST_LO,
    K_EB_LAST_HI,
    K_EB_PF,
    K_SYS_CTRL,
    K_SYS_CMD,
    K_SYS_WAKE_EN,
    K_SYS_WAKE_SRC,
    K_SYS_STATUS,
    K_SYS_PARTIAL,
    K_SYS_COUNT,
    K_SYS_EVT,
    K_SYS_ROW_MASK,
    K_SYS_ROW_CFG,
    K_SYS_ROW_OPP,
    K_SYS_ROW_MODE0,
    K_SYS_ROW_MODE1,
    K_WK_TS_LO,
    K_WK_TS_HI,
    K_WK_TS_NS_LO,
    K_WK_TS_NS_HI,
    K_WK_CTRL,
    K_WK_VAL_LO,
    K_WK_VAL_HI,
    K_WK_IVAL,
    K_WK_MASK,
    K_WK_EVT,
    K_DBG_REQ,
    K_DBG_ACK,
    K_DBG_EVT,
    K_ST_SEL,
    K_ST_LO,
    K_ST_HI,
    K_ST_CMD,
    K_STATS_CTRL,
    K_STATS_CMD,
    K_STATS_STATUS,
    K_TR_CTRL,
    K_TR_TYPE_EN,
    K_TR_PD_MASK,
    K_TR_TRIG_TYPES,
    K_TR_TRIG_POST,
    K_TR_STATUS,
    K_TR_TRIG_POS,
    K_TR_LOST,
    K_TR_RPTR,
    K_TR_DATA_LO,
    K_TR_DATA_HI,
    K_TR_CMD,
    K_TR_INFO,
    // Full-queue stall bound and droop throttle
    K_QSTALL_LIMIT,
    K_PD_QOVF,
    K_DVFS_DROOP,
    K_DVFS_DROOP_CNT,
    // Clock frequency monitors (range 14): CM_CTRL of a PLL's monitor and of the reference
    // clock's (no FB_EN), CM_WIN, CM_LOW, CM_HIGH, CM_STATUS, CM_EVT
    K_CM_CTRL,
    K_CM_CTRL_REF,
    K_CM_WIN,
    K_CM_LOW,
    K_CM_HIGH,
    K_CM_STATUS,
    K_CM_EVT
  } kind_e;

  // Resource of a register (specification: register section, "Security split"): public, secure
  // only, a power domain, DVFS domain, PLL or wake-up timer comparator (its attribute decides),
  // split by field (a bit per power domain, per reset domain or per PLL), or banked by world (the
  // interrupt registers)
  typedef enum {
    R_PUBLIC,
    R_SECURE,
    R_PD,
    R_DVFS,
    R_PLL,
    R_WKUP,
    R_SPLIT_PD,
    R_SPLIT_RST,
    R_SPLIT_PLL,
    R_BANKED
  } res_e;

  // Security verdict of one access, before it is made
  typedef struct {
    bit          derr;    // decode error in apb_clk: PSLVERR, no effect, no violation
    bit          viol;    // a violation: recorded, SEC_VIOL pulsed
    bit          err;     // PSLVERR expected
    bit          ignore;  // the command has no effect; a read returns zero
    bit          banked;  // an interrupt register: the bank of the access's world
    logic [31:0] vis;     // bits of the register the access reaches (others read zero)
  } sec_pred_t;

  // Stored read/write values, by word address
  logic [31:0] rw_val[int unsigned];
  int unsigned version;  // counts every change of a stored value (for users that cache values)
  // Register groups that the specification reserves until their unit is built: while a flag is
  // clear its addresses decode as unmapped (PSLVERR), as the register section states.
  bit has_devch_to;  // DEVCH_TIMEOUT, PD_DEVCH_TO, PD_TO_SLOT
  bit has_fclr;  // PD_FCLR_DONE, PD_FCLR_FAIL and interrupt sources FCLR_DONE, FCLR_FAIL
  bit has_pll;  // PLL range
  bit has_dvfs;  // DVFS range
  bit has_thermal;  // thermal range
  bit slot3_as_absent;  // a PD_SLOT field written 3 stores 0 (absent)
  bit has_sec;  // security split: security range, PPROT[1] checked, interrupt banks
  bit has_sec_pop;  // SEC_VIOL_POP, the violation record's read and clear
  // Next-release unit ranges, each decoded while its register file is wired
  bit has_avs;
  bit has_gov;
  bit has_cluster;
  bit has_energy;  // both energy ranges
  bit has_pd_abort;  // PD_CTRL [3] abort enable (policy unit abort)
  // Release-after-the-next unit ranges: system power-state controller (range 9, source 20),
  // wake-up timer (range 10, source 21), debug power requests (range 11, source 22)
  bit has_sys;
  bit has_wkup;
  bit has_dbg;
  // Features after release 2.0: statistics unit (range 12) and trace buffer (range 13, interrupt
  // source 25)
  bit has_stats;
  bit has_trace;
  // After release 2.0: the full-queue stall bound (QSTALL_LIMIT, PD_QOVF, source 23) and the
  // droop throttle (DVFS_DROOP, DVFS_DROOP_CNT in each DVFS domain's block)
  bit has_qbound;
  bit has_droop;
  // Clock frequency monitors: interrupt source 24 (CLKMON) and range 14
  bit has_clkmon_irq;
  bit has_clkmon;
  // Security state that is no read/write register value: IRQ_EN of the non-secure bank, the
  // SEC_VIOL pending bit (a secure-only source), violations predicted since reset, and whether a
  // non-secure access or attribute occurred since reset (the interrupt banks then differ from the
  // first release's single view)
  logic [31:0] irq_en_ns;
  bit viol_pend;
  int unsigned n_viol;
  bit ns_seen;

  function new();
    slot3_as_absent = 1'b1;
    has_devch_to    = 1'b1;
    has_fclr        = 1'b1;
    has_pll         = 1'b1;
    has_dvfs        = 1'b1;
    has_thermal     = 1'b1;
    has_sec         = 1'b1;
    // Off until the design serves it (its test sets it): with it clear the register decodes as
    // unmapped, as every other address of the range past SEC_VIOL_CLR
    has_sec_pop     = 1'b1;
    has_avs         = 1'b1;
    has_gov         = 1'b1;
    has_cluster     = 1'b1;
    has_energy      = 1'b1;
    has_pd_abort    = 1'b1;
    has_sys         = 1'b1;
    has_wkup        = 1'b1;
    has_dbg         = 1'b1;
    has_stats       = 1'b1;
    has_trace       = 1'b1;
    has_qbound      = 1'b1;
    has_droop       = 1'b1;
    has_clkmon_irq  = 1'b1;
    has_clkmon      = 1'b1;
    reset();
  endfunction

  // Decodes an address: class, kind and the index of the domain, clock, reset domain, PLL, DVFS
  // domain or sensor (for an operating point: index k * 16 + i).
  function void decode(logic [15:0] addr, output cls_e cls, output kind_e kind,
                       output int unsigned idx);
    logic [15:0] a;
    logic [ 9:0] u;
    a    = {addr[15:2], 2'b00};
    u    = a[9:0];
    idx  = 0;
    kind = K_NONE;
    cls  = C_UNMAPPED;
    if (a < 16'h0100) begin
      case (a)
        REG_ID:            kind = K_ID;
        REG_CONFIG0:       kind = K_CONFIG0;
        REG_CONFIG1:       kind = K_CONFIG1;
        REG_IRQ_RAW:       kind = K_IRQ_RAW;
        REG_IRQ_EN:        kind = K_IRQ_EN;
        REG_IRQ_STATUS:    kind = K_IRQ_STATUS;
        REG_PD_DONE:       kind = K_PD_DONE;
        REG_PD_DENY:       kind = K_PD_DENY;
        REG_PD_FAULT:      kind = K_PD_FAULT;
        REG_PD_WAKE:       kind = K_PD_WAKE;
        REG_WAKE_IN:       kind = K_WAKE_IN;
        REG_INRUSH_BUDGET: kind = K_INRUSH_BUDGET;
        REG_INRUSH_AGE:    kind = K_INRUSH_AGE;
        REG_INRUSH_STATUS: kind = K_INRUSH_STATUS;
        REG_ACK_TIMEOUT:   kind = K_ACK_TIMEOUT;
        REG_DLY_PRESCALE:  kind = K_DLY_PRESCALE;
        REG_DEP_STATUS:    kind = K_DEP_STATUS;
        REG_RST_REASON:    kind = K_RST_REASON;
        REG_SYS_RST:       kind = K_SYS_RST;
        REG_RST_STATUS:    kind = K_RST_STATUS;
        REG_DEVCH_TIMEOUT: if (has_devch_to) kind = K_DEVCH_TIMEOUT;
        REG_PD_DEVCH_TO:   if (has_devch_to) kind = K_PD_DEVCH_TO;
        REG_PD_FCLR_DONE:  if (has_fclr) kind = K_PD_FCLR_DONE;
        REG_PD_FCLR_FAIL:  if (has_fclr) kind = K_PD_FCLR_FAIL;
        REG_QSTALL_LIMIT:  if (has_qbound) kind = K_QSTALL_LIMIT;
        REG_PD_QOVF:       if (has_qbound) kind = K_PD_QOVF;
        default:           kind = K_NONE;
      endcase
    end else if (a >= PD_BASE && a < PD_BASE + 32 * PD_STRIDE) begin
      idx = (a - PD_BASE) / PD_STRIDE;
      if (idx < arp_tb_cfg_pkg::NUM_PD) begin
        case (6'((a - PD_BASE) % PD_STRIDE))
          PD_REQ:                             kind = K_PD_REQ;
          PD_CTRL:                            kind = K_PD_CTRL;
          PD_STATUS:                          kind = K_PD_STATUS;
          PD_FAULT_CLR:                       kind = K_PD_FAULT_CLR;
          PD_SLOT:                            kind = K_PD_SLOT;
          PD_WAKE_MASK:                       kind = K_PD_WAKE_MASK;
          PD_WEIGHT:                          kind = K_PD_WEIGHT;
          PD_DEP:                             kind = K_PD_DEP;
          PD_DLY0, PD_DLY1, PD_DLY2, PD_DLY3: kind = K_PD_DLY;
          PD_TO_SLOT:                         if (has_devch_to) kind = K_PD_TO_SLOT;
          default:                            kind = K_NONE;
        endcase
      end
    end else if (a >= CLK_BASE && a < CLK_BASE + 64 * CLK_STRIDE) begin
      idx = (a - CLK_BASE) / CLK_STRIDE;
      if (idx < arp_tb_cfg_pkg::NUM_CLK) kind = (a[2] == 1'b0) ? K_CLK_CFG : K_CLK_STATUS;
    end else if (a >= RST_BASE && a < RST_BASE + 32 * RST_STRIDE) begin
      idx = (a - RST_BASE) / RST_STRIDE;
      if (idx < arp_tb_cfg_pkg::NUM_RST) kind = K_RST_CFG;
    end else if (a >= PLL_BASE && a < PLL_BASE + UNIT_RANGE && has_pll) begin
      if (u == PLL_TIMING) kind = K_PLL_TIMING;
      else if (u == PLL_EVT) kind = K_PLL_EVT;
      else if (u[9:7] == PLL_P_BASE[9:7] && u[6:4] < arp_tb_cfg_pkg::NUM_PLL) begin
        idx = u[6:4];
        case (u[3:0])
          PLL_CTRL:   kind = K_PLL_CTRL;
          PLL_STATUS: kind = K_PLL_STATUS;
          PLL_CMD:    kind = K_PLL_CMD;
          default:    kind = K_NONE;
        endcase
      end
    end else if (a >= DVFS_BASE && a < DVFS_BASE + UNIT_RANGE && has_dvfs) begin
      idx = u[9:8];
      if (idx < arp_tb_cfg_pkg::NUM_DVFS) begin
        if (u[7:6] == DVFS_OPP0[7:6]) begin
          if (u[5:2] < arp_tb_cfg_pkg::NUM_OPP) begin
            kind = K_DVFS_OPP;
            idx  = idx * 16 + u[5:2];
          end
        end else begin
          case (u[7:0])
            DVFS_REQ:       kind = K_DVFS_REQ;
            DVFS_TIMING:    kind = K_DVFS_TIMING;
            DVFS_STATUS:    kind = K_DVFS_STATUS;
            DVFS_EVT:       kind = K_DVFS_EVT;
            DVFS_CMD:       kind = K_DVFS_CMD;
            DVFS_DROOP:     if (has_droop) kind = K_DVFS_DROOP;
            DVFS_DROOP_CNT: if (has_droop) kind = K_DVFS_DROOP_CNT;
            default:        kind = K_NONE;
          endcase
        end
      end
    end else if (a >= AVS_BASE && a < AVS_BASE + UNIT_RANGE && has_avs) begin
      idx = u[9:8];
      if (idx < arp_tb_cfg_pkg::NUM_DVFS) begin
        case (u[7:6])
          2'd0: begin
            case (u[7:0])
              AVS_CTRL:   kind = K_AVS_CTRL;
              AVS_TIMING: kind = K_AVS_TIMING;
              AVS_STATUS: kind = K_AVS_STATUS;
              AVS_EVT:    kind = K_AVS_EVT;
              default: begin
                if (u[5:2] >= 4 && u[5:2] - 4 < arp_tb_cfg_pkg::NUM_ROSC) begin
                  kind = K_AVS_CNT;
                  idx  = idx * 16 + u[5:2] - 4;
                end
              end
            endcase
          end
          default: begin
            if (u[5:2] < arp_tb_cfg_pkg::NUM_OPP) begin
              kind = (u[7:6] == 2'd1) ? K_AVS_TGT : ((u[7:6] == 2'd2) ? K_AVS_VLIM : K_AVS_OFS);
              idx  = idx * 16 + u[5:2];
            end
          end
        endcase
      end
    end else if (a >= GOV_BASE && a < GOV_BASE + UNIT_RANGE && has_gov) begin
      idx = u[9:8];
      if (idx < arp_tb_cfg_pkg::NUM_DVFS) begin
        case (u[7:0])
          GOV_CTRL:   kind = K_GOV_CTRL;
          GOV_THR:    kind = K_GOV_THR;
          GOV_HYST:   kind = K_GOV_HYST;
          GOV_PTS:    kind = K_GOV_PTS;
          GOV_STATUS: kind = K_GOV_STATUS;
          GOV_BUSY:   kind = K_GOV_BUSY;
          GOV_DECS:   kind = K_GOV_DECS;
          GOV_EVT:    kind = K_GOV_EVT;
          GOV_CMD:    kind = K_GOV_CMD;
          default:    kind = K_NONE;
        endcase
      end
    end else if (a >= CLUSTER_BASE && a < CLUSTER_BASE + UNIT_RANGE && has_cluster) begin
      idx = u[9:5];
      if (idx < arp_tb_cfg_pkg::NUM_CLUSTER) begin
        case (u[4:0])
          CL_CTRL:    kind = K_CL_CTRL;
          CL_MEMBERS: kind = K_CL_MEMBERS;
          CL_HYST:    kind = K_CL_HYST;
          CL_STATUS:  kind = K_CL_STATUS;
          CL_MDOWN:   kind = K_CL_MDOWN;
          CL_COUNT:   kind = K_CL_COUNT;
          CL_EVT:     kind = K_CL_EVT;
          CL_CMD:     kind = K_CL_CMD;
          default:    kind = K_NONE;
        endcase
      end
    end else if (a >= ENERGY_BASE && a < ENERGY_BASE + UNIT_RANGE && has_energy) begin
      idx = u[9:5];
      if (idx < arp_tb_cfg_pkg::NUM_PD) begin
        case (u[4:0])
          EN_CNT_LO: kind = K_EN_CNT_LO;
          EN_CNT_HI: kind = K_EN_CNT_HI;
          EN_W_ON:   kind = K_EN_W_ON;
          EN_W_RET:  kind = K_EN_W_RET;
          EN_W_OFF:  kind = K_EN_W_OFF;
          EN_CMD:    kind = K_EN_CMD;
          EN_PW:     kind = K_EN_PW;
          default:   kind = K_NONE;
        endcase
      end
    end else if (a >= ENERGY2_BASE && a < ENERGY2_BASE + UNIT_RANGE && has_energy) begin
      idx = u[9:7];
      if (idx < arp_tb_cfg_pkg::NUM_DVFS) begin
        if (u[6:5] != 2'd0) begin
          // EB_PF_j: points 2j and 2j + 1, j < NUM_OPP / 2 rounded up
          if (2 * (u[6:2] - 8) < arp_tb_cfg_pkg::NUM_OPP) begin
            kind = K_EB_PF;
            idx  = idx * 16 + u[6:2] - 8;
          end
        end else begin
          case (u[6:0])
            EB_CTRL:    kind = K_EB_CTRL;
            EB_GROUP:   kind = K_EB_GROUP;
            EB_BUDGET:  kind = K_EB_BUDGET;
            EB_RELEASE: kind = K_EB_RELEASE;
            EB_STATUS:  kind = K_EB_STATUS;
            EB_EVT:     kind = K_EB_EVT;
            EB_LAST_LO: kind = K_EB_LAST_LO;
            EB_LAST_HI: kind = K_EB_LAST_HI;
            default:    kind = K_NONE;
          endcase
        end
      end
    end else if (a >= SYS_BASE && a < SYS_BASE + UNIT_RANGE && has_sys) begin
      // Globals, then row r < NUM_SYS_ROW at 0x100 + 0x20 r; SYS_ROW_MODE1 only with more than 16
      // power domains
      if (u < SYS_ROW0) begin
        case (u)
          SYS_CTRL:     kind = K_SYS_CTRL;
          SYS_CMD:      kind = K_SYS_CMD;
          SYS_WAKE_EN:  kind = K_SYS_WAKE_EN;
          SYS_WAKE_SRC: kind = K_SYS_WAKE_SRC;
          SYS_STATUS:   kind = K_SYS_STATUS;
          SYS_PARTIAL:  kind = K_SYS_PARTIAL;
          SYS_COUNT:    kind = K_SYS_COUNT;
          SYS_EVT:      kind = K_SYS_EVT;
          default:      kind = K_NONE;
        endcase
      end else begin
        idx = (u - SYS_ROW0) / SYS_ROW_STRIDE;
        if (idx < arp_tb_cfg_pkg::NUM_SYS_ROW) begin
          case (5'(u - SYS_ROW0))
            SYS_ROW_MASK:  kind = K_SYS_ROW_MASK;
            SYS_ROW_CFG:   kind = K_SYS_ROW_CFG;
            SYS_ROW_OPP:   kind = K_SYS_ROW_OPP;
            SYS_ROW_MODE0: kind = K_SYS_ROW_MODE0;
            SYS_ROW_MODE1: if (arp_tb_cfg_pkg::NUM_PD > 16) kind = K_SYS_ROW_MODE1;
            default:       kind = K_NONE;
          endcase
        end
      end
    end else if (a >= WKUP_BASE && a < WKUP_BASE + UNIT_RANGE && has_wkup) begin
      // The timestamp words, then comparator j < NUM_WKUP_CMP at 0x40 + 0x20 j
      if (u < WK_CMP0) begin
        case (u)
          WK_TS_LO:    kind = K_WK_TS_LO;
          WK_TS_HI:    kind = K_WK_TS_HI;
          WK_TS_NS_LO: kind = K_WK_TS_NS_LO;
          WK_TS_NS_HI: kind = K_WK_TS_NS_HI;
          default:     kind = K_NONE;
        endcase
      end else begin
        idx = (u - WK_CMP0) / WK_CMP_STRIDE;
        if (idx < arp_tb_cfg_pkg::NUM_WKUP_CMP) begin
          case (5'(u - WK_CMP0))
            WK_CTRL:   kind = K_WK_CTRL;
            WK_VAL_LO: kind = K_WK_VAL_LO;
            WK_VAL_HI: kind = K_WK_VAL_HI;
            WK_IVAL:   kind = K_WK_IVAL;
            WK_MASK:   kind = K_WK_MASK;
            WK_EVT:    kind = K_WK_EVT;
            default:   kind = K_NONE;
          endcase
        end
      end
    end else if (a >= DBG_BASE && a < DBG_BASE + UNIT_RANGE && has_dbg) begin
      case (u)
        DBG_REQ: kind = K_DBG_REQ;
        DBG_ACK: kind = K_DBG_ACK;
        DBG_EVT: kind = K_DBG_EVT;
        default: kind = K_NONE;
      endcase
    end else if (a >= STATS_BASE && a < STATS_BASE + UNIT_RANGE && has_stats) begin
      // Power domain d's block at 0x10 d below 0x200, the globals at 0x300
      if (u[9] == 1'b0) begin
        idx = u[8:4];
        if (idx < arp_tb_cfg_pkg::NUM_PD) begin
          case (u[3:0])
            ST_SEL:  kind = K_ST_SEL;
            ST_LO:   kind = K_ST_LO;
            ST_HI:   kind = K_ST_HI;
            default: kind = K_ST_CMD;
          endcase
        end
      end else begin
        case (u)
          STATS_CTRL:   kind = K_STATS_CTRL;
          STATS_CMD:    kind = K_STATS_CMD;
          STATS_STATUS: kind = K_STATS_STATUS;
          default:      kind = K_NONE;
        endcase
      end
    end else if (a >= CLKMON_BASE && a < CLKMON_BASE + UNIT_RANGE && has_clkmon) begin
      // Monitor p's block of six words at CM_M_STRIDE * p, the reference clock's at CM_REF_BASE
      if (u >= CM_REF_BASE && u < CM_REF_BASE + 10'h18) idx = arp_tb_cfg_pkg::NUM_PLL;
      else if (u < CM_M_STRIDE * arp_tb_cfg_pkg::NUM_PLL && u % CM_M_STRIDE < 10'h18) begin
        idx = u / CM_M_STRIDE;
      end else idx = arp_tb_cfg_pkg::NUM_PLL + 1;
      if (idx <= arp_tb_cfg_pkg::NUM_PLL) begin
        case (5'(u % CM_M_STRIDE))
          CM_CTRL:   kind = (idx < arp_tb_cfg_pkg::NUM_PLL) ? K_CM_CTRL : K_CM_CTRL_REF;
          CM_WIN:    kind = K_CM_WIN;
          CM_LOW:    kind = K_CM_LOW;
          CM_HIGH:   kind = K_CM_HIGH;
          CM_STATUS: kind = K_CM_STATUS;
          CM_EVT:    kind = K_CM_EVT;
          default:   kind = K_NONE;
        endcase
      end
    end else if (a >= TRACE_BASE && a < TRACE_BASE + UNIT_RANGE && has_trace) begin
      case (u)
        TR_CTRL:       kind = K_TR_CTRL;
        TR_TYPE_EN:    kind = K_TR_TYPE_EN;
        TR_PD_MASK:    kind = K_TR_PD_MASK;
        TR_TRIG_TYPES: kind = K_TR_TRIG_TYPES;
        TR_TRIG_POST:  kind = K_TR_TRIG_POST;
        TR_STATUS:     kind = K_TR_STATUS;
        TR_TRIG_POS:   kind = K_TR_TRIG_POS;
        TR_LOST:       kind = K_TR_LOST;
        TR_RPTR:       kind = K_TR_RPTR;
        TR_DATA_LO:    kind = K_TR_DATA_LO;
        TR_DATA_HI:    kind = K_TR_DATA_HI;
        TR_CMD:        kind = K_TR_CMD;
        TR_INFO:       kind = K_TR_INFO;
        default:       kind = K_NONE;
      endcase
    end else if (a >= SEC_BASE && a < SEC_BASE + UNIT_RANGE && has_sec) begin
      case (u)
        SEC_CTRL:       kind = K_SEC_CTRL;
        SEC_LOCK:       kind = K_SEC_LOCK;
        SEC_PD_NS:      kind = K_SEC_PD_NS;
        SEC_DVFS_NS:    kind = K_SEC_DVFS_NS;
        SEC_PLL_NS:     kind = K_SEC_PLL_NS;
        SEC_WKUP_NS:    kind = K_SEC_WKUP_NS;
        SEC_VIOL_INFO:  kind = K_SEC_VIOL_INFO;
        SEC_VIOL_COUNT: kind = K_SEC_VIOL_COUNT;
        SEC_VIOL_CLR:   kind = K_SEC_VIOL_CLR;
        SEC_VIOL_POP:   if (has_sec_pop) kind = K_SEC_VIOL_POP;
        default:        kind = K_NONE;
      endcase
    end else if (a >= THERMAL_BASE && a < THERMAL_BASE + UNIT_RANGE && has_thermal) begin
      if (u[9:7] == TS_S_BASE[9:7]) begin
        idx = u[6:4];
        if (idx < arp_tb_cfg_pkg::NUM_SENSOR) begin
          case (u[3:0])
            TS_THR:  kind = K_TS_THR;
            TS_CRIT: kind = K_TS_CRIT;
            TS_HYST: kind = K_TS_HYST;
            default: kind = K_TS_STATUS;
          endcase
        end
      end else begin
        case (u)
          TH_CTRL:       kind = K_TH_CTRL;
          TH_PERIOD:     kind = K_TH_PERIOD;
          TH_EMG_MASK:   kind = K_TH_EMG_MASK;
          TH_EMG_TIMING: kind = K_TH_EMG_TIMING;
          TH_TRIG:       kind = K_TH_TRIG;
          TH_STATUS:     kind = K_TH_STATUS;
          TH_EVT0:       kind = K_TH_EVT0;
          TH_EVT1:       kind = K_TH_EVT1;
          TH_MAP:        kind = K_TH_MAP;
          TH_CAP:        kind = K_TH_CAP;
          default:       kind = K_NONE;
        endcase
      end
    end
    case (kind)
      K_NONE: cls = C_UNMAPPED;
      K_ID, K_CONFIG0, K_CONFIG1, K_IRQ_STATUS, K_WAKE_IN, K_INRUSH_STATUS, K_DEP_STATUS,
      K_RST_REASON, K_RST_STATUS, K_PD_STATUS, K_CLK_STATUS, K_PLL_STATUS, K_DVFS_STATUS,
      K_TH_STATUS, K_TS_STATUS, K_SEC_VIOL_INFO, K_SEC_VIOL_COUNT, K_SEC_VIOL_POP, K_AVS_STATUS,
      K_AVS_CNT,
      K_GOV_STATUS, K_GOV_BUSY, K_GOV_DECS, K_CL_STATUS, K_CL_MDOWN, K_CL_COUNT, K_EN_CNT_LO,
      K_EN_CNT_HI, K_EN_PW, K_EB_STATUS, K_EB_LAST_LO, K_EB_LAST_HI, K_SYS_STATUS,
      K_SYS_PARTIAL, K_SYS_COUNT, K_WK_TS_LO, K_WK_TS_HI, K_WK_TS_NS_LO, K_WK_TS_NS_HI,
      K_DBG_REQ, K_DBG_ACK, K_ST_LO, K_ST_HI, K_STATS_STATUS, K_TR_STATUS, K_TR_TRIG_POS,
      K_TR_LOST, K_TR_DATA_LO, K_TR_DATA_HI, K_TR_INFO, K_DVFS_DROOP_CNT, K_CM_STATUS:
      cls = C_RO;
      K_IRQ_RAW, K_PD_DONE, K_PD_DENY, K_PD_FAULT, K_PD_WAKE, K_PD_DEVCH_TO, K_PD_FCLR_DONE,
      K_PD_FCLR_FAIL, K_PD_TO_SLOT,
      K_PLL_EVT, K_DVFS_EVT, K_TH_EVT0, K_TH_EVT1, K_AVS_EVT, K_GOV_EVT, K_CL_EVT, K_EB_EVT,
      K_SYS_EVT, K_WK_EVT, K_DBG_EVT, K_PD_QOVF, K_CM_EVT:
      cls = C_W1C;
      K_SYS_RST, K_PD_REQ, K_PD_FAULT_CLR, K_PLL_CMD, K_DVFS_REQ, K_DVFS_CMD, K_TH_TRIG,
      K_SEC_VIOL_CLR, K_GOV_CMD, K_CL_CMD, K_EN_CMD, K_SYS_CMD, K_ST_CMD, K_STATS_CMD, K_TR_CMD:
      cls = C_CMD;
      K_PD_DEP: cls = C_CHECKED;
      default: cls = C_RW;
    endcase
  endfunction

  // Interrupt sources of this release (IRQ_RAW, IRQ_EN and IRQ_STATUS bits that exist).
  function logic [31:0] irq_mask();
    logic [31:0] m;
    m = 32'h0000_1FFF;
    if (has_fclr) m = m | (32'h1 << IRQ_FCLR_DONE) | (32'h1 << IRQ_FCLR_FAIL);
    if (has_sec) m = m | (32'h1 << IRQ_SEC_VIOL);
    if (has_avs) m = m | (32'h1 << IRQ_AVS);
    if (has_gov) m = m | (32'h1 << IRQ_GOV);
    if (has_cluster) m = m | (32'h1 << IRQ_CLUSTER);
    if (has_energy) m = m | (32'h1 << IRQ_ENERGY);
    if (has_sys) m = m | (32'h1 << IRQ_SYS);
    if (has_wkup) m = m | (32'h1 << IRQ_WKUP);
    if (has_dbg) m = m | (32'h1 << IRQ_DBG);
    if (has_trace) m = m | (32'h1 << IRQ_TRACE);
    if (has_qbound) m = m | (32'h1 << IRQ_QOVF);
    if (has_clkmon_irq) m = m | (32'h1 << IRQ_CLKMON);
    return m;
  endfunction

  // EB_PF_j of DVFS domain k (idx = 16 k + j): the upper half is point 2j + 1, stored only when
  // that point exists.
  function logic [31:0] eb_pf_mask(int unsigned idx);
    if (2 * (idx % 16) + 1 < arp_tb_cfg_pkg::NUM_OPP) return 32'hFFFF_FFFF;
    return 32'h0000_FFFF;
  endfunction

  // Read-only and event registers of the next-release units, which the reference model does not
  // predict (their own tests do).
  function bit unit_dynamic(kind_e k);
    return k inside {K_AVS_STATUS, K_AVS_EVT, K_AVS_CNT, K_AVS_OFS, K_GOV_STATUS, K_GOV_BUSY,
                     K_GOV_DECS, K_GOV_EVT, K_CL_STATUS, K_CL_MDOWN, K_CL_COUNT, K_CL_EVT,
                     K_EN_CNT_LO, K_EN_CNT_HI, K_EN_PW, K_EB_STATUS, K_EB_EVT, K_EB_LAST_LO,
                     K_EB_LAST_HI, K_ST_LO, K_ST_HI, K_STATS_STATUS, K_TR_STATUS, K_TR_TRIG_POS,
                     K_TR_LOST, K_TR_RPTR, K_TR_DATA_LO, K_TR_DATA_HI, K_TR_INFO,
                     K_CM_STATUS, K_CM_EVT};
  endfunction

  // Read-back mask of a read/write register.
  function logic [31:0] rw_mask(kind_e kind);
    logic [31:0] m;
    case (kind)
      K_IRQ_EN:        return irq_mask();
      K_INRUSH_BUDGET: return 32'h0000_03FF;
      K_INRUSH_AGE:    return 32'h0000_00FF;
      K_ACK_TIMEOUT:   return 32'h0000_FFFF;
      K_DLY_PRESCALE:  return 32'h0000_00FF;
      K_DEVCH_TIMEOUT: return 32'h0000_FFFF;
      K_PD_CTRL:       return has_pd_abort ? 32'hFFFF_003F : 32'hFFFF_0037;
      K_PD_SLOT:       return 32'((64'd1 << (2 * arp_tb_cfg_pkg::NUM_SLOT)) - 1);
      K_PD_WAKE_MASK:  return 32'((64'd1 << arp_tb_cfg_pkg::NUM_WAKE) - 1);
      K_PD_WEIGHT:     return 32'h0000_FFFF;
      K_PD_DLY:        return 32'hFFFF_FFFF;
      K_CLK_CFG:       return 32'h00FF_01FF;
      K_RST_CFG:       return 32'h0000_0107;
      K_PLL_TIMING:    return 32'hFFFF_FFFF;
      K_PLL_CTRL:      return 32'h0000_FF01;
      K_DVFS_TIMING:   return 32'hFFFF_FFFF;
      K_DVFS_OPP:      return 32'h000F_FFFF;
      K_TH_CTRL:       return 32'h0000_0700 | 32'((64'd1 << arp_tb_cfg_pkg::NUM_SENSOR) - 1);
      K_TH_PERIOD:     return 32'hFFFF_FFFF;
      K_TH_EMG_MASK:   return 32'((64'd1 << arp_tb_cfg_pkg::NUM_PD) - 1);
      K_TH_EMG_TIMING: return 32'hFFFF_FFFF;
      K_TH_MAP: begin
        m = '0;
        for (int s = 0; s < arp_tb_cfg_pkg::NUM_SENSOR; s++) begin
          for (int k = 0; k < arp_tb_cfg_pkg::NUM_DVFS; k++) m[4*s+k] = 1'b1;
        end
        return m;
      end
      K_TH_CAP:        return 32'((64'd1 << (8 * arp_tb_cfg_pkg::NUM_DVFS)) - 1);
      K_TS_THR:        return 32'h03FF_03FF;
      K_TS_CRIT:       return 32'h0000_03FF;
      K_TS_HYST:       return 32'h00FF_FFFF;
      K_SEC_CTRL:      return 32'h0000_0001;
      K_SEC_LOCK:      return 32'h0000_0001;
      K_SEC_PD_NS:     return 32'((64'd1 << arp_tb_cfg_pkg::NUM_PD) - 1);
      K_SEC_DVFS_NS:   return 32'((64'd1 << arp_tb_cfg_pkg::NUM_DVFS) - 1);
      K_SEC_PLL_NS:    return 32'((64'd1 << arp_tb_cfg_pkg::NUM_PLL) - 1);
      K_SEC_WKUP_NS:   return 32'((64'd1 << arp_tb_cfg_pkg::NUM_WKUP_CMP) - 1);
      // [0] enable, [5:4] up step, [15:8] monitor enable per monitor
      K_AVS_CTRL:      return 32'h0000_0031 | (32'((64'd1 << arp_tb_cfg_pkg::NUM_ROSC) - 1) << 8);
      K_AVS_TIMING:    return 32'hFFFF_FFFF;
      K_AVS_TGT:       return 32'hFFFF_FFFF;
      K_AVS_VLIM:      return 32'h0000_FFFF;
      K_AVS_OFS:       return 32'h0000_01FF;
      K_GOV_CTRL:      return 32'h0000_00F7;
      K_GOV_THR:       return 32'h01FF_01FF;
      K_GOV_HYST:      return 32'h0000_FFFF;
      K_GOV_PTS:       return 32'h000F_0F0F;
      K_CL_CTRL:       return 32'h0000_1F31;
      K_CL_MEMBERS:    return 32'((64'd1 << arp_tb_cfg_pkg::NUM_PD) - 1);
      K_CL_HYST:       return 32'h00FF_FFFF;
      K_EN_W_ON:       return 32'hFFFF_FFFF;
      K_EN_W_RET:      return 32'hFFFF_FFFF;
      K_EN_W_OFF:      return 32'h0000_FFFF;
      K_EB_CTRL:       return 32'h0F0F_1F01;
      K_EB_GROUP:      return 32'((64'd1 << arp_tb_cfg_pkg::NUM_PD) - 1);
      K_EB_BUDGET:     return 32'hFFFF_FFFF;
      K_EB_RELEASE:    return 32'hFFFF_FFFF;
      K_EB_PF:         return 32'hFFFF_FFFF;
      // System state range: fields past the configured counts read zero
      K_SYS_CTRL:      return 32'h0000_0703;
      K_SYS_WAKE_EN:   return 32'((64'd1 << arp_tb_cfg_pkg::NUM_WAKE) - 1);
      K_SYS_WAKE_SRC:  return 32'h0003_0000 | 32'((64'd1 << arp_tb_cfg_pkg::NUM_WKUP_CMP) - 1);
      K_SYS_ROW_MASK:  return 32'((64'd1 << arp_tb_cfg_pkg::NUM_PD) - 1);
      K_SYS_ROW_CFG:   return 32'h0000_0007 | (32'((64'd1 << arp_tb_cfg_pkg::NUM_DVFS) - 1) << 8);
      K_SYS_ROW_OPP:   return 32'((64'd1 << (4 * arp_tb_cfg_pkg::NUM_DVFS)) - 1);
      K_SYS_ROW_MODE0: begin
        if (arp_tb_cfg_pkg::NUM_PD >= 16) return 32'hFFFF_FFFF;
        return 32'((64'd1 << (2 * arp_tb_cfg_pkg::NUM_PD)) - 1);
      end
      K_SYS_ROW_MODE1: begin
        if (arp_tb_cfg_pkg::NUM_PD <= 16) return 32'h0;
        return 32'((64'd1 << (2 * (arp_tb_cfg_pkg::NUM_PD - 16))) - 1);
      end
      // Wake-up timer comparators
      K_WK_CTRL:       return 32'h0000_0003;
      K_WK_VAL_LO:     return 32'hFFFF_FFFF;
      K_WK_VAL_HI:     return 32'hFFFF_FFFF;
      K_WK_IVAL:       return 32'hFFFF_FFFF;
      K_WK_MASK:       return 32'((64'd1 << arp_tb_cfg_pkg::NUM_PD) - 1);
      // Statistics and trace ranges
      K_ST_SEL:        return 32'h0000_000F;
      K_STATS_CTRL:    return 32'h0000_0003;
      K_TR_CTRL:       return 32'h0000_0007;
      K_TR_TYPE_EN:    return TR_TYPE_EN_RST;
      K_TR_PD_MASK:    return 32'((64'd1 << arp_tb_cfg_pkg::NUM_PD) - 1);
      K_TR_TRIG_TYPES: return TR_TYPE_EN_RST;
      K_TR_TRIG_POST:  return 32'h0000_FFFF;
      K_TR_RPTR:       return 32'(TRACE_DEPTH - 1);
      // Stall bound and droop throttle
      K_QSTALL_LIMIT:  return QSTALL_LIMIT_MASK;
      K_DVFS_DROOP:    return DVFS_DROOP_MASK;
      K_CM_CTRL:       return 32'h0000_00F3;
      K_CM_CTRL_REF:   return 32'h0000_00F1;
      K_CM_WIN:        return 32'h0000_FFFF;
      K_CM_LOW:        return 32'h000F_FFFF;
      K_CM_HIGH:       return 32'h000F_FFFF;
      default:         return 32'h0;
    endcase
  endfunction

  // Reset value of a read/write register; idx as decode() returns it.
  function logic [31:0] rw_reset(kind_e kind, int unsigned idx = 0);
    logic [31:0] v;
    case (kind)
      K_INRUSH_BUDGET: return 32'h3FF;
      K_INRUSH_AGE: return 32'h40;
      K_ACK_TIMEOUT: return 32'h1000;
      K_PD_WEIGHT: return 32'h0101;
      K_CLK_CFG: return 32'h100;
      K_PD_SLOT: begin
        v = '0;
        for (int s = 0; s < arp_tb_cfg_pkg::NUM_SLOT; s++) begin
          v[2*s+:2] = arp_tb_cfg_pkg::slot_type_rst(s);
        end
        return v;
      end
      K_PLL_TIMING: return PLL_TIMING_RST;
      K_DVFS_TIMING: return DVFS_TIMING_RST;
      K_DVFS_OPP: begin
        // Voltage code 0x40 + 8 i, PLL setting 0, ratio minus one NUM_OPP - 1 - i
        v        = '0;
        v[7:0]   = 8'(8'h40 + 8 * (idx % 16));
        v[19:16] = 4'(arp_tb_cfg_pkg::NUM_OPP - 1 - (idx % 16));
        return v;
      end
      K_TH_CTRL: return 32'h200;
      K_TH_PERIOD: return TH_PERIOD_RST;
      K_TH_EMG_MASK: return rw_mask(K_TH_EMG_MASK);
      K_TH_EMG_TIMING: return TH_EMG_TIMING_RST;
      K_TH_MAP: return rw_mask(K_TH_MAP);
      K_TH_CAP: begin
        v = '0;
        for (int k = 0; k < arp_tb_cfg_pkg::NUM_DVFS; k++) begin
          v[8*k+:4]   = 4'(arp_tb_cfg_pkg::NUM_OPP / 2);
          v[8*k+4+:4] = 4'(arp_tb_cfg_pkg::NUM_OPP / 4);
        end
        return v;
      end
      K_TS_THR: return TS_THR_RST;
      K_TS_CRIT: return TS_CRIT_RST;
      K_TS_HYST: return TS_HYST_RST;
      K_AVS_CTRL: return 32'((64'd1 << arp_tb_cfg_pkg::NUM_ROSC) - 1) << 8;  // monitors enabled
      K_AVS_TIMING: return AVS_TIMING_RST;
      K_AVS_TGT: return AVS_TGT_RST;
      K_AVS_VLIM: return AVS_VLIM_RST;
      K_GOV_THR: return GOV_THR_RST;
      K_GOV_HYST: return GOV_HYST_RST;
      K_GOV_PTS: begin
        v        = '0;
        v[11:8]  = 4'(arp_tb_cfg_pkg::NUM_OPP - 1);
        v[19:16] = 4'(arp_tb_cfg_pkg::NUM_OPP - 1);
        return v;
      end
      K_EN_W_ON: return EN_W_ON_RST;
      K_EN_W_RET: return EN_W_RET_RST;
      K_EB_CTRL: return EB_CTRL_RST;
      K_EB_BUDGET: return 32'hFFFF_FFFF;
      K_EB_GROUP: begin
        // The power domains whose clocks belong to DVFS domain idx
        v = '0;
        for (int c = 0; c < arp_tb_cfg_pkg::NUM_CLK; c++) begin
          if (arp_tb_cfg_pkg::clk_dvfs(c) == int'(idx)) v[arp_tb_cfg_pkg::clk_pd(c)] = 1'b1;
        end
        return v;
      end
      K_EB_PF: return EB_PF_RST & eb_pf_mask(idx);
      K_TR_TYPE_EN: return TR_TYPE_EN_RST;
      K_TR_PD_MASK: return rw_mask(K_TR_PD_MASK);
      K_QSTALL_LIMIT: return QSTALL_LIMIT_RST;
      K_DVFS_DROOP: return DVFS_DROOP_RST;
      K_CM_WIN: return CM_WIN_RST;
      K_CM_HIGH: return CM_HIGH_RST;
      default: return 32'h0;
    endcase
  endfunction

  // Value that a read returns after power-on reset, for every mapped register, from the reset
  // columns of the register section and of the unit ranges, with the pins at their reset values
  // (wake inputs low, every PLL lock low, no sensor answering) and no access since the reset.
  // Where the text says what a field shows after reset, that is the value:
  // - PD_STATUS [14] parents ready: the dependency table resets to no parent, so every domain's
  //   parents are ready (the column's 0 holds for every other field);
  // - PLL_STATUS [4] clocks on the reference clock: after reset every PLL is OFF with its
  //   fallback requested, and the bit is the clock controller's fallback acknowledge, high once
  //   every clock whose source selects the PLL runs on the reference clock (no clock selects a
  //   PLL at reset: CLK_CFG source 0), so it reads 1; the state field reads 0 (OFF);
  // - RST_REASON: the power-on cause, bit 0;
  // - ID and CONFIG0/CONFIG1: the identification value and the configuration's sizes.
  // Returns 0 for an unmapped address.
  function bit reset_value(logic [15:0] addr, output logic [31:0] v);
    cls_e        c;
    kind_e       k;
    int unsigned i;
    decode(addr, c, k, i);
    v = '0;
    if (c == C_UNMAPPED) return 1'b0;
    case (k)
      K_ID: v = ID_VALUE;
      K_CONFIG0:
      v = {
        8'(arp_tb_cfg_pkg::NUM_RST),
        8'(arp_tb_cfg_pkg::NUM_CLK),
        8'(arp_tb_cfg_pkg::NUM_SLOT),
        8'(arp_tb_cfg_pkg::NUM_PD)
      };
      K_CONFIG1:
      v = {
        4'd0,
        4'(arp_tb_cfg_pkg::QDEPTH),
        8'(arp_tb_cfg_pkg::NUM_WAKE),
        4'(arp_tb_cfg_pkg::NUM_BRIDGE),
        4'(arp_tb_cfg_pkg::NUM_SENSOR),
        4'(arp_tb_cfg_pkg::NUM_DVFS),
        4'(arp_tb_cfg_pkg::NUM_PLL)
      };
      K_RST_REASON: v = 32'h1;
      K_PD_STATUS: v[PD_ST_PARENTS_RDY] = 1'b1;
      K_PLL_STATUS: v[4] = 1'b1;
      K_EB_STATUS: v[3:0] = 4'(arp_tb_cfg_pkg::NUM_OPP - 1);
      K_TR_INFO: v = tr_info();
      // The statistics walk (NUM_PD cycles) is over before any read can execute
      K_STATS_STATUS: v[0] = 1'b1;
      K_RST_CFG: v = rw_reset(k, i);
      default: begin
        // Read/write registers at their reset value; read-only, event and command registers
        // and the dependency rows read zero
        if (c == C_RW) v = rw_reset(k, i);
      end
    endcase
    return 1'b1;
  endfunction

  // A register whose value after reset is no constant: the timestamp words WK_TS_LO and
  // WK_TS_NS_LO read the timestamp of the read's cycle, which counts from the reset (the
  // reference model checks them against the read's window); TR_STATUS shows INIT_DONE from
  // TRACE_DEPTH cycles after the reset (the trace model checks it against the read's cycle).
  function bit reset_dynamic(logic [15:0] addr);
    cls_e        c;
    kind_e       k;
    int unsigned i;
    decode(addr, c, k, i);
    return k inside {K_WK_TS_LO, K_WK_TS_NS_LO, K_TR_STATUS};
  endfunction

  // TR_INFO (trace section, registers): [15:0] TRACE_DEPTH, [23:16] the number of sources
  static function logic [31:0] tr_info();
    int unsigned n_src;
    n_src = arp_tb_cfg_pkg::NUM_PD + 2 * arp_tb_cfg_pkg::NUM_DVFS + 2 * arp_tb_cfg_pkg::NUM_PLL +
        arp_tb_cfg_pkg::NUM_SENSOR + 6;
    return {8'd0, 8'(n_src), 16'(TRACE_DEPTH)};
  endfunction

  // The address decodes to a register.
  function bit mapped(logic [15:0] addr);
    cls_e        c;
    kind_e       k;
    int unsigned i;
    decode(addr, c, k, i);
    return c != C_UNMAPPED;
  endfunction

  // Number of mapped registers (words) of the map in this configuration, counted from the
  // register tables: for the reset test's check that its sweep met every one.
  function int unsigned n_registers();
    int unsigned n;
    n = 20;  // global registers 0x000 to 0x060
    if (has_devch_to) n += 2;  // DEVCH_TIMEOUT, PD_DEVCH_TO
    if (has_fclr) n += 2;  // PD_FCLR_DONE, PD_FCLR_FAIL
    n += arp_tb_cfg_pkg::NUM_PD * (has_devch_to ? 13 : 12);
    n += arp_tb_cfg_pkg::NUM_CLK * 2;
    n += arp_tb_cfg_pkg::NUM_RST;
    if (has_pll) n += 2 + 3 * arp_tb_cfg_pkg::NUM_PLL;
    if (has_dvfs) n += arp_tb_cfg_pkg::NUM_DVFS * (5 + arp_tb_cfg_pkg::NUM_OPP);
    if (has_thermal) n += 10 + 4 * arp_tb_cfg_pkg::NUM_SENSOR;
    if (has_sec) n += 9;  // with SEC_WKUP_NS
    if (has_sec && has_sec_pop) n += 1;
    if (has_avs)
      n += arp_tb_cfg_pkg::NUM_DVFS * (4 + arp_tb_cfg_pkg::NUM_ROSC + 3 * arp_tb_cfg_pkg::NUM_OPP);
    if (has_gov) n += arp_tb_cfg_pkg::NUM_DVFS * 9;
    if (has_cluster) n += arp_tb_cfg_pkg::NUM_CLUSTER * 8;
    if (has_energy) begin
      n += arp_tb_cfg_pkg::NUM_PD * 7;
      n += arp_tb_cfg_pkg::NUM_DVFS * (8 + (arp_tb_cfg_pkg::NUM_OPP + 1) / 2);
    end
    // System state: 8 globals and per row MASK, CFG, OPP, MODE0 (and MODE1 past 16 domains)
    if (has_sys) n += 8 + arp_tb_cfg_pkg::NUM_SYS_ROW * ((arp_tb_cfg_pkg::NUM_PD > 16) ? 5 : 4);
    // Wake-up timer: the four timestamp words and six registers per comparator
    if (has_wkup) n += 4 + 6 * arp_tb_cfg_pkg::NUM_WKUP_CMP;
    if (has_dbg) n += 3;
    // Statistics: four registers per domain and three globals; trace: thirteen registers
    if (has_stats) n += 4 * arp_tb_cfg_pkg::NUM_PD + 3;
    if (has_trace) n += 13;
    if (has_qbound) n += 2;  // QSTALL_LIMIT, PD_QOVF
    if (has_droop) n += 2 * arp_tb_cfg_pkg::NUM_DVFS;  // DVFS_DROOP, DVFS_DROOP_CNT
    return n;
  endfunction

  function void reset();
    rw_val.delete();
    live_reset();
    irq_en_ns = '0;
    viol_pend = 1'b0;
    n_viol    = 0;
    ns_seen   = 1'b0;
    version++;
  endfunction

  function logic [31:0] get_rw(logic [15:0] addr);
    cls_e               c;
    kind_e              k;
    int unsigned        i;
    logic        [15:0] a;
    a = {addr[15:2], 2'b00};
    decode(a, c, k, i);
    if (rw_val.exists(a)) return rw_val[a];
    return rw_reset(k, i);
  endfunction

  function void put_rw(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    cls_e               c;
    kind_e              k;
    int unsigned        i;
    logic        [15:0] a;
    logic        [31:0] old;
    logic        [31:0] bm;
    a = {addr[15:2], 2'b00};
    decode(a, c, k, i);
    old       = get_rw(a);
    bm        = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    rw_val[a] = ((old & ~bm) | (data & bm)) & rw_mask(k);
    if (k == K_EB_PF) rw_val[a] = rw_val[a] & eb_pf_mask(i);
    // SEC_LOCK: a one sets the lock, a zero leaves it
    if (k == K_SEC_LOCK) rw_val[a] = rw_val[a] | old;
    if (k inside {K_SEC_PD_NS, K_SEC_DVFS_NS, K_SEC_PLL_NS, K_SEC_WKUP_NS} && rw_val[a] != 0) begin
      ns_seen = 1'b1;
    end
    // A row index field (SYS_CTRL's SLEEP_ROW, SYS_ROW_CFG's wake row) written at or above
    // NUM_SYS_ROW keeps its old value; the write's other fields are taken
    if (k == K_SYS_CTRL && rw_val[a][SYS_CTRL_ROW_LSB+:3] >= arp_tb_cfg_pkg::NUM_SYS_ROW) begin
      rw_val[a][SYS_CTRL_ROW_LSB+:3] = old[SYS_CTRL_ROW_LSB+:3];
    end
    if (k == K_SYS_ROW_CFG && rw_val[a][2:0] >= arp_tb_cfg_pkg::NUM_SYS_ROW) begin
      rw_val[a][2:0] = old[2:0];
    end
    if (k == K_PD_SLOT && slot3_as_absent) begin
      for (int f = 0; f < 16; f++) if (rw_val[a][2*f+:2] == 2'd3) rw_val[a][2*f+:2] = 2'd0;
    end
    version++;
  endfunction

  // ---- Security split (register section, "Security split") --------------------------------
  // Attribute of a power domain, DVFS domain or PLL: 1 non-secure. Everything is secure without
  // the split.
  function bit pd_ns(int unsigned d);
    if (!has_sec || d >= arp_tb_cfg_pkg::NUM_PD) return 1'b0;
    return get_rw(sec_reg(SEC_PD_NS)) [d];
  endfunction

  function bit dvfs_ns(int unsigned k);
    if (!has_sec || k >= arp_tb_cfg_pkg::NUM_DVFS) return 1'b0;
    return get_rw(sec_reg(SEC_DVFS_NS)) [k];
  endfunction

  function bit pll_ns(int unsigned p);
    if (!has_sec || p >= arp_tb_cfg_pkg::NUM_PLL) return 1'b0;
    return get_rw(sec_reg(SEC_PLL_NS)) [p];
  endfunction

  function bit wkup_ns(int unsigned j);
    if (!has_sec || j >= arp_tb_cfg_pkg::NUM_WKUP_CMP) return 1'b0;
    return get_rw(sec_reg(SEC_WKUP_NS)) [j];
  endfunction

  function bit locked();
    return has_sec && get_rw(sec_reg(SEC_LOCK)) [0];
  endfunction

  function bit err_en();
    return has_sec && get_rw(sec_reg(SEC_CTRL)) [SEC_CTRL_ERR_EN];
  endfunction

  // Resource of a register; ri: the domain, DVFS domain or PLL for R_PD, R_DVFS, R_PLL.
  function void resource(kind_e k, int unsigned idx, output res_e r, output int unsigned ri);
    ri = 0;
    case (k)
      K_ID, K_CONFIG0, K_CONFIG1: r = R_PUBLIC;
      K_IRQ_RAW, K_IRQ_EN, K_IRQ_STATUS: r = R_BANKED;
      K_PD_DONE, K_PD_DENY, K_PD_FAULT, K_PD_WAKE, K_PD_DEVCH_TO, K_PD_FCLR_DONE, K_PD_FCLR_FAIL:
      r = R_SPLIT_PD;
      K_RST_STATUS: r = R_SPLIT_RST;
      K_PLL_EVT: r = R_SPLIT_PLL;
      K_PD_REQ, K_PD_CTRL, K_PD_STATUS, K_PD_FAULT_CLR, K_PD_SLOT, K_PD_WAKE_MASK, K_PD_DLY,
      K_PD_TO_SLOT: begin
        r  = R_PD;
        ri = idx;
      end
      K_CLK_CFG, K_CLK_STATUS: begin
        r  = R_PD;
        ri = arp_tb_cfg_pkg::clk_pd(idx);
      end
      K_RST_CFG: begin
        r  = R_PD;
        ri = arp_tb_cfg_pkg::rst_pd(idx);
      end
      // Clock monitors: PLL p's block belongs to PLL p, the reference clock's is secure only
      K_CM_CTRL, K_CM_WIN, K_CM_LOW, K_CM_HIGH, K_CM_STATUS, K_CM_EVT: begin
        if (idx < arp_tb_cfg_pkg::NUM_PLL) begin
          r  = R_PLL;
          ri = idx;
        end else r = R_SECURE;
      end
      K_PLL_CTRL, K_PLL_STATUS, K_PLL_CMD: begin
        r  = R_PLL;
        ri = idx;
      end
      K_DVFS_REQ, K_DVFS_TIMING, K_DVFS_STATUS, K_DVFS_EVT, K_DVFS_CMD, K_DVFS_DROOP,
      K_DVFS_DROOP_CNT: begin
        r  = R_DVFS;
        ri = idx;
      end
      K_DVFS_OPP, K_AVS_CNT, K_AVS_TGT, K_AVS_VLIM, K_AVS_OFS, K_EB_PF: begin
        r  = R_DVFS;
        ri = idx / 16;
      end
      K_AVS_CTRL, K_AVS_TIMING, K_AVS_STATUS, K_AVS_EVT, K_GOV_CTRL, K_GOV_THR, K_GOV_HYST,
      K_GOV_PTS, K_GOV_STATUS, K_GOV_BUSY, K_GOV_DECS, K_GOV_EVT, K_GOV_CMD, K_EB_CTRL,
      K_EB_GROUP, K_EB_BUDGET, K_EB_RELEASE, K_EB_STATUS, K_EB_EVT, K_EB_LAST_LO,
      K_EB_LAST_HI: begin
        r  = R_DVFS;
        ri = idx;
      end
      K_EN_CNT_LO, K_EN_CNT_HI, K_EN_W_ON, K_EN_W_RET, K_EN_W_OFF, K_EN_CMD, K_EN_PW: begin
        r  = R_PD;
        ri = idx;
      end
      // Wake-up timer: the timestamp words are public, the block of comparator j belongs to
      // comparator j (SEC_WKUP_NS bit j); the system state range is secure only (default)
      K_WK_TS_LO, K_WK_TS_HI, K_WK_TS_NS_LO, K_WK_TS_NS_HI: r = R_PUBLIC;
      K_WK_CTRL, K_WK_VAL_LO, K_WK_VAL_HI, K_WK_IVAL, K_WK_MASK, K_WK_EVT: begin
        r  = R_WKUP;
        ri = idx;
      end
      // Debug range: split, bit d is PD d
      K_DBG_REQ, K_DBG_ACK, K_DBG_EVT: r = R_SPLIT_PD;
      // Statistics: power domain d's block belongs to PD d; its globals and the whole trace
      // range are secure only (default)
      K_ST_SEL, K_ST_LO, K_ST_HI, K_ST_CMD: begin
        r  = R_PD;
        ri = idx;
      end
      // PD_QOVF: split as PD_DONE; QSTALL_LIMIT is secure only (default)
      K_PD_QOVF: r = R_SPLIT_PD;
      K_CL_CTRL, K_CL_MEMBERS, K_CL_HYST, K_CL_STATUS, K_CL_MDOWN, K_CL_COUNT, K_CL_EVT,
      K_CL_CMD: begin
        // The power domain named by the cluster's CL_CTRL cluster-domain field
        r  = R_PD;
        ri = get_rw(16'(CLUSTER_BASE + 32 * idx + CL_CTRL)) [12:8];
      end
      // Secure only: WAKE_IN, the inrush registers and weights, global control and timeouts,
      // the dependency matrix, reset control and reason, PLL_TIMING, the thermal range and the
      // security range
      default: r = R_SECURE;
    endcase
  endfunction

  // A register of resource (r, ri) is non-secure (public counts as non-secure).
  function bit res_ns(res_e r, int unsigned ri);
    case (r)
      R_PUBLIC: return 1'b1;
      R_PD:     return pd_ns(ri);
      R_DVFS:   return dvfs_ns(ri);
      R_PLL:    return pll_ns(ri);
      R_WKUP:   return wkup_ns(ri);
      default:  return 1'b0;
    endcase
  endfunction

  // Fields of a split register: every field (implemented bits) and those of non-secure resources.
  function void split_fields(res_e r, output logic [31:0] all, output logic [31:0] ns);
    all = '0;
    ns  = '0;
    case (r)
      R_SPLIT_PD:
      for (int d = 0; d < arp_tb_cfg_pkg::NUM_PD; d++) begin
        all[d] = 1'b1;
        ns[d]  = pd_ns(d);
      end
      R_SPLIT_RST:
      for (int x = 0; x < arp_tb_cfg_pkg::NUM_RST; x++) begin
        all[x] = 1'b1;
        ns[x]  = pd_ns(arp_tb_cfg_pkg::rst_pd(x));
      end
      R_SPLIT_PLL:
      for (int p = 0; p < arp_tb_cfg_pkg::NUM_PLL; p++) begin
        all[p]    = 1'b1;
        all[8+p]  = 1'b1;
        all[16+p] = 1'b1;
        ns[p]     = pll_ns(p);
        ns[8+p]   = pll_ns(p);
        ns[16+p]  = pll_ns(p);
      end
      default: ;
    endcase
  endfunction

  // Interrupt sources: those that are secure only (a single instance on the secure line), and the
  // bits that exist in the non-secure bank.
  function logic [31:0] irq_secure_only();
    logic [31:0] m;
    m                  = '0;
    m[IRQ_DEP_ERR]     = 1'b1;
    m[IRQ_INRUSH_CFG]  = 1'b1;
    m[IRQ_THERM_WARN]  = 1'b1;
    m[IRQ_THERM_HOT]   = 1'b1;
    m[IRQ_THERM_CRIT]  = 1'b1;
    m[IRQ_SENSOR_FAIL] = 1'b1;
    m[IRQ_SEC_VIOL]    = 1'b1;
    m[IRQ_SYS]         = 1'b1;
    m[IRQ_TRACE]       = 1'b1;
    return m & irq_mask();
  endfunction

  function logic [31:0] irq_ns_bits();
    return irq_mask() & ~irq_secure_only();
  endfunction

  // Decode errors of the access classes, decided in apb_clk from the address, strobes and data
  // alone (either world): unmapped, a write to a read-only register, PSTRB other than 4'hF on a
  // command or checked register, and the command values refused there.
  function bit apb_decode_err(logic [15:0] addr, bit write, logic [31:0] data, logic [3:0] strb);
    cls_e        c;
    kind_e       k;
    int unsigned i;
    decode(addr, c, k, i);
    if (c == C_UNMAPPED) return 1'b1;
    if (!write) return 1'b0;
    if (c == C_RO) return 1'b1;
    if ((c == C_CMD || c == C_CHECKED) && strb != 4'hF) return 1'b1;
    case (k)
      K_PD_REQ:   return data[2:0] > 3'd3;
      K_SYS_RST:  return data != SYS_RST_KEY;
      K_TH_TRIG:  return data != TH_TRIG_KEY;
      K_DVFS_REQ: return data[3:0] >= arp_tb_cfg_pkg::NUM_OPP || data[31:4] != 0;
      default:    return 1'b0;
    endcase
  endfunction

  // Verdict of an access from a world (nonsec: PPROT[1]) against the attributes in effect now
  // (the accesses are predicted in APB order, which is the order they execute in).
  function sec_pred_t predict(logic [15:0] addr, bit write, logic [31:0] data, logic [3:0] strb,
                              bit nonsec);
    sec_pred_t          p;
    cls_e               c;
    kind_e              k;
    int unsigned        i;
    res_e               r;
    int unsigned        ri;
    logic        [31:0] bm;
    logic        [31:0] all;
    logic        [31:0] nsf;
    decode(addr, c, k, i);
    resource(k, i, r, ri);
    bm       = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    p.derr   = apb_decode_err(addr, write, data, strb);
    p.viol   = 1'b0;
    p.err    = p.derr;
    p.ignore = p.derr;
    p.banked = has_sec && (r == R_BANKED);
    p.vis    = 32'hFFFF_FFFF;
    if (p.derr || !has_sec) return p;
    if (!nonsec) begin
      // Secure: every register; the attributes ignore writes while the lock is set
      if (write && locked() && k inside {K_SEC_PD_NS, K_SEC_DVFS_NS, K_SEC_PLL_NS, K_SEC_WKUP_NS})
        p.ignore = 1'b1;
      return p;
    end
    case (r)
      R_PUBLIC: ;
      R_BANKED: begin
        p.vis = irq_ns_bits();
        if (write && k == K_IRQ_RAW && (data & bm & irq_secure_only()) != 0) p.viol = 1'b1;
      end
      R_SPLIT_PD, R_SPLIT_RST, R_SPLIT_PLL: begin
        split_fields(r, all, nsf);
        p.vis = nsf;
        if (write && (data & bm & all & ~nsf) != 0) p.viol = 1'b1;
      end
      default: begin
        // A cluster's CL_CTRL written from the non-secure world takes effect only if the cluster
        // domain it names before and after the write are both non-secure
        if (write && k == K_CL_CTRL && (strb[1] && !pd_ns(data[12:8]))) ri = data[12:8];
        if (!res_ns(r, ri)) begin
          p.viol   = 1'b1;
          p.ignore = 1'b1;
          p.vis    = '0;
          p.err    = err_en() && (!write || c == C_CHECKED);
        end
      end
    endcase
    return p;
  endfunction

  // A violation executed: count (saturating), first address and direction since the last clear,
  // SEC_VIOL pending.
  function void violation(logic [15:0] addr, bit write);
    logic [31:0] info;
    logic [31:0] cnt;
    info = get_rw(sec_reg(SEC_VIOL_INFO));
    cnt  = get_rw(sec_reg(SEC_VIOL_COUNT));
    if (!info[SEC_VIOL_VALID]) begin
      info                           = '0;
      info[15:0]                     = {addr[15:2], 2'b00};
      info[SEC_VIOL_WRITE]           = write;
      info[SEC_VIOL_VALID]           = 1'b1;
      rw_val[sec_reg(SEC_VIOL_INFO)] = info;
    end
    if (cnt < SEC_VIOL_MAX) rw_val[sec_reg(SEC_VIOL_COUNT)] = cnt + 1;
    viol_pend = 1'b1;
    n_viol++;
    version++;
  endfunction

  // A secure read of SEC_VIOL_POP executed: returns the record as it stands after every
  // violation executed before the read ([15:0] address, [16] write, [27:20] count, [31] valid)
  // and clears it in the same cycle, so a violation of any later command starts the new record
  // (count 1, its address). A non-secure read is a violation and never comes here.
  function logic [31:0] violation_pop();
    logic [31:0] info;
    logic [31:0] cnt;
    logic [31:0] v;
    info                  = get_rw(sec_reg(SEC_VIOL_INFO));
    cnt                   = get_rw(sec_reg(SEC_VIOL_COUNT));
    v                     = '0;
    v[15:0]               = info[15:0];
    v[SEC_VIOL_WRITE]     = info[SEC_VIOL_WRITE];
    v[SEC_POP_CNT_LSB+:8] = cnt[7:0];
    v[SEC_VIOL_VALID]     = info[SEC_VIOL_VALID];
    violation_clear();
    return v;
  endfunction

  // SEC_VIOL_CLR with bit 0 set: the record and the count clear.
  function void violation_clear();
    rw_val[sec_reg(SEC_VIOL_INFO)]  = '0;
    rw_val[sec_reg(SEC_VIOL_COUNT)] = '0;
    version++;
  endfunction

  // ---- Live registers of the wake-up timer and debug ranges (10 and 11) ----------------------
  // Every register of the two ranges is predicted at the aon_clk cycle its read executes, by the
  // rules of the wake-up timer and debug power request sections: WK_TS_LO / WK_TS_NS_LO the
  // timestamp of that cycle, WK_TS_HI / WK_TS_NS_HI the snapshot the last LO read of the pair
  // loaded (T[63:32] of that read's cycle, both reset 0), WK_CTRL_j with its enable cleared in the
  // cycle after a one-shot hit, WK_VAL_j advanced by max(I, 1) in the cycle after a periodic hit,
  // WK_EVT_j set two cycles after the hit (late with it) and cleared by W1C, DBG_REQ and DBG_ACK
  // the synchronized request and the acknowledge of that cycle, DBG_EVT set by the request's rise
  // and the acknowledge's fall to the emergency and cleared by W1C. A register written by a strobe
  // in cycle w shows its new value from w + 1; a hardware update and a software write in one cycle
  // take the update first, then the write (rule 5: the write wins, the other word advanced).
  //
  // The facts of each cycle come from the timer and debug reference models, which call wk_cycle
  // and dbg_cycle once per aon_clk cycle in order: the timestamp T and the compare's timestamp
  // TP, the comparators' hits, the debug hold, acknowledge and event causes, and the register
  // strobe of the cycle at the unit (its offset and whether it is a read or a write), which gives
  // the execute cycle of every access. The register values are this model's own: every write of
  // the two ranges that the reference model takes is queued here in APB order (live_write_taken)
  // with its data and byte enables, and applied in the cycle of its strobe; the timer model's hits
  // are checked against this model's comparators (enable and value against TP). Each read's value
  // is kept for its APB transfer (live_read). The stored values (get_rw) of a comparator's
  // registers follow the hardware updates while no write of the register is queued (software
  // that writes a register back, such as the map test's write values, writes its current value).
  localparam int unsigned LV_NC = 8;
  localparam int unsigned LV_RQ_MAX = 64;
  typedef struct {
    logic [9:0]  off;
    logic [31:0] data;
    logic [3:0]  strb;
  } lv_wr_t;
  typedef struct {
    logic [9:0]  off;
    logic [31:0] v;
    logic [31:0] dc;    // bits that may read either value in that cycle
    longint      n;     // cycle of the strobe, in the range's own count
    bit          used;
  } lv_rd_t;
  lv_wr_t wk_wq[$];  // writes of range 10 taken, not yet executed
  lv_wr_t dbg_wq[$];  // writes of range 11 taken, not yet executed
  lv_rd_t wk_rq[$];  // reads of range 10 executed, with their values
  lv_rd_t dbg_rq[$];
  bit lv_E[LV_NC];  // comparator j: enable, periodic, value, interval, mask, events
  bit lv_P[LV_NC];
  logic [63:0] lv_V[LV_NC];
  logic [31:0] lv_I[LV_NC];
  logic [31:0] lv_M[LV_NC];
  logic [1:0] lv_EVT[LV_NC];
  logic [31:0] lv_snap[2];  // snapshots of WK_TS_HI (0) and WK_TS_NS_HI (1)
  logic [LV_NC-1:0] lv_match;  // match pulses of the next cycle stepped (hits of the last)
  logic [LV_NC-1:0] lv_mlate;
  logic [31:0] lv_devt;  // DBG_EVT
  logic [63:0] lv_ts;  // timestamp of the last cycle stepped
  bit lv_run;
  longint lv_n[2];  // cycles stepped since reset, per range
  bit wk_jumped;  // the timestamp left its count from reset (the test bench's jump)
  int unsigned n_errors;  // disagreements of the facts with this model's registers
  int unsigned n_live_reads[2];  // reads executed at the unit, per range
  int unsigned n_live_taken[2];  // APB reads given their prediction, per range

  function void live_reset();
    wk_wq.delete();
    dbg_wq.delete();
    wk_rq.delete();
    dbg_rq.delete();
    for (int j = 0; j < LV_NC; j++) begin
      lv_E[j]   = 1'b0;
      lv_P[j]   = 1'b0;
      lv_V[j]   = '0;
      lv_I[j]   = '0;
      lv_M[j]   = '0;
      lv_EVT[j] = 2'b00;
    end
    lv_snap   = '{32'h0, 32'h0};
    lv_match  = '0;
    lv_mlate  = '0;
    lv_devt   = '0;
    lv_ts     = '0;
    lv_run    = 1'b0;
    lv_n      = '{0, 0};
    wk_jumped = 1'b0;
  endfunction

  function void live_err(string msg);
    n_errors++;
    $error("REGISTER MODEL: %s", msg);
  endfunction

  // Range of an address among the two: 0 the timer range, 1 the debug range, -1 neither.
  function int live_range(logic [15:0] addr);
    if (has_wkup && addr >= WKUP_BASE && addr < WKUP_BASE + UNIT_RANGE) return 0;
    if (has_dbg && addr >= DBG_BASE && addr < DBG_BASE + UNIT_RANGE) return 1;
    return -1;
  endfunction

  // The register of range 10 or 11 at addr is predicted here.
  function bit live_owns(logic [15:0] addr);
    return live_range(addr) >= 0;
  endfunction

  // A write of range 10 or 11 taken by the reference model (RW or W1C; a non-secure write of a
  // split register with its secure fields masked): executed at its strobe, in APB order.
  function void live_write_taken(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    lv_wr_t w;
    w.off  = {addr[9:2], 2'b00};
    w.data = data;
    w.strb = strb;
    case (live_range(
        addr
    ))
      0:       wk_wq.push_back(w);
      1:       dbg_wq.push_back(w);
      default: ;
    endcase
  endfunction

  // The write of a strobe at offset off of range r: the oldest write taken for the range.
  function bit live_pop(int r, logic [9:0] off, output logic [31:0] data, output logic [3:0] strb);
    lv_wr_t w;
    data = '0;
    strb = '0;
    if ((r == 0 && wk_wq.size() == 0) || (r == 1 && dbg_wq.size() == 0)) begin
      live_err(
          $sformatf(
          "write strobe at offset 0x%03h of range %0d: no write of the range taken", off, 10 + r));
      return 1'b0;
    end
    w = (r == 0) ? wk_wq.pop_front() : dbg_wq.pop_front();
    if (w.off != {off[9:2], 2'b00}) begin
      live_err($sformatf(
               "write strobe at offset 0x%03h of range %0d: the next write taken is 0x%03h",
               off,
               10 + r,
               w.off
               ));
      return 1'b0;
    end
    data = w.data;
    strb = w.strb;
    return 1'b1;
  endfunction

  // A write of offset off of range r is taken and not yet executed.
  function bit live_pending(int r, logic [9:0] off);
    if (r == 0) begin
      foreach (wk_wq[i]) if (wk_wq[i].off == off) return 1'b1;
    end else begin
      foreach (dbg_wq[i]) if (dbg_wq[i].off == off) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void live_push_read(int r, logic [9:0] off, logic [31:0] v, logic [31:0] dc);
    lv_rd_t x;
    x.off  = off;
    x.v    = v;
    x.dc   = dc;
    x.n    = lv_n[r];
    x.used = 1'b0;
    if (r == 0) begin
      wk_rq.push_back(x);
      if (wk_rq.size() > LV_RQ_MAX) void'(wk_rq.pop_front());
    end else begin
      dbg_rq.push_back(x);
      if (dbg_rq.size() > LV_RQ_MAX) void'(dbg_rq.pop_front());
    end
  endfunction

  // Comparator of offset off in range 10 (-1 for the timestamp words); ro: offset in its block.
  static function int wk_cmp_of(logic [9:0] off, output logic [4:0] ro);
    ro = off[4:0];
    if (off < WK_CMP0) return -1;
    return int'((off - WK_CMP0) / WK_CMP_STRIDE);
  endfunction

  // Value of offset off of range 10 in the current cycle (timestamp ts).
  function logic [31:0] wk_value(logic [9:0] off, logic [63:0] ts);
    logic [4:0] ro;
    int         j;
    case (off)
      WK_TS_LO, WK_TS_NS_LO: return ts[31:0];
      WK_TS_HI:              return lv_snap[0];
      WK_TS_NS_HI:           return lv_snap[1];
      default:               ;
    endcase
    j = wk_cmp_of(off, ro);
    if (j < 0 || j >= arp_tb_cfg_pkg::NUM_WKUP_CMP) return '0;
    case (ro)
      WK_CTRL:   return {30'd0, lv_P[j], lv_E[j]};
      WK_VAL_LO: return lv_V[j][31:0];
      WK_VAL_HI: return lv_V[j][63:32];
      WK_IVAL:   return lv_I[j];
      WK_MASK:   return lv_M[j];
      WK_EVT:    return {30'd0, lv_EVT[j]};
      default:   return '0;
    endcase
  endfunction

  // The stored values of comparator j follow its registers, but for a register with a write
  // taken and not yet executed (the write's value stands until its strobe). Not counted in
  // version: no cached value comes from the timer range.
  function void wk_sync(int unsigned j);
    logic [4:0] ro[5];
    ro = '{WK_CTRL, WK_VAL_LO, WK_VAL_HI, WK_IVAL, WK_MASK};
    foreach (ro[x]) begin
      logic [15:0] a;
      a = wk_cmp_reg(j, ro[x]);
      if (!live_pending(0, a[9:0])) rw_val[a] = wk_value(a[9:0], lv_ts);
    end
  endfunction

  // One aon_clk cycle c of the timer unit, from its reference model: ts = T(c), tp = TP(c), hit and
  // late: the compare of cycle c; rd, wr, off: the register strobe of cycle c. The read of cycle
  // c sees the registers of cycle c; then the registers of cycle c + 1 are formed.
  function void wk_cycle(logic [63:0] ts, logic [63:0] tp, logic [LV_NC-1:0] hit,
                         logic [LV_NC-1:0] late, bit rd, bit wr, logic [9:0] off);
    logic        [31:0] wd;
    logic        [ 3:0] ws;
    bit                 wok;
    int                 wj;
    logic        [ 4:0] wro;
    int unsigned        nc;
    nc  = arp_tb_cfg_pkg::NUM_WKUP_CMP;
    off = {off[9:2], 2'b00};
    if (lv_run && ts != lv_ts + 64'd1) wk_jumped = 1'b1;
    lv_run = 1'b1;
    lv_ts  = ts;
    lv_n[0]++;
    // Rule 1 on this model's registers: a hit when enabled and TP >= V, late when TP > V
    for (int j = 0; j < nc; j++) begin
      bit h;
      h = lv_E[j] && tp >= lv_V[j];
      if (h != hit[j] || (h && late[j] != (tp > lv_V[j]))) begin
        live_err($sformatf(
                 "comparator %0d: the timer model's hit %b late %b, these registers give %b %b %s",
                 j,
                 hit[j],
                 late[j],
                 h,
                 h && tp > lv_V[j],
                 $sformatf(
                     "(enable %b value 0x%016h, TP 0x%016h)", lv_E[j], lv_V[j], tp
                 )
                 ));
      end
    end
    if (rd) begin
      live_push_read(0, off, wk_value(off, ts), '0);
      n_live_reads[0]++;
    end
    wok = 1'b0;
    if (wr) wok = live_pop(0, off, wd, ws);
    wj = wk_cmp_of(off, wro);
    // Events of cycle c + 1: the match pulse of cycle c (the hit of c - 1) sets match, and late
    // with it; a W1C of cycle c clears first (a bit set in the cycle of its clear stays set)
    for (int j = 0; j < nc; j++) begin
      logic [1:0] clr;
      clr = '0;
      if (wok && wj == j && wro == WK_EVT) clr = wd[1:0] & {2{ws[0]}};
      lv_EVT[j] = (lv_EVT[j] & ~clr) | {lv_mlate[j] & lv_match[j], lv_match[j]};
    end
    // A LO read of cycle c loads its pair's snapshot with T(c)[63:32]
    if (rd && off == WK_TS_LO) lv_snap[0] = ts[63:32];
    if (rd && off == WK_TS_NS_LO) lv_snap[1] = ts[63:32];
    // Hardware updates of the hits of cycle c (rules 3 and 4), then the write of cycle c
    for (int j = 0; j < nc; j++) begin
      if (!hit[j]) continue;
      if (!lv_P[j]) lv_E[j] = 1'b0;
      else lv_V[j] = lv_V[j] + 64'((lv_I[j] == 0) ? 32'd1 : lv_I[j]);
    end
    if (wok && wj >= 0 && wj < nc) begin
      logic [31:0] bm;
      bm = {{8{ws[3]}}, {8{ws[2]}}, {8{ws[1]}}, {8{ws[0]}}};
      case (wro)
        WK_CTRL: begin
          if (ws[0]) begin
            lv_E[wj] = wd[0];
            lv_P[wj] = wd[1];
          end
        end
        WK_VAL_LO: lv_V[wj][31:0] = (lv_V[wj][31:0] & ~bm) | (wd & bm);
        WK_VAL_HI: lv_V[wj][63:32] = (lv_V[wj][63:32] & ~bm) | (wd & bm);
        WK_IVAL:   lv_I[wj] = (lv_I[wj] & ~bm) | (wd & bm);
        WK_MASK:   lv_M[wj] = ((lv_M[wj] & ~bm) | (wd & bm)) & rw_mask(K_WK_MASK);
        default:   ;
      endcase
    end
    lv_match = hit & LV_NC'((1 << nc) - 1);
    lv_mlate = late & lv_match;
    for (int j = 0; j < nc; j++) if (hit[j] || (wok && wj == j)) wk_sync(j);
  endfunction

  // One aon_clk cycle c of the debug unit, from its reference model: hold and ack of cycle c,
  // set: the event causes of cycle c (the hold's rise, the acknowledge's fall to the emergency),
  // which set DBG_EVT in c + 1; dc: the DBG_EVT bits that may read either value in cycle c (an
  // emergency fall's own cycle); rd, wr, off: the register strobe of cycle c.
  function void dbg_cycle(logic [31:0] hold, logic [31:0] ack, logic [31:0] set, logic [31:0] dc,
                          bit rd, bit wr, logic [9:0] off);
    logic [31:0] pm;
    logic [31:0] wd;
    logic [ 3:0] ws;
    logic [31:0] clr;
    pm  = 32'((64'd1 << arp_tb_cfg_pkg::NUM_PD) - 1);
    off = {off[9:2], 2'b00};
    lv_n[1]++;
    if (rd) begin
      case (off)
        DBG_REQ: live_push_read(1, off, hold & pm, '0);
        DBG_ACK: live_push_read(1, off, ack & pm, '0);
        DBG_EVT: live_push_read(1, off, lv_devt, dc & pm);
        default: live_push_read(1, off, '0, '0);
      endcase
      n_live_reads[1]++;
    end
    clr = '0;
    if (wr && live_pop(1, off, wd, ws) && off == DBG_EVT) begin
      clr = wd & {{8{ws[3]}}, {8{ws[2]}}, {8{ws[1]}}, {8{ws[0]}}};
    end
    lv_devt = ((lv_devt & ~clr) | set) & pm;
  endfunction

  // The value predicted for an APB read of addr that has completed: the latest read of that
  // offset executed at the unit and not yet taken (an APB read completes after its strobe, and
  // reads complete in order); mask: the bits predicted. Returns 0 when no read reached the unit.
  function string live_text();
    return $sformatf(
        "%0d and %0d APB reads of ranges 10 and 11 predicted at their execute cycle",
        n_live_taken[0],
        n_live_taken[1]
    );
  endfunction

  function bit live_read(logic [15:0] addr, output logic [31:0] v, output logic [31:0] mask);
    int         r;
    logic [9:0] off;
    r    = live_range(addr);
    off  = {addr[9:2], 2'b00};
    v    = '0;
    mask = '0;
    if (r < 0) return 1'b0;
    if (r == 0) begin
      for (int i = wk_rq.size() - 1; i >= 0; i--) begin
        if (wk_rq[i].off == off && !wk_rq[i].used) begin
          wk_rq[i].used = 1'b1;
          v             = wk_rq[i].v;
          mask          = ~wk_rq[i].dc;
          n_live_taken[0]++;
          return 1'b1;
        end
      end
    end else begin
      for (int i = dbg_rq.size() - 1; i >= 0; i--) begin
        if (dbg_rq[i].off == off && !dbg_rq[i].used) begin
          dbg_rq[i].used = 1'b1;
          v              = dbg_rq[i].v;
          mask           = ~dbg_rq[i].dc;
          n_live_taken[1]++;
          return 1'b1;
        end
      end
    end
    live_err($sformatf("APB read of 0x%04h completed with no read strobe at its unit", addr));
    return 1'b0;
  endfunction

  function logic [15:0] sec_addr(logic [9:0] off);
    return sec_reg(off);
  endfunction

  // Addresses (arp_tb_reg_pkg names the offsets)
  function logic [15:0] pd_addr(int unsigned d, logic [5:0] off);
    return pd_reg(d, off);
  endfunction

  function logic [15:0] clk_addr(int unsigned c, logic [2:0] off);
    return clk_reg(c, off);
  endfunction

  function logic [15:0] rst_addr(int unsigned r);
    return rst_reg(r);
  endfunction

  function logic [15:0] pll_addr(int unsigned p, logic [3:0] off);
    return pll_reg(p, off);
  endfunction

  function logic [15:0] pll_glb_addr(logic [9:0] off);
    return 16'(PLL_BASE + off);
  endfunction

  function logic [15:0] dvfs_addr(int unsigned k, logic [7:0] off);
    return dvfs_reg(k, off);
  endfunction

  function logic [15:0] opp_addr(int unsigned k, int unsigned i);
    return dvfs_opp_reg(k, i);
  endfunction

  function logic [15:0] th_addr(logic [9:0] off);
    return 16'(THERMAL_BASE + off);
  endfunction

  function logic [15:0] ts_addr(int unsigned s, logic [3:0] off);
    return ts_reg(s, off);
  endfunction
endclass
