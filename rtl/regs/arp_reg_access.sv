// Attribute check of the command in the execute stage of the register block (aon_clk).
// Function : from the command's address, world (PPROT[1]), direction, class and write data, and
//            the attributes in effect, decides how the command executes. A non-secure access to
//            a secure register is dropped (null_o: no register access, no strobe, no push; a
//            response of zero if one is owed, with PSLVERR while err_en_i is set) and is a
//            violation. A non-secure access to a split register sees and changes only the
//            fields of non-secure resources (rkind_o and rmask_o, wmask_o); a one written to a
//            field of a
//            secure resource of a write-one-to-clear register is a violation. A secure command
//            passes with every bit.
// Latency  : combinational, in the execute cycle. The attributes are flops, and an attribute
//            write executes in an earlier cycle than any command behind it.
// Handshake: none (clock and reset are for the assertions only).
module arp_reg_access
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned                             NUM_PD   = 3,
    parameter int unsigned                             NUM_CLK  = 8,
    parameter int unsigned                             NUM_RST  = 4,
    parameter int unsigned                             NUM_PLL  = 2,
    parameter int unsigned                             NUM_DVFS = 1,
    parameter logic        [MAX_CLK-1:0][PD_IDX_W-1:0] CLK_PD   = '0,  // power domain of a clock
    parameter logic        [MAX_RST-1:0][PD_IDX_W-1:0] RST_PD   = '0   // power domain of a reset
) (
    // Always-on clock and reset (assertions)
    input  logic                                      aon_clk_i,
    input  logic                                      aon_rst_ni,
    // Command in the execute register
    input  logic                                      valid_i,
    input  arp_reg_cmd_t                              cmd_i,
    // Attributes in effect, instance attributes reported by the unit ranges, error control
    input  arp_sec_attr_t                             attr_i,
    input  logic          [NUM_RANGE-1:0][INST_W-1:0] range_ns_i,
    input  logic                                      err_en_i,
    // Decision
    output logic                                      null_o,      // execute with no access
    output logic                                      viol_o,      // the command is a violation
    output logic                                      err_o,       // its response is PSLVERR
    output logic          [   DATA_W-1:0]             wmask_o,     // write data bits kept
    output arp_rmask_e                                rkind_o,     // fields its read returns
    // Read in flight (its data loads the response register now): the fields it returns, and
    // their bits from the attributes in effect (those of its execute cycle)
    input  arp_rmask_e                                rkind_i,
    output logic          [   DATA_W-1:0]             rmask_o
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_reg_access: NUM_PD out of range");
  end
  if (NUM_PLL < 1 || NUM_PLL > MAX_PLL) begin : g_chk_num_pll
    $error("arp_reg_access: NUM_PLL out of range");
  end
  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_num_dvfs
    $error("arp_reg_access: NUM_DVFS out of range");
  end
  if (NUM_CLK < 1 || NUM_CLK > MAX_CLK) begin : g_chk_num_clk
    $error("arp_reg_access: NUM_CLK out of range");
  end
  if (NUM_RST < 1 || NUM_RST > MAX_RST) begin : g_chk_num_rst
    $error("arp_reg_access: NUM_RST out of range");
  end

  // ----------------------------------------------------------------------------------------------
  // Attributes of the resources, one bit per configured instance (the attribute registers hold
  // zero past the configured counts, so an index past them reads secure, as the full vectors)
  // ----------------------------------------------------------------------------------------------
  logic [  NUM_PD-1:0] pd_ns;
  logic [NUM_DVFS-1:0] dvfs_ns;
  logic [ NUM_PLL-1:0] pll_ns;
  logic [ NUM_CLK-1:0] clk_ns;  // a clock and a reset domain: their power domain's (topology)
  logic [ NUM_RST-1:0] rst_ns;

  always_comb begin : p_topo_attr
    pd_ns   = attr_i.pd_ns[NUM_PD-1:0];
    dvfs_ns = attr_i.dvfs_ns[NUM_DVFS-1:0];
    pll_ns  = attr_i.pll_ns[NUM_PLL-1:0];
    for (int unsigned c = 0; c < NUM_CLK; c++) clk_ns[c] = attr_i.pd_ns[CLK_PD[c]];
    for (int unsigned r = 0; r < NUM_RST; r++) rst_ns[r] = attr_i.pd_ns[RST_PD[r]];
  end

  // Attribute bit of instance idx (zero past the configured count)
  function automatic logic f_pick_pd(logic [NUM_PD-1:0] v, logic [PD_IDX_W-1:0] idx);
    logic r;
    r = 1'b0;
    for (int unsigned i = 0; i < NUM_PD; i++) r = r | (v[i] && (idx == PD_IDX_W'(i)));
    return r;
  endfunction

  // Bits of the split registers that are fields of a resource (a bit per power domain, per reset
  // domain, per PLL in each byte of PLL_EVT); the other bits belong to no resource, so a one
  // written there is no violation
  localparam logic [MAX_PLL-1:0] PLL_FIELDS = MAX_PLL'((64'd1 << NUM_PLL) - 1);
  localparam logic [DATA_W-1:0] PD_FIELDS = DATA_W'((64'd1 << NUM_PD) - 1);
  localparam logic [DATA_W-1:0] RST_FIELDS = DATA_W'((64'd1 << NUM_RST) - 1);
  localparam logic [DATA_W-1:0] PLLEVT_FIELDS = DATA_W'({PLL_FIELDS, PLL_FIELDS, PLL_FIELDS});

  // ----------------------------------------------------------------------------------------------
  // Resource of the address, decoded from its bit fields (the specification's attribute table;
  // the package's arp_reg_res is the same table as one function), and the bits a non-secure
  // access may see and change. Addresses that decode UNMAPPED never reach the execute stage.
  // ----------------------------------------------------------------------------------------------
  logic [APB_ADDR_W-1:0] addr;
  logic [SUB_ADDR_W-1:0] off;  // offset inside a unit range
  logic                  glb_blk;
  logic                  pd_blk;
  logic                  clk_blk;
  logic                  rst_blk;
  logic [ NUM_RANGE-1:0] rng;  // unit range r addressed
  logic                  split_pd;  // a bit per power domain
  logic                  split_rst;  // a bit per reset domain
  logic                  split_pll;  // PLL_EVT
  logic                  banked;  // IRQ_RAW, IRQ_EN, IRQ_STATUS
  logic                  whole;  // the register belongs to one resource (or is public)
  logic                  res_ns;  // that resource is non-secure, or the register is public
  logic                  sel_pd;  // CL_CTRL: its cluster-domain field names a power domain
  logic                  sel_ok;  // a write that names a power domain names a non-secure one
  logic [  PD_IDX_W-1:0] sel_dom;
  logic [INST_IDX_W-1:0] wkup_idx;  // comparator block of the timer range
  logic [    DATA_W-1:0] ns_bits;  // split or banked register: fields of non-secure resources
  logic [    DATA_W-1:0] sec_bits;  // and the fields of secure ones (a one there: a violation)
  logic [    DATA_W-1:0] wbits;  // bits the write sets to one, in its enabled byte lanes

  always_comb begin : p_block
    addr    = {cmd_i.addr[APB_ADDR_W-1:2], 2'b00};
    off     = addr[SUB_ADDR_W-1:0];
    glb_blk = (addr[APB_ADDR_W-1:8] == '0);
    pd_blk  = (addr[APB_ADDR_W-1:11] == PD_BASE[APB_ADDR_W-1:11]);
    clk_blk = (addr[APB_ADDR_W-1:9] == CLK_BASE[APB_ADDR_W-1:9]);
    rst_blk = (addr[APB_ADDR_W-1:7] == RST_BASE[APB_ADDR_W-1:7]);
    for (int unsigned r = 0; r < NUM_RANGE; r++) begin
      rng[r] = (addr[APB_ADDR_W-1:SUB_ADDR_W] == arp_range_hi(r));
    end
    wkup_idx = INST_IDX_W'(off[7:5] - INST_IDX_W'(WK_J_BASE[7:5]));
  end

  // Split and banked registers: the global block's event, status and interrupt words, PLL_EVT
  // and every register of the debug range
  always_comb begin : p_split
    banked    = 1'b0;
    split_pd  = rng[RANGE_DBG];
    split_rst = 1'b0;
    split_pll = rng[RANGE_PLL] && (off == PLL_EVT);
    if (glb_blk) begin
      unique case (addr[7:0])
        REG_IRQ_RAW[7:0], REG_IRQ_EN[7:0], REG_IRQ_STATUS[7:0]: banked = 1'b1;
        REG_PD_DONE[7:0], REG_PD_DENY[7:0], REG_PD_FAULT[7:0], REG_PD_WAKE[7:0],
        REG_PD_DEVCH_TO[7:0], REG_PD_FCLR_DONE[7:0], REG_PD_FCLR_FAIL[7:0]:
        split_pd = 1'b1;
        REG_PD_QOVF[7:0]: split_pd = 1'b1;  // full-queue stall bound
        REG_RST_STATUS[7:0]: split_rst = 1'b1;
        default: ;
      endcase
    end
    whole = !(banked || split_pd || split_rst || split_pll);
  end

  // A register of one resource: its attribute, by block; every other register is secure only
  always_comb begin : p_whole
    res_ns = 1'b0;
    sel_pd = 1'b0;
    if (glb_blk) begin
      res_ns = (addr[7:0] == REG_ID[7:0]) || (addr[7:0] == REG_CONFIG0[7:0]) ||
               (addr[7:0] == REG_CONFIG1[7:0]);
    end
    // Inrush weights and the dependency matrix are secure only in every domain's block
    if (pd_blk && (addr[5:0] != PD_WEIGHT) && (addr[5:0] != PD_DEP)) begin
      res_ns = f_pick_pd(pd_ns, addr[10:6]);
    end
    if (clk_blk) begin
      for (int unsigned c = 0; c < NUM_CLK; c++) begin
        if (addr[8:3] == CLK_IDX_W'(c)) res_ns = clk_ns[c];
      end
    end
    if (rst_blk) begin
      for (int unsigned r = 0; r < NUM_RST; r++) begin
        if (addr[6:2] == RST_IDX_W'(r)) res_ns = rst_ns[r];
      end
    end
    // PLL p's block; PLL_TIMING is shared by every PLL
    if (rng[RANGE_PLL] && (off[9:7] == PLL_P_BASE[9:7])) begin
      for (int unsigned p = 0; p < NUM_PLL; p++) begin
        if (off[6:4] == PLL_IDX_W'(p)) res_ns = pll_ns[p];
      end
    end
    // DVFS domain k's block at 0x100 k in the DVFS, AVS and governor ranges, at 0x80 k in the
    // second energy range
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      if ((rng[RANGE_DVFS] || rng[RANGE_AVS] || rng[RANGE_GOV]) && (off[9:8] == 2'(k))) begin
        res_ns = dvfs_ns[k];
      end
      if (rng[RANGE_ENERGY2] && (off[8:7] == 2'(k))) res_ns = dvfs_ns[k];
    end
    // Energy counters: power domain d's block
    if (rng[RANGE_ENERGY]) res_ns = f_pick_pd(pd_ns, off[9:5]);
    // Cluster c's block at 0x20 c: the attribute of its cluster domain, which the unit reports;
    // CL_CTRL names that domain in its own field
    if (rng[RANGE_CLUSTER]) begin
      res_ns = range_ns_i[RANGE_CLUSTER][INST_IDX_W'(off[7:5])];
      sel_pd = (off[4:0] == CL_CTRL);
    end
    // Wake-up timer: the timestamp words are public, comparator j's block has its attribute
    if (rng[RANGE_WKUP]) begin
      res_ns = (off[9:6] == 4'h0) || range_ns_i[RANGE_WKUP][wkup_idx];
    end
    // Clock monitors: PLL p's block at 0x20 p belongs to PLL p; the reference clock's block
    // (0x100) is secure only
    if (rng[RANGE_CLKMON] && (off[9:8] == 2'b00)) begin
      for (int unsigned p = 0; p < NUM_PLL; p++) begin
        if (off[7:5] == PLL_IDX_W'(p)) res_ns = pll_ns[p];
      end
    end
  end

  always_comb begin : p_fields
    ns_bits  = '0;
    sec_bits = '0;
    if (split_pd) begin
      ns_bits  = DATA_W'(pd_ns);
      sec_bits = PD_FIELDS & ~ns_bits;
    end
    if (split_rst) begin
      ns_bits  = DATA_W'(rst_ns);
      sec_bits = RST_FIELDS & ~ns_bits;
    end
    if (split_pll) begin
      ns_bits  = DATA_W'({MAX_PLL'(pll_ns), MAX_PLL'(pll_ns), MAX_PLL'(pll_ns)});
      sec_bits = PLLEVT_FIELDS & ~ns_bits;
    end
    if (banked) begin
      ns_bits  = IRQ_NS_SOURCES;
      sec_bits = IRQ_SECURE_SOURCES;
    end
    // A register whose own field names its power domain: the domain a write names must be
    // non-secure too (a write whose byte lane leaves the field names no new domain)
    sel_dom = cmd_i.wdata[CL_CTRL_DOM_LSB+:PD_IDX_W];
    sel_ok = !sel_pd || !cmd_i.write || !cmd_i.strb[CL_CTRL_DOM_LSB/8] || f_pick_pd(pd_ns, sel_dom);
    wbits = cmd_i.wdata & arp_strb_mask(cmd_i.strb);
  end

  // ----------------------------------------------------------------------------------------------
  // Decision (a secure access always passes with every bit)
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_decide
    null_o  = 1'b0;
    viol_o  = 1'b0;
    wmask_o = '1;
    rkind_o = RMASK_ALL;
    if (cmd_i.ns) begin
      if (whole) begin
        null_o = !(res_ns && sel_ok);
        viol_o = !(res_ns && sel_ok);
      end else begin
        // The non-secure bank of the interrupt registers holds only non-secure sources, so
        // its read needs no mask
        if (split_pd) rkind_o = RMASK_PD;
        if (split_rst) rkind_o = RMASK_RST;
        if (split_pll) rkind_o = RMASK_PLL;
        wmask_o = ns_bits;
        // A one in a field of a secure resource (for the interrupt registers: in the bit of a
        // secure-only source) is a violation
        viol_o  = cmd_i.write && (cmd_i.rclass == RC_W1C) && ((wbits & sec_bits) != '0);
      end
    end
    err_o = null_o && err_en_i;
  end

  // Read data bits of the read in flight
  always_comb begin : p_rmask
    unique case (rkind_i)
      RMASK_PD:  rmask_o = DATA_W'(pd_ns);
      RMASK_RST: rmask_o = DATA_W'(rst_ns);
      RMASK_PLL: rmask_o = DATA_W'({MAX_PLL'(pll_ns), MAX_PLL'(pll_ns), MAX_PLL'(pll_ns)});
      default:   rmask_o = '1;
    endcase
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // A secure command is never dropped or recorded; a dropped command is a violation
  `ARP_ASSERT_EXPR(a_secure_passes, !(valid_i && !cmd_i.ns) || (!null_o && !viol_o), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_null_is_viol, !(valid_i && null_o) || viol_o, aon_clk_i, aon_rst_ni)
  // A split register is never dropped: its non-secure fields stay reachable
  `ARP_ASSERT_EXPR(a_split_not_null, !(valid_i && !whole) || !null_o, aon_clk_i, aon_rst_ni)

  // The epoch and need_rsp of the command are the dispatcher's; address bits [1:0] are zero; the
  // ranges of secure-only registers need no attribute; the attribute vectors past the configured
  // counts, and the instance attributes of ranges other than the cluster and timer ranges, are
  // zero
  logic unused_bits;
  assign unused_bits = ^{cmd_i.epoch, cmd_i.need_rsp, cmd_i.addr[1:0], rng, attr_i, range_ns_i};

endmodule
