// Register-map model, typed in from the specification's register section: the access class of
// every address, reset values, read-back masks of the read/write fields and their stored values.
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
    K_PD_REQ,
    K_PD_CTRL,
    K_PD_STATUS,
    K_PD_FAULT_CLR,
    K_PD_SLOT,
    K_PD_WAKE_MASK,
    K_PD_WEIGHT,
    K_PD_DEP,
    K_PD_DLY,
    K_CLK_CFG,
    K_CLK_STATUS,
    K_RST_CFG
  } kind_e;

  // Stored read/write values, by word address
  logic [31:0] rw_val[int unsigned];
  int unsigned version;  // counts every change of a stored value (for users that cache values)

  function new();
    reset();
  endfunction

  // Decodes an address: class, kind and the index of the domain, clock or reset domain.
  function void decode(logic [15:0] addr, output cls_e cls, output kind_e kind,
                       output int unsigned idx);
    logic [15:0] a;
    a    = {addr[15:2], 2'b00};
    idx  = 0;
    kind = K_NONE;
    cls  = C_UNMAPPED;
    if (a < 16'h0100) begin
      case (a)
        16'h000: kind = K_ID;
        16'h004: kind = K_CONFIG0;
        16'h008: kind = K_CONFIG1;
        16'h010: kind = K_IRQ_RAW;
        16'h014: kind = K_IRQ_EN;
        16'h018: kind = K_IRQ_STATUS;
        16'h020: kind = K_PD_DONE;
        16'h024: kind = K_PD_DENY;
        16'h028: kind = K_PD_FAULT;
        16'h02C: kind = K_PD_WAKE;
        16'h030: kind = K_WAKE_IN;
        16'h040: kind = K_INRUSH_BUDGET;
        16'h044: kind = K_INRUSH_AGE;
        16'h048: kind = K_INRUSH_STATUS;
        16'h04C: kind = K_ACK_TIMEOUT;
        16'h050: kind = K_DLY_PRESCALE;
        16'h054: kind = K_DEP_STATUS;
        16'h058: kind = K_RST_REASON;
        16'h05C: kind = K_SYS_RST;
        16'h060: kind = K_RST_STATUS;
        default: kind = K_NONE;
      endcase
    end else if (a >= 16'h0800 && a < 16'h1000) begin
      idx = (a - 16'h0800) / 16'h40;
      if (idx < arp_tb_cfg_pkg::NUM_PD) begin
        case ((a - 16'h0800) % 16'h40)
          16'h00:                         kind = K_PD_REQ;
          16'h04:                         kind = K_PD_CTRL;
          16'h08:                         kind = K_PD_STATUS;
          16'h0C:                         kind = K_PD_FAULT_CLR;
          16'h10:                         kind = K_PD_SLOT;
          16'h14:                         kind = K_PD_WAKE_MASK;
          16'h18:                         kind = K_PD_WEIGHT;
          16'h1C:                         kind = K_PD_DEP;
          16'h20, 16'h24, 16'h28, 16'h2C: kind = K_PD_DLY;
          default:                        kind = K_NONE;
        endcase
      end
    end else if (a >= 16'h1000 && a < 16'h1200) begin
      idx = (a - 16'h1000) / 8;
      if (idx < arp_tb_cfg_pkg::NUM_CLK) kind = (a[2] == 1'b0) ? K_CLK_CFG : K_CLK_STATUS;
    end else if (a >= 16'h1400 && a < 16'h1480) begin
      idx = (a - 16'h1400) / 4;
      if (idx < arp_tb_cfg_pkg::NUM_RST) kind = K_RST_CFG;
    end
    case (kind)
      K_NONE: cls = C_UNMAPPED;
      K_ID, K_CONFIG0, K_CONFIG1, K_IRQ_STATUS, K_WAKE_IN, K_INRUSH_STATUS, K_DEP_STATUS,
      K_RST_REASON, K_RST_STATUS, K_PD_STATUS, K_CLK_STATUS:
      cls = C_RO;
      K_IRQ_RAW, K_PD_DONE, K_PD_DENY, K_PD_FAULT, K_PD_WAKE: cls = C_W1C;
      K_SYS_RST, K_PD_REQ, K_PD_FAULT_CLR: cls = C_CMD;
      K_PD_DEP: cls = C_CHECKED;
      default: cls = C_RW;
    endcase
  endfunction

  // Read-back mask of a read/write register.
  function logic [31:0] rw_mask(kind_e kind);
    case (kind)
      K_IRQ_EN:        return 32'h0000_07FF;
      K_INRUSH_BUDGET: return 32'h0000_03FF;
      K_INRUSH_AGE:    return 32'h0000_00FF;
      K_ACK_TIMEOUT:   return 32'h0000_FFFF;
      K_DLY_PRESCALE:  return 32'h0000_00FF;
      K_PD_CTRL:       return 32'hFFFF_0037;
      K_PD_SLOT:       return 32'((64'd1 << (2 * arp_tb_cfg_pkg::NUM_SLOT)) - 1);
      K_PD_WAKE_MASK:  return 32'((64'd1 << arp_tb_cfg_pkg::NUM_WAKE) - 1);
      K_PD_WEIGHT:     return 32'h0000_FFFF;
      K_PD_DLY:        return 32'hFFFF_FFFF;
      K_CLK_CFG:       return 32'h00FF_01FF;
      K_RST_CFG:       return 32'h0000_0107;
      default:         return 32'h0;
    endcase
  endfunction

  function logic [31:0] rw_reset(kind_e kind);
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
      default:         return 32'h0;
    endcase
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
    return rw_reset(k);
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
    version++;
  endfunction

  function logic [15:0] pd_addr(int unsigned d, int unsigned off);
    return 16'(16'h0800 + d * 16'h40 + off);
  endfunction

  function logic [15:0] clk_addr(int unsigned c, int unsigned off);
    return 16'(16'h1000 + c * 8 + off);
  endfunction

  function logic [15:0] rst_addr(int unsigned r);
    return 16'(16'h1400 + r * 4);
  endfunction
endclass
