// Formal wrapper of the security range's register file (arp_regs_sec), also run in simulation.
// Function : properties of the violation record of the specification's register section
//            ("Security split": the violation record, and the security range's SEC_VIOL_INFO,
//            SEC_VIOL_COUNT, SEC_VIOL_CLR and SEC_VIOL_POP) against a model of the ports: the
//            record (valid, first word address and direction, count saturating at 255) kept per
//            the specification, and a lossless-read account (violations since the last
//            SEC_VIOL_CLR against the counts the SEC_VIOL_POP reads returned and the record
//            holds). Environment: the register block's rules at the range port (one access per
//            cycle, writes only to RW and CMD registers with a CMD write's strobes all set, reads
//            only of mapped registers, a word address with each violation) and, unless
//            FV_SAME, the specification's one command per cycle: no violation in the
//            cycle of an access of the range.
// Latency  : rd_word_o is checked in the read's cycle against the record before that cycle's
//            clear; the record after a clear or a violation in the next cycle; the SEC_VIOL event
//            in the cycle after its violation.
// Handshake: sub_req_i.wr, sub_req_i.rd and viol_i are one-cycle strobes.
// FV_SAME (prove_same task): a violation may share its cycle with a read or a clear (the
//            specification's rule for that case: the clear takes the old record, the violation
//            starts the new one); the unit's own assertion that the two never meet is removed
//            from that task's model.
module fv_regs_sec
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_PD       = 3,
    parameter int unsigned NUM_DVFS     = 1,
    parameter int unsigned NUM_PLL      = 2,
    parameter int unsigned NUM_WKUP_CMP = 2
) (
    // Clock and reset
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Range port, read word and violation event
    input  arp_sub_req_t                     sub_req_i,
    output logic          [      DATA_W-1:0] rd_word_o,
    output logic                             viol_evt_o,
    // Violation of the command in the execute stage
    input  logic                             viol_i,
    input  logic          [  APB_ADDR_W-1:0] viol_addr_i,
    input  logic                             viol_write_i,
    // Attributes and controls (not checked here)
    output arp_sec_attr_t                    attr_o,
    output arp_sec_attr_t                    attr_next_o,
    output logic                             err_en_o,
    output logic          [NUM_WKUP_CMP-1:0] wkup_ns_o,
    output logic          [NUM_WKUP_CMP-1:0] wkup_ns_next_o
);

  `include "fv_prop.svh"

  localparam int unsigned CW = SEC_VIOL_CNT_W;
  localparam logic [CW-1:0] CNT_MAX = '1;
  localparam int unsigned AW = 10;  // width of the account (modulo 2^AW)

  arp_regs_sec #(
      .NUM_PD      (NUM_PD),
      .NUM_DVFS    (NUM_DVFS),
      .NUM_PLL     (NUM_PLL),
      .NUM_WKUP_CMP(NUM_WKUP_CMP)
  ) u_dut (
      .aon_clk_i     (clk_i),
      .aon_rst_ni    (rst_ni),
      .sub_req_i     (sub_req_i),
      .rd_word_o     (rd_word_o),
      .viol_evt_o    (viol_evt_o),
      .viol_i        (viol_i),
      .viol_addr_i   (viol_addr_i),
      .viol_write_i  (viol_write_i),
      .attr_o        (attr_o),
      .attr_next_o   (attr_next_o),
      .err_en_o      (err_en_o),
      .wkup_ns_o     (wkup_ns_o),
      .wkup_ns_next_o(wkup_ns_next_o)
  );

  // ----------------------------------------------------------------------------------------------
  // Environment: the register block's rules at the range port
  // ----------------------------------------------------------------------------------------------
  logic [SUB_ADDR_W-1:0] addr;
  logic                  rd_mapped;
  logic                  wr_ok;

  assign addr = sub_req_i.addr;
  assign rd_mapped = (addr == SEC_CTRL) || (addr == SEC_LOCK) || (addr == SEC_PD_NS) ||
      (addr == SEC_DVFS_NS) || (addr == SEC_PLL_NS) || (addr == SEC_WKUP_NS) ||
      (addr == SEC_VIOL_INFO) || (addr == SEC_VIOL_COUNT) || (addr == SEC_VIOL_POP);
  assign wr_ok = (addr == SEC_CTRL) || (addr == SEC_LOCK) || (addr == SEC_PD_NS) ||
      (addr == SEC_DVFS_NS) || (addr == SEC_PLL_NS) || (addr == SEC_WKUP_NS) ||
      ((addr == SEC_VIOL_CLR) && (sub_req_i.strb == 4'hF));

  `FV_ASSUME(m_one_access, !(sub_req_i.wr && sub_req_i.rd), clk_i, rst_ni)
  `FV_ASSUME(m_rd_mapped, !sub_req_i.rd || rd_mapped, clk_i, rst_ni)
  `FV_ASSUME(m_wr_class, !sub_req_i.wr || wr_ok, clk_i, rst_ni)
  `FV_ASSUME(m_viol_word, !viol_i || (viol_addr_i[1:0] == 2'b00), clk_i, rst_ni)
`ifndef FV_SAME
  `FV_ASSUME(m_one_cmd, !(viol_i && (sub_req_i.wr || sub_req_i.rd)), clk_i, rst_ni)
`endif

  // ----------------------------------------------------------------------------------------------
  // Model: the record, cleared by SEC_VIOL_CLR (bit 0 one) or a SEC_VIOL_POP read; a violation
  // of the clear's cycle starts the new record
  // ----------------------------------------------------------------------------------------------
  logic                  pop;
  logic                  clr_cmd;
  logic                  clear;
  logic                  m_valid_q;
  logic [        CW-1:0] m_cnt_q;
  logic [APB_ADDR_W-1:0] m_addr_q;
  logic                  m_write_q;
  logic                  m_evt_q;

  assign pop     = sub_req_i.rd && (addr == SEC_VIOL_POP);
  assign clr_cmd = sub_req_i.wr && (addr == SEC_VIOL_CLR) && sub_req_i.wdata[0];
  assign clear   = pop || clr_cmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
      m_cnt_q   <= '0;
      m_addr_q  <= '0;
      m_write_q <= 1'b0;
      m_evt_q   <= 1'b0;
    end else begin
      m_evt_q <= viol_i;
      if (clear) begin
        m_valid_q <= viol_i;
        m_cnt_q   <= CW'(viol_i);
        if (viol_i) begin
          m_addr_q  <= viol_addr_i;
          m_write_q <= viol_write_i;
        end
      end else if (viol_i) begin
        m_valid_q <= 1'b1;
        if (m_cnt_q != CNT_MAX) m_cnt_q <= m_cnt_q + 1'b1;
        if (!m_valid_q) begin
          m_addr_q  <= viol_addr_i;
          m_write_q <= viol_write_i;
        end
      end
    end
  end

  // Read words of the record
  logic [DATA_W-1:0] w_info;
  logic [DATA_W-1:0] w_count;
  logic [DATA_W-1:0] w_pop;

  always_comb begin : p_words
    w_info  = '0;
    w_pop   = '0;
    w_count = DATA_W'(m_cnt_q);
    if (m_valid_q) begin
      w_info[APB_ADDR_W-1:0]          = m_addr_q;
      w_info[SEC_VIOL_INFO_WRITE]     = m_write_q;
      w_info[SEC_VIOL_INFO_VALID]     = 1'b1;
      w_pop                           = w_info;
      w_pop[SEC_VIOL_POP_CNT_LSB+:CW] = m_cnt_q;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Account of the lossless read since the last SEC_VIOL_CLR: violations seen, the counts the
  // SEC_VIOL_POP reads returned (taken from the read word), and whether a record saturated
  // ----------------------------------------------------------------------------------------------
  logic [AW-1:0] a_viol_q;  // violations since the last SEC_VIOL_CLR (modulo 2^AW)
  logic [AW-1:0] a_popped_q;  // counts returned by SEC_VIOL_POP since then (modulo 2^AW)
  logic          a_sat_q;  // a record reached 255 since then (its later violations uncounted)
  logic [CW-1:0] pop_cnt;  // the count field of this cycle's read word

  assign pop_cnt = rd_word_o[SEC_VIOL_POP_CNT_LSB+:CW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_viol_q   <= '0;
      a_popped_q <= '0;
      a_sat_q    <= 1'b0;
    end else if (clr_cmd) begin
      a_viol_q   <= AW'(viol_i);
      a_popped_q <= '0;
      a_sat_q    <= 1'b0;
    end else begin
      a_viol_q   <= a_viol_q + AW'(viol_i);
      a_popped_q <= a_popped_q + (pop ? AW'(pop_cnt) : '0);
      a_sat_q    <= a_sat_q || (m_cnt_q == CNT_MAX);
    end
  end

  `FV_RESET_FIRST(clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------------------------
  // A SEC_VIOL_POP read returns the record as it stood before the read's cycle (valid, first
  // address and direction, count); SEC_VIOL_INFO and SEC_VIOL_COUNT show the record
  `FV_ASSERT(p_pop_word, !pop || (rd_word_o == w_pop), clk_i, rst_ni)
  `FV_ASSERT(p_info_word, !(sub_req_i.rd && addr == SEC_VIOL_INFO) || (rd_word_o == w_info), clk_i,
             rst_ni)
  `FV_ASSERT(p_count_word, !(sub_req_i.rd && addr == SEC_VIOL_COUNT) || (rd_word_o == w_count),
             clk_i, rst_ni)
  // Lossless: with no record saturated since the last SEC_VIOL_CLR, every violation since then is
  // in exactly one place, a count a SEC_VIOL_POP read returned or the record now (a violation
  // of a read's cycle in the record after it, not in the word returned)
  `FV_ASSERT(p_lossless, a_sat_q || (a_viol_q == a_popped_q + AW'(m_cnt_q)), clk_i, rst_ni)
  // The SEC_VIOL interrupt event pulses in the cycle after each violation, and only then
  `FV_ASSERT(p_evt, viol_evt_o == m_evt_q, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Proof lemma: the model's record is the unit's (names the unit's registers)
  // ----------------------------------------------------------------------------------------------
  logic rec_ok;

  assign rec_ok = (u_dut.viol_valid_q == m_valid_q) && (u_dut.viol_cnt_q == m_cnt_q) &&
      (!m_valid_q || ((u_dut.viol_addr_q == m_addr_q) && (u_dut.viol_write_q == m_write_q)));

  `FV_ASSERT(l_rec, rec_ok, clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Covers
  // ----------------------------------------------------------------------------------------------
  logic viol_q;  // a violation in the previous cycle
  logic pop_q;  // a SEC_VIOL_POP read in the previous cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      viol_q <= 1'b0;
      pop_q  <= 1'b0;
    end else begin
      viol_q <= viol_i;
      pop_q  <= pop;
    end
  end

  // A read returning three violations; violations right before and right after a read and
  // clear; a read of an empty record; two reads in a row each returning violations
  `FV_COVER(c_pop_three, pop && (pop_cnt == CW'(3)) && (m_addr_q != '0), clk_i, rst_ni)
  `FV_COVER(c_pop_between, pop && viol_q && (pop_cnt >= CW'(2)) && (m_cnt_q != '0), clk_i, rst_ni)
  `FV_COVER(c_viol_after_pop, viol_i && pop_q && (a_popped_q >= AW'(2)), clk_i, rst_ni)
  `FV_COVER(c_pop_empty, pop && !rd_word_o[SEC_VIOL_INFO_VALID] && (a_viol_q != '0), clk_i, rst_ni)
  `FV_COVER(c_info_then_clr, clr_cmd && (a_viol_q >= AW'(2)) && (a_popped_q != '0), clk_i, rst_ni)
`ifndef FORMAL
  // Simulation only (255 violations are beyond the cover depth): a read of a saturated count
  `FV_COVER(c_pop_sat, pop && (pop_cnt == CNT_MAX) && viol_q, clk_i, rst_ni)
`endif
`ifdef FV_SAME
  `FV_COVER(c_viol_at_pop, pop && viol_i && rd_word_o[SEC_VIOL_INFO_VALID], clk_i, rst_ni)
  `FV_COVER(c_viol_at_clr, clr_cmd && viol_i, clk_i, rst_ni)
`endif

endmodule
