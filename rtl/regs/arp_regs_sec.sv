// Security range register file of the register block (aon_clk).
// Function : SEC_CTRL (PSLVERR on violations), the write-once SEC_LOCK, the attribute registers
//            SEC_PD_NS, SEC_DVFS_NS, SEC_PLL_NS and SEC_WKUP_NS (bit set: the resource is
//            non-secure; frozen while the lock is set), and the violation record SEC_VIOL_INFO /
//            SEC_VIOL_COUNT with its clear command SEC_VIOL_CLR and its read and clear
//            SEC_VIOL_POP. Gives the read word of the range's address while it is read, for the
//            register block's read mux (which registers it like the block's other words).
// Latency  : a write loads its register at the end of the strobe cycle, so the attributes apply
//            to the next command; attr_next_o and wkup_ns_next_o are the values they take at the
//            end of this cycle.
//            A violation pulse updates the record at the end of its cycle and pulses
//            viol_evt_o (the SEC_VIOL interrupt source) in the next cycle. rd_word_o is
//            combinational in the rd cycle (zero otherwise), from the state before that cycle's
//            updates; a SEC_VIOL_POP read clears the record at the end of its rd cycle.
// Handshake: sub_req_i.wr, sub_req_i.rd and viol_i are one-cycle strobes; the access class was
//            checked in apb_clk and the world of the access in the execute stage, so only secure
//            writes of class RW or CMD arrive here.
module arp_regs_sec
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_PD       = 3,
    parameter int unsigned NUM_DVFS     = 1,
    parameter int unsigned NUM_PLL      = 2,
    parameter int unsigned NUM_WKUP_CMP = 2
) (
    // Always-on clock and reset (power-on)
    input  logic                             aon_clk_i,
    input  logic                             aon_rst_ni,
    // Register block: accesses of the security range, the read word and the violation event
    input  arp_sub_req_t                     sub_req_i,
    output logic          [      DATA_W-1:0] rd_word_o,
    output logic                             viol_evt_o,
    // Violation of the command in the execute stage: its word address and direction
    input  logic                             viol_i,
    input  logic          [  APB_ADDR_W-1:0] viol_addr_i,
    input  logic                             viol_write_i,
    // Attributes in effect and at the end of this cycle, and the error control
    output arp_sec_attr_t                    attr_o,
    output arp_sec_attr_t                    attr_next_o,
    output logic                             err_en_o,
    // Attribute of each wake-up timer comparator (bit set: non-secure), for its register file,
    // and its value at the end of this cycle (the WKUP interrupt's banks)
    output logic          [NUM_WKUP_CMP-1:0] wkup_ns_o,
    output logic          [NUM_WKUP_CMP-1:0] wkup_ns_next_o
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_regs_sec: NUM_PD out of range");
  end
  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_num_dvfs
    $error("arp_regs_sec: NUM_DVFS out of range");
  end
  if (NUM_PLL < 1 || NUM_PLL > MAX_PLL) begin : g_chk_num_pll
    $error("arp_regs_sec: NUM_PLL out of range");
  end
  if (NUM_WKUP_CMP < 1 || NUM_WKUP_CMP > MAX_WKUP_CMP) begin : g_chk_num_wkup_cmp
    $error("arp_regs_sec: NUM_WKUP_CMP out of range");
  end

  localparam int unsigned VIOL_CNT_MAX = (1 << SEC_VIOL_CNT_W) - 1;

  // ----------------------------------------------------------------------------------------------
  // Address decode and write data
  // ----------------------------------------------------------------------------------------------
  logic [SUB_ADDR_W-1:0] addr;
  logic                  wr_ctrl;
  logic                  wr_lock;
  logic                  wr_pd;
  logic                  wr_dvfs;
  logic                  wr_pll;
  logic                  wr_wkup;
  logic                  wr_clr;
  logic                  rd_pop;  // SEC_VIOL_POP read: returns the record and clears it

  assign addr    = {sub_req_i.addr[SUB_ADDR_W-1:2], 2'b00};
  assign wr_ctrl = sub_req_i.wr && (addr == SEC_CTRL);
  assign wr_lock = sub_req_i.wr && (addr == SEC_LOCK);
  assign wr_pd   = sub_req_i.wr && (addr == SEC_PD_NS);
  assign wr_dvfs = sub_req_i.wr && (addr == SEC_DVFS_NS);
  assign wr_pll  = sub_req_i.wr && (addr == SEC_PLL_NS);
  assign wr_wkup = sub_req_i.wr && (addr == SEC_WKUP_NS);
  assign wr_clr  = sub_req_i.wr && (addr == SEC_VIOL_CLR) && sub_req_i.wdata[0];
  assign rd_pop  = sub_req_i.rd && (addr == SEC_VIOL_POP);

  // ----------------------------------------------------------------------------------------------
  // Control, lock and attributes
  // ----------------------------------------------------------------------------------------------
  logic                    err_en_q;
  logic                    err_en_d;
  logic                    lock_q;
  logic                    lock_d;
  logic [      NUM_PD-1:0] pd_ns_q;
  logic [      NUM_PD-1:0] pd_ns_d;
  logic [    NUM_DVFS-1:0] dvfs_ns_q;
  logic [    NUM_DVFS-1:0] dvfs_ns_d;
  logic [     NUM_PLL-1:0] pll_ns_q;
  logic [     NUM_PLL-1:0] pll_ns_d;
  logic [NUM_WKUP_CMP-1:0] wkup_ns_q;
  logic [NUM_WKUP_CMP-1:0] wkup_ns_d;

  always_comb begin : p_ctrl_next
    err_en_d = err_en_q;
    if (wr_ctrl && sub_req_i.strb[0]) err_en_d = sub_req_i.wdata[SEC_CTRL_ERR_EN];
    // Write once: a one sets the lock, nothing but the power-on reset clears it
    lock_d = lock_q || (wr_lock && sub_req_i.strb[0] && sub_req_i.wdata[SEC_LOCK_BIT]);
  end

  // The lock of the register flop in effect freezes the attributes: a write in the cycle the
  // lock is set is the lock write itself, so no attribute write can share its cycle
  always_comb begin : p_attr_next
    pd_ns_d   = pd_ns_q;
    dvfs_ns_d = dvfs_ns_q;
    pll_ns_d  = pll_ns_q;
    wkup_ns_d = wkup_ns_q;
    if (!lock_q) begin
      if (wr_pd) pd_ns_d = NUM_PD'(arp_wmerge(DATA_W'(pd_ns_q), sub_req_i.wdata, sub_req_i.strb));
      if (wr_dvfs) begin
        dvfs_ns_d = NUM_DVFS'(arp_wmerge(DATA_W'(dvfs_ns_q), sub_req_i.wdata, sub_req_i.strb));
      end
      if (wr_pll) begin
        pll_ns_d = NUM_PLL'(arp_wmerge(DATA_W'(pll_ns_q), sub_req_i.wdata, sub_req_i.strb));
      end
      if (wr_wkup) begin
        wkup_ns_d = NUM_WKUP_CMP'(arp_wmerge(DATA_W'(wkup_ns_q), sub_req_i.wdata, sub_req_i.strb));
      end
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      err_en_q  <= 1'b0;
      lock_q    <= 1'b0;
      pd_ns_q   <= '0;
      dvfs_ns_q <= '0;
      pll_ns_q  <= '0;
      wkup_ns_q <= '0;
    end else begin
      err_en_q  <= err_en_d;
      lock_q    <= lock_d;
      pd_ns_q   <= pd_ns_d;
      dvfs_ns_q <= dvfs_ns_d;
      pll_ns_q  <= pll_ns_d;
      wkup_ns_q <= wkup_ns_d;
    end
  end

  always_comb begin : p_attr_out
    attr_o              = '0;
    attr_o.pd_ns        = MAX_PD'(pd_ns_q);
    attr_o.dvfs_ns      = MAX_DVFS'(dvfs_ns_q);
    attr_o.pll_ns       = MAX_PLL'(pll_ns_q);
    attr_next_o         = '0;
    attr_next_o.pd_ns   = MAX_PD'(pd_ns_d);
    attr_next_o.dvfs_ns = MAX_DVFS'(dvfs_ns_d);
    attr_next_o.pll_ns  = MAX_PLL'(pll_ns_d);
  end

  assign err_en_o       = err_en_q;
  assign wkup_ns_o      = wkup_ns_q;
  assign wkup_ns_next_o = wkup_ns_d;

  // ----------------------------------------------------------------------------------------------
  // Violation record: first address and direction, saturating count, interrupt event. A clear
  // (SEC_VIOL_CLR or a SEC_VIOL_POP read) and a violation in the same cycle: the clear takes the
  // old record and the violation starts the new one (count 1, its address). The two never share
  // a cycle today (one command executes per cycle), but the record does not depend on that.
  // ----------------------------------------------------------------------------------------------
  logic                      viol_valid_q;
  logic                      viol_valid_d;
  logic                      viol_info_en;  // the first violation after a clear
  logic [    APB_ADDR_W-1:0] viol_addr_q;
  logic                      viol_write_q;
  logic [SEC_VIOL_CNT_W-1:0] viol_cnt_q;
  logic [SEC_VIOL_CNT_W-1:0] viol_cnt_d;
  logic                      viol_evt_q;

  logic                      viol_clr;  // the record is cleared at the end of this cycle

  assign viol_clr = wr_clr || rd_pop;

  always_comb begin : p_viol_next
    viol_info_en = viol_i && (!viol_valid_q || viol_clr);
    viol_valid_d = viol_valid_q;
    viol_cnt_d   = viol_cnt_q;
    if (viol_clr) begin
      viol_valid_d = viol_i;
      viol_cnt_d   = SEC_VIOL_CNT_W'(viol_i);
    end else if (viol_i) begin
      viol_valid_d = 1'b1;
      if (32'(viol_cnt_q) != VIOL_CNT_MAX) viol_cnt_d = viol_cnt_q + SEC_VIOL_CNT_W'(1);
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      viol_valid_q <= 1'b0;
      viol_cnt_q   <= '0;
      viol_evt_q   <= 1'b0;
    end else begin
      viol_valid_q <= viol_valid_d;
      viol_cnt_q   <= viol_cnt_d;
      viol_evt_q   <= viol_i;
    end
  end

  // Address and direction of the first violation (datapath): loaded by it, held until the
  // next first violation after a clear; read as zero while not valid
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      viol_addr_q  <= '0;
      viol_write_q <= 1'b0;
    end else if (viol_info_en) begin
      viol_addr_q  <= viol_addr_i;
      viol_write_q <= viol_write_i;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Read word (the read mux's stage-1 register takes it)
  // ----------------------------------------------------------------------------------------------
  logic [DATA_W-1:0] rdata_d;

  always_comb begin : p_rdata
    rdata_d = '0;
    unique case (addr)
      SEC_CTRL:       rdata_d[SEC_CTRL_ERR_EN] = err_en_q;
      SEC_LOCK:       rdata_d[SEC_LOCK_BIT] = lock_q;
      SEC_PD_NS:      rdata_d = DATA_W'(pd_ns_q);
      SEC_DVFS_NS:    rdata_d = DATA_W'(dvfs_ns_q);
      SEC_PLL_NS:     rdata_d = DATA_W'(pll_ns_q);
      SEC_WKUP_NS:    rdata_d = DATA_W'(wkup_ns_q);
      SEC_VIOL_INFO: begin
        if (viol_valid_q) begin
          rdata_d[APB_ADDR_W-1:0]      = viol_addr_q;
          rdata_d[SEC_VIOL_INFO_WRITE] = viol_write_q;
          rdata_d[SEC_VIOL_INFO_VALID] = 1'b1;
        end
      end
      SEC_VIOL_COUNT: rdata_d = DATA_W'(viol_cnt_q);
      // The record as it stands before this cycle's clear, in one word
      SEC_VIOL_POP: begin
        if (viol_valid_q) begin
          rdata_d[APB_ADDR_W-1:0]                       = viol_addr_q;
          rdata_d[SEC_VIOL_INFO_WRITE]                  = viol_write_q;
          rdata_d[SEC_VIOL_POP_CNT_LSB+:SEC_VIOL_CNT_W] = viol_cnt_q;
          rdata_d[SEC_VIOL_INFO_VALID]                  = 1'b1;
        end
      end
      default:        rdata_d = '0;
    endcase
  end

  assign rd_word_o  = sub_req_i.rd ? rdata_d : '0;
  assign viol_evt_o = viol_evt_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // A violation is an access refused in the execute stage: it never reaches this file
  `ARP_ASSERT_EXPR(a_viol_no_access, !(viol_i && (sub_req_i.wr || sub_req_i.rd)), aon_clk_i,
                   aon_rst_ni)
  // The lock never falls, and the attributes hold while it is set
  `ARP_ASSERT(a_lock_sticky, lock_q |=> lock_q, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_attr_frozen, lock_q |=> ($stable(pd_ns_q) && $stable(dvfs_ns_q) && $stable
                             (pll_ns_q) && $stable(wkup_ns_q)), aon_clk_i, aon_rst_ni)
  // A read and clear leaves the record empty, or holding only a violation of its own cycle
  `ARP_ASSERT(a_pop_clears, rd_pop |=> (viol_cnt_q == SEC_VIOL_CNT_W'($past(viol_i))), aon_clk_i,
              aon_rst_ni)
  `ARP_ASSERT_EXPR(a_viol_cnt_valid, (viol_cnt_q == '0) || viol_valid_q, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_attr_known, attr_o, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_evt_known, viol_evt_o, aon_clk_i, aon_rst_ni)

  // Address bits [1:0] are always zero
  logic unused_bits;
  assign unused_bits = ^{sub_req_i.addr[1:0]};

endmodule
