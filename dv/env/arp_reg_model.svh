// Register-map model, typed in from the specification's register section (names in
// arp_tb_reg_pkg): the access class of every address, including the PLL, DVFS and thermal ranges
// and the device channel timeout registers, reset values, read-back masks of the read/write
// fields and their stored values.
// Dynamic read-only fields (status, events) are predicted by the reference model, not here.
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
    K_TS_STATUS
  } kind_e;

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

  function new();
    slot3_as_absent = 1'b1;
    has_devch_to    = 1'b1;
    has_fclr        = 1'b1;
    has_pll         = 1'b1;
    has_dvfs        = 1'b1;
    has_thermal     = 1'b1;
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
            DVFS_REQ:    kind = K_DVFS_REQ;
            DVFS_TIMING: kind = K_DVFS_TIMING;
            DVFS_STATUS: kind = K_DVFS_STATUS;
            DVFS_EVT:    kind = K_DVFS_EVT;
            DVFS_CMD:    kind = K_DVFS_CMD;
            default:     kind = K_NONE;
          endcase
        end
      end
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
      K_TH_STATUS, K_TS_STATUS:
      cls = C_RO;
      K_IRQ_RAW, K_PD_DONE, K_PD_DENY, K_PD_FAULT, K_PD_WAKE, K_PD_DEVCH_TO, K_PD_FCLR_DONE,
      K_PD_FCLR_FAIL, K_PD_TO_SLOT,
      K_PLL_EVT, K_DVFS_EVT, K_TH_EVT0, K_TH_EVT1:
      cls = C_W1C;
      K_SYS_RST, K_PD_REQ, K_PD_FAULT_CLR, K_PLL_CMD, K_DVFS_REQ, K_DVFS_CMD, K_TH_TRIG:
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
    return m;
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
      K_PD_CTRL:       return 32'hFFFF_0037;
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
      default:         return 32'h0;
    endcase
  endfunction

  // Reset value of a read/write register; idx as decode() returns it.
  function logic [31:0] rw_reset(kind_e kind, int unsigned idx = 0);
    logic [31:0] v;
    case (kind)
      K_INRUSH_BUDGET: return 32'h3FF;
      K_INRUSH_AGE:    return 32'h40;
      K_ACK_TIMEOUT:   return 32'h1000;
      K_PD_WEIGHT:     return 32'h0101;
      K_CLK_CFG:       return 32'h100;
      K_PD_SLOT: begin
        v = '0;
        for (int s = 0; s < arp_tb_cfg_pkg::NUM_SLOT; s++) begin
          v[2*s+:2] = arp_tb_cfg_pkg::slot_type_rst(s);
        end
        return v;
      end
      K_PLL_TIMING:    return PLL_TIMING_RST;
      K_DVFS_TIMING:   return DVFS_TIMING_RST;
      K_DVFS_OPP: begin
        // Voltage code 0x40 + 8 i, PLL setting 0, ratio minus one NUM_OPP - 1 - i
        v        = '0;
        v[7:0]   = 8'(8'h40 + 8 * (idx % 16));
        v[19:16] = 4'(arp_tb_cfg_pkg::NUM_OPP - 1 - (idx % 16));
        return v;
      end
      K_TH_CTRL:       return 32'h200;
      K_TH_PERIOD:     return TH_PERIOD_RST;
      K_TH_EMG_MASK:   return rw_mask(K_TH_EMG_MASK);
      K_TH_EMG_TIMING: return TH_EMG_TIMING_RST;
      K_TH_MAP:        return rw_mask(K_TH_MAP);
      K_TH_CAP: begin
        v = '0;
        for (int k = 0; k < arp_tb_cfg_pkg::NUM_DVFS; k++) begin
          v[8*k+:4]   = 4'(arp_tb_cfg_pkg::NUM_OPP / 2);
          v[8*k+4+:4] = 4'(arp_tb_cfg_pkg::NUM_OPP / 4);
        end
        return v;
      end
      K_TS_THR:        return TS_THR_RST;
      K_TS_CRIT:       return TS_CRIT_RST;
      K_TS_HYST:       return TS_HYST_RST;
      default:         return 32'h0;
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
      K_RST_CFG: v = rw_reset(k, i);
      default: begin
        // Read/write registers at their reset value; read-only, event and command registers
        // and the dependency rows read zero
        if (c == C_RW) v = rw_reset(k, i);
      end
    endcase
    return 1'b1;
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
    return n;
  endfunction

  function void reset();
    rw_val.delete();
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
    if (k == K_PD_SLOT && slot3_as_absent) begin
      for (int f = 0; f < 16; f++) if (rw_val[a][2*f+:2] == 2'd3) rw_val[a][2*f+:2] = 2'd0;
    end
    version++;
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
