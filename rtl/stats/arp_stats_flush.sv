// Flush datapath and read value of the statistics unit (arp_stats).
// Function : flush (read-modify-write of one domain's RAM word): at the issue the domain's pending
//            counts and its clear request are taken; in ADD each counter's low 32 bits add its
//            pending count to the RAM word (to zero when the domain was cleared); in INC each
//            residency's high 16 bits add the carry and every counter saturates at its top with
//            its flag, into the write register that the RAM writes in WR. Read of ST_LO: in the
//            cycle after the read the selected counter's value is the RAM word read by it (or
//            zero after a clear), plus the pending count of the flush in flight of the domain
//            (issued before the read, not yet written), plus the domain's pending count now.
// Latency  : write register loaded at the end of INC; the read value is combinational in the
//            cycle after the read, from the RAM's output.
// Handshake: none (the schedule gives the stages).
module arp_stats_flush
  import arp_pkg::*;
  import arp_stats_pkg::*;
#(
    parameter int unsigned PEND_W = 5
) (
    // Always-on clock and reset
    input  logic                              aon_clk_i,
    input  logic                              aon_rst_ni,
    // Flush issue: the issued domain's pending counts and clear request; stages
    input  logic                              issue_i,
    input  logic [ST_NUM_RAM-1:0][PEND_W-1:0] ipend_i,
    input  logic                              iclr_i,
    input  logic                              st_add_i,
    input  logic                              st_inc_i,
    // RAM read data (the word of the last read) and write data
    input  logic [ ST_WORD_W-1:0]             ram_rdata_i,
    output logic [ ST_WORD_W-1:0]             wdata_o,
    // Read of ST_LO, in its data cycle: counter selected (0 to 12), the read's domain has the
    // flush in flight (in INC or WR), its clear request, its pending count of the counter now
    input  logic [  ST_IDX_W-1:0]             rd_sel_i,
    input  logic                              rd_fl_i,
    input  logic                              rd_clr_i,
    input  logic [    PEND_W-1:0]             rd_pend_i,
    // Read value: low word (saturated), snapshot parts (high bits, carry into them, flag)
    output logic [   ST_EV_W-1:0]             rd_lo_o,
    output logic [   ST_HI_W-1:0]             rd_hi_o,
    output logic                              rd_carry_o,
    output logic                              rd_sat_o
);

  `include "arp_assert.svh"

  if (PEND_W < 2 || PEND_W > 16) begin : g_chk_pend_w
    $error("arp_stats_flush: PEND_W must be 2 to 16");
  end

  // Counter i of a RAM word (a 32-bit counter with zero high bits), and its low 32 bits
  function automatic logic [ST_RES_W-1:0] f_field(logic [ST_WORD_W-1:0] w, int unsigned i);
    if (i < ST_NUM_CLS) return w[ST_RES_W*i+:ST_RES_W];
    return ST_RES_W'(w[ST_EV_LSB+ST_EV_W*(i-ST_NUM_CLS)+:ST_EV_W]);
  endfunction

  function automatic logic [ST_EV_W-1:0] f_low(logic [ST_WORD_W-1:0] w, int unsigned i);
    if (i < ST_NUM_CLS) return w[ST_RES_W*i+:ST_EV_W];
    return w[ST_EV_LSB+ST_EV_W*(i-ST_NUM_CLS)+:ST_EV_W];
  endfunction

  // ----------------------------------------------------------------------------------------------
  // ISSUE: pending counts and clear request of the issued domain
  // ----------------------------------------------------------------------------------------------
  logic [ST_NUM_RAM-1:0][PEND_W-1:0] fp_q;  // pending counts of the flush in flight
  logic                              fz_q;  // it adds to zero (the domain was cleared)

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      fp_q <= '0;
      fz_q <= 1'b0;
    end else if (issue_i) begin
      fp_q <= ipend_i;
      fz_q <= iclr_i;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // ADD: low 32 bits of every counter plus its pending count (one 32-bit add each)
  // ----------------------------------------------------------------------------------------------
  logic [ ST_WORD_W-1:0]              base;
  logic [ST_NUM_RAM-1:0][ST_EV_W-1:0] lo_d;
  logic [ST_NUM_RAM-1:0]              c_d;
  logic [ST_NUM_CLS-1:0][ST_HI_W-1:0] hi_d;
  logic [ST_NUM_RAM-1:0][ST_EV_W-1:0] lo_q;
  logic [ST_NUM_RAM-1:0]              c_q;
  logic [ST_NUM_CLS-1:0][ST_HI_W-1:0] hi_q;
  logic [ST_NUM_RAM-1:0]              flag_q;

  assign base = fz_q ? '0 : ram_rdata_i;

  always_comb begin : p_add
    for (int unsigned i = 0; i < ST_NUM_RAM; i++) begin
      {c_d[i], lo_d[i]} = {1'b0, f_low(base, i)} + (ST_EV_W + 1)'(fp_q[i]);
    end
    for (int unsigned c = 0; c < ST_NUM_CLS; c++) begin
      hi_d[c] = base[ST_RES_W*c+ST_EV_W+:ST_HI_W];
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      lo_q   <= '0;
      c_q    <= '0;
      hi_q   <= '0;
      flag_q <= '0;
    end else if (st_add_i) begin
      lo_q   <= lo_d;
      c_q    <= c_d;
      hi_q   <= hi_d;
      flag_q <= base[ST_FLAG_LSB+:ST_NUM_RAM];
    end
  end

  // ----------------------------------------------------------------------------------------------
  // INC: high bits plus carry, saturation at the top with the flag, into the write register
  // ----------------------------------------------------------------------------------------------
  logic [ ST_WORD_W-1:0] wdata_d;
  logic [ ST_WORD_W-1:0] wdata_q;
  logic [ST_NUM_RAM-1:0] ovf;  // the counter passes its top in this flush, or had passed it

  always_comb begin : p_inc
    wdata_d = '0;
    for (int unsigned c = 0; c < ST_NUM_CLS; c++) begin
      ovf[c]                        = flag_q[c] || (c_q[c] && (&hi_q[c]));
      wdata_d[ST_RES_W*c+:ST_RES_W] = ovf[c] ? '1 : {hi_q[c] + ST_HI_W'(c_q[c]), lo_q[c]};
      wdata_d[ST_FLAG_LSB+c]        = ovf[c];
    end
    for (int unsigned j = ST_NUM_CLS; j < ST_NUM_RAM; j++) begin
      ovf[j]                                             = flag_q[j] || c_q[j];
      wdata_d[ST_EV_LSB+ST_EV_W*(j-ST_NUM_CLS)+:ST_EV_W] = ovf[j] ? '1 : lo_q[j];
      wdata_d[ST_FLAG_LSB+j]                             = ovf[j];
    end
  end

  // Reset to zero: the clear walk writes this register before the first flush loads it
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      wdata_q <= '0;
    end else if (st_inc_i) begin
      wdata_q <= wdata_d;
    end
  end

  assign wdata_o = wdata_q;

  // ----------------------------------------------------------------------------------------------
  // Read value: base (RAM word, or zero after a clear), the in-flight flush's pending count of the
  // domain (its write comes after the read's RAM access), the domain's pending count
  // ----------------------------------------------------------------------------------------------
  logic                  rd_zero;
  logic [  ST_RES_W-1:0] rd_field;
  logic                  rd_flag;
  logic [      PEND_W:0] rd_corr;
  logic [   ST_EV_W-1:0] rd_base_lo;
  logic [     ST_EV_W:0] rd_sum;
  logic [   ST_HI_W-1:0] rd_hi;
  logic                  rd_is_res;
  logic [ST_NUM_RAM-1:0] rd_sel_oh;
  logic [    PEND_W-1:0] rd_fp;

  always_comb begin : p_rd_sel
    rd_field = '0;
    rd_flag  = 1'b0;
    rd_fp    = '0;
    for (int unsigned i = 0; i < ST_NUM_RAM; i++) begin
      rd_sel_oh[i] = (rd_sel_i == ST_IDX_W'(i));
      if (rd_sel_oh[i]) begin
        rd_field = f_field(ram_rdata_i, i);
        rd_flag  = ram_rdata_i[ST_FLAG_LSB+i];
        rd_fp    = fp_q[i];
      end
    end
    rd_is_res = (rd_sel_i < ST_IDX_W'(ST_NUM_CLS));
  end

  always_comb begin : p_rd_val
    // A clear request means the RAM word and the flush in flight are from before the clear; a
    // flush in flight that took the clear adds to zero
    rd_zero    = rd_clr_i || (rd_fl_i && fz_q);
    rd_corr    = (PEND_W + 1)'(rd_pend_i) + ((rd_fl_i && !rd_clr_i) ? (PEND_W + 1)'(rd_fp) : '0);
    rd_base_lo = rd_zero ? '0 : rd_field[ST_EV_W-1:0];
    rd_sum     = {1'b0, rd_base_lo} + (ST_EV_W + 1)'(rd_corr);
    rd_hi      = rd_zero ? '0 : rd_field[ST_RES_W-1:ST_EV_W];
    rd_sat_o   = (!rd_zero && rd_flag) || (rd_sum[ST_EV_W] && (!rd_is_res || (&rd_hi)));
    rd_lo_o    = rd_sat_o ? '1 : rd_sum[ST_EV_W-1:0];
    rd_hi_o    = rd_sat_o ? (rd_is_res ? '1 : '0) : rd_hi;
    rd_carry_o = !rd_sat_o && rd_is_res && rd_sum[ST_EV_W];
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  `ARP_ASSERT_EXPR(a_sel_onehot0, `ARP_ONEHOT0(rd_sel_oh), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_stage_excl, !(st_add_i && st_inc_i) && !(issue_i && (st_add_i || st_inc_i)),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_wdata, wdata_o, aon_clk_i, aon_rst_ni)

  // A residency saturates in a flush
  `ARP_COVER(c_res_sat, st_inc_i && (|(ovf[ST_NUM_CLS-1:0] & ~flag_q[ST_NUM_CLS-1:0])), aon_clk_i,
             aon_rst_ni)

endmodule
