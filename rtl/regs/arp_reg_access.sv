// Attribute check of the command in the execute stage of the register block (aon_clk).
// Function : from the command's address, world (PPROT[1]), direction, class and write data, and
//            the attributes in effect, decides how the command executes. A non-secure access to
//            a secure register is dropped (null_o: no register access, no strobe, no push; a
//            response of zero if one is owed, with PSLVERR while err_en_i is set) and is a
//            violation. A non-secure access to a split register sees and changes only the
//            fields of non-secure resources (rmask_o, wmask_o); a one written to a field of a
//            secure resource of a write-one-to-clear register is a violation. A secure command
//            passes with every bit.
// Latency  : combinational, in the execute cycle. The attributes are flops, and an attribute
//            write executes in an earlier cycle than any command behind it.
// Handshake: none (clock and reset are for the assertions only).
module arp_reg_access
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned                             NUM_PD  = 3,
    parameter int unsigned                             NUM_CLK = 8,
    parameter int unsigned                             NUM_RST = 4,
    parameter int unsigned                             NUM_PLL = 2,
    parameter logic        [MAX_CLK-1:0][PD_IDX_W-1:0] CLK_PD  = '0,  // power domain of a clock
    parameter logic        [MAX_RST-1:0][PD_IDX_W-1:0] RST_PD  = '0   // power domain of a reset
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
    output logic          [   DATA_W-1:0]             rmask_o      // read data bits returned
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_reg_access: NUM_PD out of range");
  end
  if (NUM_PLL < 1 || NUM_PLL > MAX_PLL) begin : g_chk_num_pll
    $error("arp_reg_access: NUM_PLL out of range");
  end
  if (NUM_CLK < 1 || NUM_CLK > MAX_CLK) begin : g_chk_num_clk
    $error("arp_reg_access: NUM_CLK out of range");
  end
  if (NUM_RST < 1 || NUM_RST > MAX_RST) begin : g_chk_num_rst
    $error("arp_reg_access: NUM_RST out of range");
  end

  // ----------------------------------------------------------------------------------------------
  // Attributes of clocks and reset domains: those of their power domains (topology tables)
  // ----------------------------------------------------------------------------------------------
  logic [MAX_CLK-1:0] clk_ns;
  logic [MAX_RST-1:0] rst_ns;

  always_comb begin : p_topo_attr
    clk_ns = '0;
    rst_ns = '0;
    for (int unsigned c = 0; c < NUM_CLK; c++) clk_ns[c] = attr_i.pd_ns[CLK_PD[c]];
    for (int unsigned r = 0; r < NUM_RST; r++) rst_ns[r] = attr_i.pd_ns[RST_PD[r]];
  end

  // Bits of the split registers that are fields of a resource (a bit per power domain, per reset
  // domain, per PLL in each byte of PLL_EVT); the other bits belong to no resource, so a one
  // written there is no violation
  localparam logic [MAX_PLL-1:0] PLL_FIELDS = MAX_PLL'((64'd1 << NUM_PLL) - 1);
  localparam logic [DATA_W-1:0] PD_FIELDS = DATA_W'((64'd1 << NUM_PD) - 1);
  localparam logic [DATA_W-1:0] RST_FIELDS = DATA_W'((64'd1 << NUM_RST) - 1);
  localparam logic [DATA_W-1:0] PLLEVT_FIELDS = DATA_W'({PLL_FIELDS, PLL_FIELDS, PLL_FIELDS});

  // ----------------------------------------------------------------------------------------------
  // Resource of the address, and the bits a non-secure access may see and change
  // ----------------------------------------------------------------------------------------------
  arp_res_t                res;
  logic                    whole;  // the register belongs to one resource (or is public)
  logic                    res_ns;  // that resource is non-secure, or the register is public
  logic                    sel_ok;  // a write that names a power domain names a non-secure one
  logic     [PD_IDX_W-1:0] sel_pd;
  logic     [  DATA_W-1:0] ns_bits;  // split or banked register: fields of non-secure resources
  logic     [  DATA_W-1:0] sec_bits;  // and the fields of secure ones (a one there: a violation)
  logic     [  DATA_W-1:0] wbits;  // bits the write sets to one, in its enabled byte lanes

  always_comb begin : p_resource
    res      = arp_reg_res(cmd_i.addr);
    whole    = 1'b1;
    res_ns   = 1'b0;
    ns_bits  = '0;
    sec_bits = '0;
    unique case (res.kind)
      RES_PUBLIC: res_ns = 1'b1;
      RES_PD:     res_ns = attr_i.pd_ns[res.idx[PD_IDX_W-1:0]];
      RES_DVFS:   res_ns = attr_i.dvfs_ns[res.idx[$clog2(MAX_DVFS)-1:0]];
      RES_PLL:    res_ns = attr_i.pll_ns[res.idx[PLL_IDX_W-1:0]];
      RES_CLK:    res_ns = clk_ns[res.idx[CLK_IDX_W-1:0]];
      RES_RST:    res_ns = rst_ns[res.idx[RST_IDX_W-1:0]];
      RES_INST:   res_ns = range_ns_i[res.rng][res.idx[INST_IDX_W-1:0]];
      RES_SPLIT_PD: begin
        whole    = 1'b0;
        ns_bits  = DATA_W'(attr_i.pd_ns);
        sec_bits = PD_FIELDS & ~ns_bits;
      end
      RES_SPLIT_RST: begin
        whole    = 1'b0;
        ns_bits  = DATA_W'(rst_ns);
        sec_bits = RST_FIELDS & ~ns_bits;
      end
      RES_SPLIT_PLL: begin
        whole    = 1'b0;
        ns_bits  = {8'h00, attr_i.pll_ns, attr_i.pll_ns, attr_i.pll_ns};
        sec_bits = PLLEVT_FIELDS & ~ns_bits;
      end
      RES_BANKED: begin
        whole    = 1'b0;
        ns_bits  = IRQ_NS_SOURCES;
        sec_bits = IRQ_SECURE_SOURCES;
      end
      default:    res_ns = 1'b0;  // RES_SECURE
    endcase
    // A register whose own field names its power domain: the domain a write names must be
    // non-secure too (a write whose byte lane leaves the field names no new domain)
    sel_pd = cmd_i.wdata[res.sel_lsb+:PD_IDX_W];
    sel_ok = !res.sel_pd || !cmd_i.write || !cmd_i.strb[res.sel_lsb[4:3]] || attr_i.pd_ns[sel_pd];
    wbits  = cmd_i.wdata & arp_strb_mask(cmd_i.strb);
  end

  // ----------------------------------------------------------------------------------------------
  // Decision (a secure access always passes with every bit)
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_decide
    null_o  = 1'b0;
    viol_o  = 1'b0;
    wmask_o = '1;
    rmask_o = '1;
    if (cmd_i.ns) begin
      if (whole) begin
        null_o = !(res_ns && sel_ok);
        viol_o = !(res_ns && sel_ok);
      end else begin
        // The non-secure bank of the interrupt registers holds only non-secure sources, so
        // its read needs no mask
        if (res.kind != RES_BANKED) rmask_o = ns_bits;
        wmask_o = ns_bits;
        // A one in a field of a secure resource (for the interrupt registers: in the bit of a
        // secure-only source) is a violation
        viol_o  = cmd_i.write && (cmd_i.rclass == RC_W1C) && ((wbits & sec_bits) != '0);
      end
    end
    err_o = null_o && err_en_i;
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

  // The epoch and need_rsp of the command are the dispatcher's
  logic unused_bits;
  assign unused_bits = ^{cmd_i.epoch, cmd_i.need_rsp};

endmodule
