// Wake-up timer range register file: timestamp words with one snapshot per world, and per
// comparator WK_CTRL_j, WK_VAL_LO_j, WK_VAL_HI_j, WK_IVAL_j, WK_MASK_j and WK_EVT_j.
// Function : holds every comparator's registers for the timer, taking the timer's hardware
//            updates (a one-shot match clears the enable, a periodic match advances the value;
//            a software write of the same register in that cycle wins for the word it writes);
//            a read of WK_TS_LO or WK_TS_NS_LO returns the timestamp's low word and loads that
//            pair's snapshot with the true high word of the same cycle, so the pair reads one
//            64-bit value; collects the match and late events in WK_EVT_j (write one to clear,
//            set over clear) and serves reads.
// Latency  : a write is seen by the timer in the cycle after its strobe; read data is registered,
//            valid in the cycle after rd and held until the next rd; sub_rsp_o.evt[j] is the
//            timer's match flop of comparator j (the pending bit is set one cycle later).
// Handshake: sub_req_i.wr and sub_req_i.rd are one-cycle strobes, the access class checked in
//            apb_clk; upd_i is valid in its cycle only.
module arp_wkup_regs
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_WKUP_CMP = 2,
    parameter int unsigned NUM_PD       = 3
) (
    // Always-on clock and reset
    input  logic                             aon_clk_i,
    input  logic                             aon_rst_ni,
    // Register block: accesses of the timer range, read data and interrupt events
    input  arp_sub_req_t                     sub_req_i,
    output arp_sub_rsp_t                     sub_rsp_o,
    // Security split: attribute of each comparator (SEC_WKUP_NS bit j; 1: non-secure)
    input  logic          [NUM_WKUP_CMP-1:0] cmp_ns_i,
    // Timer: comparator registers out, hardware updates, timestamp and events in
    output arp_wkup_cfg_t [NUM_WKUP_CMP-1:0] cfg_o,
    input  arp_wkup_upd_t [NUM_WKUP_CMP-1:0] upd_i,
    input  logic          [ WKUP_HALF_W-1:0] ts_lo_i,
    input  logic          [ WKUP_HALF_W-1:0] ts_hi_i,
    input  logic          [NUM_WKUP_CMP-1:0] match_i,
    input  logic          [NUM_WKUP_CMP-1:0] late_i
);

  `include "arp_assert.svh"

  if (NUM_WKUP_CMP < 1 || NUM_WKUP_CMP > MAX_WKUP_CMP) begin : g_chk_num_cmp
    $error("arp_wkup_regs: NUM_WKUP_CMP out of range");
  end
  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_wkup_regs: NUM_PD out of range");
  end
  if (NUM_WKUP_CMP > SUB_EVT_W) begin : g_chk_evt_w
    $error("arp_wkup_regs: more comparators than event bits");
  end

  localparam int unsigned HW = WKUP_HALF_W;
  localparam int unsigned EVT_W = 2;  // WK_EVT_j: match, late

  // ----------------------------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------------------------
  logic [SUB_ADDR_W-1:0] addr;
  logic                  glb;  // the timestamp words (offsets below WK_J_BASE)
  logic [           4:0] off;  // offset inside a comparator block
  logic [           3:0] jidx;  // comparator j of the block
  logic [    DATA_W-1:0] wmask;  // byte-lane mask of the write

  assign addr  = {sub_req_i.addr[SUB_ADDR_W-1:2], 2'b00};
  assign glb   = (addr[9:6] == 4'h0);
  assign off   = addr[4:0];
  assign jidx  = 4'(arp_wkup_idx(addr));
  assign wmask = arp_strb_mask(sub_req_i.strb);

  // The mask's lanes above the widest register field (the domain mask) are not used.
  logic unused_wmask;
  assign unused_wmask = ^wmask;

  // ----------------------------------------------------------------------------------------------
  // Comparator registers
  // ----------------------------------------------------------------------------------------------
  logic [NUM_WKUP_CMP-1:0]                  en_q;
  logic [NUM_WKUP_CMP-1:0]                  per_q;
  logic [NUM_WKUP_CMP-1:0][         HW-1:0] vlo_q;
  logic [NUM_WKUP_CMP-1:0][         HW-1:0] vhi_q;
  logic [NUM_WKUP_CMP-1:0][WKUP_IVAL_W-1:0] ival_q;
  logic [NUM_WKUP_CMP-1:0][     NUM_PD-1:0] mask_q;
  logic [NUM_WKUP_CMP-1:0][      EVT_W-1:0] evt_q;

  for (genvar j = 0; j < NUM_WKUP_CMP; j++) begin : g_cmp
    logic             wr_j;  // a software write of comparator j's block
    logic [EVT_W-1:0] evt_clr;

    assign wr_j = sub_req_i.wr && !glb && !addr[9] && (32'(jidx) == j);

    // A one-shot match clears the enable unless software writes WK_CTRL_j in that cycle.
    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        en_q[j]  <= 1'b0;
        per_q[j] <= 1'b0;
      end else if (wr_j && (off == WK_CTRL) && sub_req_i.strb[0]) begin
        en_q[j]  <= sub_req_i.wdata[WK_CTRL_EN];
        per_q[j] <= sub_req_i.wdata[WK_CTRL_PERIODIC];
      end else if (upd_i[j].en_clr) begin
        en_q[j] <= 1'b0;
      end
    end

    // A periodic match advances both words; a software write in that cycle wins for the bytes
    // it carries, and every other byte takes the advanced value (the write merges onto it).
    logic [HW-1:0] vlo_base;  // the word a write merges onto: advanced in a periodic hit
    logic [HW-1:0] vhi_base;

    assign vlo_base = upd_i[j].adv ? upd_i[j].val[HW-1:0] : vlo_q[j];
    assign vhi_base = upd_i[j].adv ? upd_i[j].val[WKUP_TS_W-1:HW] : vhi_q[j];

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        vlo_q[j] <= '0;
      end else if (wr_j && (off == WK_VAL_LO)) begin
        vlo_q[j] <= arp_wmerge(vlo_base, sub_req_i.wdata, sub_req_i.strb);
      end else if (upd_i[j].adv) begin
        vlo_q[j] <= vlo_base;
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        vhi_q[j] <= '0;
      end else if (wr_j && (off == WK_VAL_HI)) begin
        vhi_q[j] <= arp_wmerge(vhi_base, sub_req_i.wdata, sub_req_i.strb);
      end else if (upd_i[j].adv) begin
        vhi_q[j] <= vhi_base;
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        ival_q[j] <= '0;
      end else if (wr_j && (off == WK_IVAL)) begin
        ival_q[j] <= arp_wmerge(ival_q[j], sub_req_i.wdata, sub_req_i.strb);
      end
    end

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        mask_q[j] <= '0;
      end else if (wr_j && (off == WK_MASK)) begin
        mask_q[j] <= (mask_q[j] & ~wmask[NUM_PD-1:0]) | (sub_req_i.wdata[NUM_PD-1:0] &
                                                         wmask[NUM_PD-1:0]);
      end
    end

    assign evt_clr = (wr_j && (off == WK_EVT)) ? (sub_req_i.wdata[EVT_W-1:0] & wmask[EVT_W-1:0])
        : '0;

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        evt_q[j] <= '0;
      end else begin
        evt_q[j] <= (evt_q[j] & ~evt_clr) | {late_i[j], match_i[j]};
      end
    end

    always_comb begin
      cfg_o[j]          = '0;
      cfg_o[j].en       = en_q[j];
      cfg_o[j].periodic = per_q[j];
      cfg_o[j].val      = {vhi_q[j], vlo_q[j]};
      cfg_o[j].ival     = ival_q[j];
      cfg_o[j].mask     = MAX_PD'(mask_q[j]);
      cfg_o[j].ns       = cmp_ns_i[j];
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Timestamp snapshots: the true high word of the low word's read cycle, one pair per world
  // ----------------------------------------------------------------------------------------------
  logic [HW-1:0] snap_s_q;
  logic [HW-1:0] snap_ns_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      snap_s_q <= '0;
    end else if (sub_req_i.rd && (addr == WK_TS_LO)) begin
      snap_s_q <= ts_hi_i;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      snap_ns_q <= '0;
    end else if (sub_req_i.rd && (addr == WK_TS_NS_LO)) begin
      snap_ns_q <= ts_hi_i;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Read data: the comparator block by index and offset, or a timestamp word, into one register
  // ----------------------------------------------------------------------------------------------
  logic [DATA_W-1:0] cmp_rd;
  logic [DATA_W-1:0] rdata_d;

  always_comb begin : p_cmp_rd
    cmp_rd = '0;
    for (int unsigned j = 0; j < NUM_WKUP_CMP; j++) begin
      if (32'(jidx) == j) begin
        unique case (off)
          WK_CTRL: begin
            cmp_rd[WK_CTRL_EN]       = en_q[j];
            cmp_rd[WK_CTRL_PERIODIC] = per_q[j];
          end
          WK_VAL_LO: cmp_rd = vlo_q[j];
          WK_VAL_HI: cmp_rd = vhi_q[j];
          WK_IVAL:   cmp_rd = ival_q[j];
          WK_MASK:   cmp_rd = DATA_W'(mask_q[j]);
          WK_EVT:    cmp_rd = DATA_W'(evt_q[j]);
          default:   cmp_rd = '0;
        endcase
      end
    end
  end

  always_comb begin : p_rdata
    rdata_d = cmp_rd;
    if (glb) begin
      unique case (addr)
        WK_TS_LO, WK_TS_NS_LO: rdata_d = ts_lo_i;
        WK_TS_HI:              rdata_d = snap_s_q;
        WK_TS_NS_HI:           rdata_d = snap_ns_q;
        default:               rdata_d = '0;
      endcase
    end
  end

  // Read register and interrupt events: bit j, comparator j's match (its own attribute's bank),
  // in the match's cycle
  arp_sub_rsp #(
      .EVT_N  (NUM_WKUP_CMP),
      .EVT_REG(1'b0)
  ) u_rsp (
      .aon_clk_i (aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .rd_i      (sub_req_i.rd),
      .rdata_i   (rdata_d),
      .idx_i     (1'b0),
      .evt_i     (match_i),
      .sub_rsp_o (sub_rsp_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Assertions and cover points
  // ----------------------------------------------------------------------------------------------
  logic cmp_mapped;  // a register of an implemented comparator
  logic rw_mapped;  // a writable register of this range
  logic rd_mapped;  // a readable register of this range

  assign cmp_mapped = !glb && !addr[9] && (32'(jidx) < NUM_WKUP_CMP) && (off <= WK_EVT);
  assign rw_mapped  = cmp_mapped;
  assign rd_mapped  = cmp_mapped || (glb && (addr[5:0] <= WK_TS_NS_HI[5:0]));

  `ARP_ASSERT_EXPR(a_no_wr_rd, !(sub_req_i.wr && sub_req_i.rd), aon_clk_i, aon_rst_ni)
  // Only RW and W1C registers are written (the class is checked in apb_clk).
  `ARP_ASSERT_EXPR(a_wr_class, !sub_req_i.wr || rw_mapped, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_mapped, !sub_req_i.rd || rd_mapped, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {sub_rsp_o, cfg_o}, aon_clk_i, aon_rst_ni)

`ifdef ARP_CHECKERS
  logic [NUM_WKUP_CMP-1:0] c_sw_hw;  // a software write of a register the timer updates

  for (genvar j = 0; j < NUM_WKUP_CMP; j++) begin : g_cov
    assign c_sw_hw[j] = sub_req_i.wr && !glb && (32'(jidx) == j) &&
        (((off == WK_CTRL) && upd_i[j].en_clr) ||
         (((off == WK_VAL_LO) || (off == WK_VAL_HI)) && upd_i[j].adv));
  end

  `ARP_COVER(c_sw_over_hw, |c_sw_hw, aon_clk_i, aon_rst_ni)
  // A low-word read in the cycle after the low half wrapped (the carry not yet in the high half)
  `ARP_COVER(c_rd_at_carry, sub_req_i.rd && glb && !addr[2] && (ts_lo_i == '0), aon_clk_i,
             aon_rst_ni)
`endif

endmodule
