// Register map of the PLL, DVFS and thermal ranges, typed in from the specification (PLL
// manager, DVFS controller and thermal manager, registers): named offsets, address functions,
// read-back masks and reset values of the RW registers, and the values software wrote, for the
// unit reference models. The unit tests reach these ranges through their own accessors (the
// expected PSLVERR of each access is decided there), so the power reference model is not
// involved.
class arp_pdt_regs;
  localparam logic [15:0] PLL_BASE = 16'h2000;
  localparam logic [15:0] DVFS_BASE = 16'h2400;
  localparam logic [15:0] TH_BASE = 16'h2800;
  // PLL range: globals, then PLL p at 0x080 + 0x10 p
  localparam logic [9:0] PLL_TIMING = 10'h000;  // RW
  localparam logic [9:0] PLL_EVT = 10'h004;  // W1C [p] locked, [8+p] loss, [16+p] error
  localparam logic [3:0] PLL_CTRL = 4'h0;  // RW [0] enable, [15:8] setting
  localparam logic [3:0] PLL_STATUS = 4'h4;  // RO
  localparam logic [3:0] PLL_CMD = 4'h8;  // CMD [0] clear the lock-loss count
  // DVFS domain k at 0x100 k
  localparam logic [7:0] DVFS_REQ = 8'h00;  // CMD [3:0] requested point
  localparam logic [7:0] DVFS_TIMING = 8'h04;  // RW [15:0] settle, [31:16] timeout
  localparam logic [7:0] DVFS_STATUS = 8'h08;  // RO
  localparam logic [7:0] DVFS_EVT = 8'h0C;  // W1C [0] done, [1] fault
  localparam logic [7:0] DVFS_CMD = 8'h10;  // CMD [0] clear FAULT
  localparam logic [7:0] DVFS_OPP0 = 8'h40;  // RW point i at 0x40 + 4 i
  // Thermal globals, then sensor s at 0x080 + 0x10 s
  localparam logic [9:0] TH_CTRL = 10'h000;
  localparam logic [9:0] TH_PERIOD = 10'h004;
  localparam logic [9:0] TH_EMG_MASK = 10'h008;
  localparam logic [9:0] TH_EMG_TIMING = 10'h00C;
  localparam logic [9:0] TH_TRIG = 10'h010;
  localparam logic [9:0] TH_STATUS = 10'h014;
  localparam logic [9:0] TH_EVT0 = 10'h018;
  localparam logic [9:0] TH_EVT1 = 10'h01C;
  localparam logic [9:0] TH_MAP = 10'h020;
  localparam logic [9:0] TH_CAP = 10'h024;
  localparam logic [3:0] TS_THR = 4'h0;
  localparam logic [3:0] TS_CRIT = 4'h4;
  localparam logic [3:0] TS_HYST = 4'h8;
  localparam logic [3:0] TS_STATUS = 4'hC;
  localparam logic [31:0] TH_TRIG_KEY = 32'h5AFE_0002;

  logic [31:0] rw_val[int unsigned];  // written values by word address

  function new();
    reset();
  endfunction

  function void reset();
    rw_val.delete();
  endfunction

  // ---- Addresses ----------------------------------------------------------------------------
  function logic [15:0] pll_glb_addr(logic [9:0] off);
    return PLL_BASE + 16'(off);
  endfunction

  function logic [15:0] pll_addr(int unsigned p, logic [3:0] off);
    return 16'(PLL_BASE + 16'h080 + p * 16'h10 + off);
  endfunction

  function logic [15:0] dvfs_addr(int unsigned k, logic [7:0] off);
    return 16'(DVFS_BASE + k * 16'h100 + off);
  endfunction

  function logic [15:0] opp_addr(int unsigned k, int unsigned i);
    return 16'(DVFS_BASE + k * 16'h100 + DVFS_OPP0 + 4 * i);
  endfunction

  function logic [15:0] th_addr(logic [9:0] off);
    return TH_BASE + 16'(off);
  endfunction

  function logic [15:0] ts_addr(int unsigned s, logic [3:0] off);
    return 16'(TH_BASE + 16'h080 + s * 16'h10 + off);
  endfunction

  // ---- RW registers -------------------------------------------------------------------------
  // Bits of TH_MAP that exist: [4s+k] for every sensor s and DVFS domain k
  static function logic [31:0] th_map_all();
    logic [31:0] m;
    m = '0;
    for (int s = 0; s < NUM_SENSOR; s++) for (int k = 0; k < NUM_DVFS; k++) m[4*s+k] = 1'b1;
    return m;
  endfunction

  // Read-back mask and reset value of a RW register (mask 0: not a RW register of the ranges)
  function void rw_info(logic [15:0] a, output logic [31:0] mask, output logic [31:0] rst);
    logic [9:0] o;
    o    = a[9:0];
    mask = '0;
    rst  = '0;
    if (a[15:10] == PLL_BASE[15:10]) begin
      if (o == PLL_TIMING) begin
        mask = 32'hFFFF_FFFF;
        rst  = 32'h4210_0400;
      end else if (o[9:7] == 3'b001 && o[6:4] < NUM_PLL && o[3:0] == PLL_CTRL) begin
        mask = 32'h0000_FF01;
      end
    end else if (a[15:10] == DVFS_BASE[15:10] && o[9:8] < NUM_DVFS) begin
      if (o[7:6] == 2'b01 && o[5:2] < NUM_OPP) begin
        mask = 32'h000F_FFFF;
        rst  = {12'd0, 4'(NUM_OPP - 1 - o[5:2]), 8'd0, 8'(8'h40 + 8 * o[5:2])};
      end else if (o[7:0] == DVFS_TIMING) begin
        mask = 32'hFFFF_FFFF;
        rst  = 32'h0100_0010;
      end
    end else if (a[15:10] == TH_BASE[15:10]) begin
      if (o[9:7] == 3'b001) begin
        if (o[6:4] < NUM_SENSOR) begin
          case (o[3:0])
            TS_THR: begin
              mask = 32'h03FF_03FF;
              rst  = 32'h0320_02BC;
            end
            TS_CRIT: begin
              mask = 32'h0000_03FF;
              rst  = 32'h0000_0384;
            end
            TS_HYST: begin
              mask = 32'h00FF_FFFF;
              rst  = 32'h0010_1010;
            end
            default: ;
          endcase
        end
      end else begin
        case (o)
          TH_CTRL: begin
            mask = 32'h0000_0700 | 32'((1 << NUM_SENSOR) - 1);
            rst  = 32'h200;
          end
          TH_PERIOD: begin
            mask = 32'hFFFF_FFFF;
            rst  = 32'h0100_0040;
          end
          TH_EMG_MASK: begin
            mask = 32'((64'd1 << NUM_PD) - 1);
            rst  = mask;
          end
          TH_EMG_TIMING: begin
            mask = 32'hFFFF_FFFF;
            rst  = 32'h0040_0400;
          end
          TH_MAP: begin
            mask = th_map_all();
            rst  = mask;
          end
          TH_CAP: begin
            mask = 32'((64'd1 << (8 * NUM_DVFS)) - 1);
            for (int k = 0; k < NUM_DVFS; k++) rst[8*k+:8] = {4'(NUM_OPP / 4), 4'(NUM_OPP / 2)};
          end
          default: ;
        endcase
      end
    end
  endfunction

  function bit is_rw(logic [15:0] addr);
    logic [31:0] m;
    logic [31:0] r;
    rw_info({addr[15:2], 2'b00}, m, r);
    return m != '0;
  endfunction

  function logic [31:0] get_rw(logic [15:0] addr);
    logic [15:0] a;
    logic [31:0] m;
    logic [31:0] r;
    a = {addr[15:2], 2'b00};
    rw_info(a, m, r);
    if (rw_val.exists(a)) return rw_val[a];
    return r;
  endfunction

  function void put_rw(logic [15:0] addr, logic [31:0] data);
    logic [15:0] a;
    logic [31:0] m;
    logic [31:0] r;
    a = {addr[15:2], 2'b00};
    rw_info(a, m, r);
    rw_val[a] = data & m;
  endfunction
endclass
