// Scaled-weight update of the energy unit.
// Function : keeps the present weight of every power domain. A domain whose class, operating point,
//            weight registers or power factors changed (chg_i) becomes pending; one pending
//            domain per cycle is issued in round-robin order to the one shared 16 x 16 multiplier,
//            which scales the weight of the domain's registered class by the power factor of its
//            DVFS domain's registered point (ON classes of a domain in a DVFS domain; 1.0
//            otherwise); the product shifted right by the factor's fraction bits is written to
//            the domain's present-weight register.
// Latency  : issue in cycle i (at most NUM_PD cycles after the domain became pending), operands
//            registered, product registered in i + 1, present weight written at the end of
//            i + 2 and in use from i + 3. The previous present weight is added until then.
// Handshake: none (chg_i is a per-cycle level; issue, pipeline valid flags and write-back are
//            internal and carry assertions).
module arp_energy_wupd
  import arp_pkg::*;
#(
    parameter int unsigned                              NUM_PD   = 3,
    parameter int unsigned                              NUM_DVFS = 1,
    parameter int unsigned                              NUM_OPP  = 4,
    // DVFS domain of each power domain, or DVFS_NONE
    parameter logic        [MAX_PD-1:0][DVFS_IDX_W-1:0] PD_DVFS  = '1
) (
    // Always-on clock and reset
    input  logic                                                 aon_clk_i,
    input  logic                                                 aon_rst_ni,
    // Registered class of each domain and registered operating point of each DVFS domain
    input  arp_en_cls_e [  NUM_PD-1:0]                           cls_i,
    input  logic        [NUM_DVFS-1:0][  OPP_W-1:0]              opp_i,
    // A change that needs a recompute (level, per cycle)
    input  logic        [  NUM_PD-1:0]                           chg_i,
    // Weight and power-factor registers
    input  arp_en_w_t   [  NUM_PD-1:0]                           w_i,
    input  logic        [NUM_DVFS-1:0][NUM_OPP-1:0][EN_PF_W-1:0] pf_i,
    // Present weights and recompute-pending flags (pending, issued or in the pipeline)
    output logic        [  NUM_PD-1:0][EN_PW_W-1:0]              pw_o,
    output logic        [  NUM_PD-1:0]                           pend_o
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_energy_wupd: NUM_PD out of range");
  end
  if (NUM_DVFS < 1 || NUM_DVFS > MAX_DVFS) begin : g_chk_num_dvfs
    $error("arp_energy_wupd: NUM_DVFS out of range");
  end
  if (NUM_OPP < 2 || NUM_OPP > MAX_OPP) begin : g_chk_num_opp
    $error("arp_energy_wupd: NUM_OPP out of range");
  end
  for (genvar d = 0; d < NUM_PD; d++) begin : g_chk_pd_dvfs
    if (PD_DVFS[d] != DVFS_NONE && 32'(PD_DVFS[d]) >= NUM_DVFS) begin : g_err
      $error("arp_energy_wupd: PD_DVFS entry out of range");
    end
  end

  localparam int unsigned IDX_W = PD_IDX_W;
  localparam int unsigned PROD_W = EN_W_W + EN_PF_W;
  localparam logic [EN_PF_W-1:0] PF_ONE = EN_PF_W'(1) << EN_PF_FRAC;  // factor 1.0
  localparam logic [IDX_W-1:0] LAST_PD = IDX_W'(NUM_PD - 1);

  // ----------------------------------------------------------------------------------------------
  // Per-domain operands: the weight of the registered class and the factor that scales it
  // ----------------------------------------------------------------------------------------------
  logic [NUM_DVFS-1:0][EN_PF_W-1:0] pf_sel;  // factor of each DVFS domain's registered point
  logic [  NUM_PD-1:0][ EN_W_W-1:0] w_sel;
  logic [  NUM_PD-1:0][EN_PF_W-1:0] f_sel;

  always_comb begin : p_pf_sel
    for (int unsigned k = 0; k < NUM_DVFS; k++) begin
      pf_sel[k] = pf_i[k][0];
      for (int unsigned i = 1; i < NUM_OPP; i++) begin
        if (32'(opp_i[k]) == i) pf_sel[k] = pf_i[k][i];
      end
    end
  end

  for (genvar d = 0; d < NUM_PD; d++) begin : g_opnd
    logic is_on;

    assign is_on = (cls_i[d] == EN_CLS_ON_RUN) || (cls_i[d] == EN_CLS_ON_IDLE);

    always_comb begin : p_w_sel
      unique case (cls_i[d])
        EN_CLS_ON_RUN:   w_sel[d] = w_i[d].on_run;
        EN_CLS_ON_IDLE:  w_sel[d] = w_i[d].on_idle;
        EN_CLS_FULL_RET: w_sel[d] = w_i[d].full_ret;
        EN_CLS_MEM_RET:  w_sel[d] = w_i[d].mem_ret;
        default:         w_sel[d] = w_i[d].off;
      endcase
    end

    if (PD_DVFS[d] == DVFS_NONE) begin : g_unscaled
      assign f_sel[d] = PF_ONE;
      logic unused_on;
      assign unused_on = is_on;
    end else begin : g_scaled
      localparam int unsigned K = 32'(PD_DVFS[d]);
      assign f_sel[d] = is_on ? pf_sel[K] : PF_ONE;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Pending flags and round-robin issue
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0] pend_q;
  logic [NUM_PD-1:0] pend_d;
  logic [ IDX_W-1:0] ptr_q;  // first domain in the round-robin order
  logic [ IDX_W-1:0] ptr_d;
  logic [NUM_PD-1:0] at_ptr;  // domains at or after the pointer
  logic              iss_v;  // a domain is issued in this cycle
  logic [ IDX_W-1:0] iss_id;
  logic [NUM_PD-1:0] iss_oh;

  always_comb begin : p_at_ptr
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      at_ptr[d] = (IDX_W'(d) >= ptr_q);
    end
  end

  // First pending domain at or after the pointer; if there is none, the first pending domain.
  always_comb begin : p_issue
    logic [NUM_PD-1:0] hi_req;
    hi_req = pend_q & at_ptr;
    iss_v  = |pend_q;
    iss_id = '0;
    for (int d = NUM_PD - 1; d >= 0; d--) begin
      if (pend_q[d]) iss_id = IDX_W'(d);
    end
    for (int d = NUM_PD - 1; d >= 0; d--) begin
      if (hi_req[d]) iss_id = IDX_W'(d);
    end
    for (int unsigned d = 0; d < NUM_PD; d++) iss_oh[d] = iss_v && (iss_id == IDX_W'(d));
  end

  always_comb begin : p_pend_next
    pend_d = (pend_q & ~iss_oh) | chg_i;
    ptr_d  = ptr_q;
    if (iss_v) ptr_d = (iss_id == LAST_PD) ? '0 : iss_id + 1'b1;
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      pend_q <= '0;
      ptr_q  <= '0;
    end else begin
      pend_q <= pend_d;
      ptr_q  <= ptr_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Operand mux of the issued domain (AND-OR over the one-hot issue)
  // ----------------------------------------------------------------------------------------------
  logic [ EN_W_W-1:0] a_d;
  logic [EN_PF_W-1:0] b_d;

  always_comb begin : p_opnd_mux
    a_d = '0;
    b_d = '0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      a_d = a_d | (w_sel[d] & {EN_W_W{iss_oh[d]}});
      b_d = b_d | (f_sel[d] & {EN_PF_W{iss_oh[d]}});
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Shared multiplier: operand registers, product register, write-back
  // ----------------------------------------------------------------------------------------------
  logic               m1_v_q;  // operands of an issue held
  logic [  IDX_W-1:0] m1_id_q;
  logic [ EN_W_W-1:0] a_q;
  logic [EN_PF_W-1:0] b_q;
  logic               m2_v_q;  // product of an issue held
  logic [  IDX_W-1:0] m2_id_q;
  logic [ PROD_W-1:0] p_q;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      m1_v_q <= 1'b0;
      m2_v_q <= 1'b0;
    end else begin
      m1_v_q <= iss_v;
      m2_v_q <= m1_v_q;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      m1_id_q <= '0;
      a_q     <= '0;
      b_q     <= '0;
    end else if (iss_v) begin
      m1_id_q <= iss_id;
      a_q     <= a_d;
      b_q     <= b_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      m2_id_q <= '0;
      p_q     <= '0;
    end else if (m1_v_q) begin
      m2_id_q <= m1_id_q;
      p_q     <= PROD_W'(a_q) * PROD_W'(b_q);
    end
  end

  logic [NUM_PD-1:0][EN_PW_W-1:0] pw_q;
  logic [NUM_PD-1:0]              wb;  // write-back of the domain in this cycle

  for (genvar d = 0; d < NUM_PD; d++) begin : g_pw
    assign wb[d] = m2_v_q && (m2_id_q == IDX_W'(d));

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        pw_q[d] <= '0;
      end else if (wb[d]) begin
        pw_q[d] <= p_q[EN_PF_FRAC+:EN_PW_W];
      end
    end

    assign pend_o[d] = pend_q[d] || (m1_v_q && (m1_id_q == IDX_W'(d))) || wb[d];
  end

  assign pw_o = pw_q;

  // The product bits below the factor's fraction are dropped by definition; the factor of a DVFS
  // domain is unused when no power domain belongs to it.
  logic unused_bits;
  assign unused_bits = ^{p_q[EN_PF_FRAC-1:0], pf_sel};

  // ----------------------------------------------------------------------------------------------
  // Assertions and cover points
  // ----------------------------------------------------------------------------------------------
  // The issue is one-hot and only of a pending domain; the pipeline follows the issue in order.
  `ARP_ASSERT_EXPR(a_iss_onehot, `ARP_ONEHOT0(iss_oh) && (iss_v == (|iss_oh)), aon_clk_i,
                   aon_rst_ni)
  `ARP_ASSERT_EXPR(a_iss_pending, (iss_oh & ~pend_q) == '0, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_ptr_range, 32'(ptr_q) < NUM_PD, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_id_range, !m1_v_q || (32'(m1_id_q) < NUM_PD), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_pipe_m1, iss_v |=> (m1_v_q && (m1_id_q == $past(iss_id))), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_pipe_m2, m1_v_q |=> (m2_v_q && (m2_id_q == $past(m1_id_q))), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT(a_pipe_idle, !iss_v |=> !m1_v_q, aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_out, {pw_o, pend_o}, aon_clk_i, aon_rst_ni)

`ifdef ARP_CHECKERS
  // Wait of every pending domain: issued within NUM_PD cycles of becoming pending.
  logic [NUM_PD-1:0][IDX_W:0] wait_q;

  for (genvar d = 0; d < NUM_PD; d++) begin : g_chk_wait
    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        wait_q[d] <= '0;
      end else if (!pend_q[d] || iss_oh[d]) begin
        wait_q[d] <= '0;
      end else begin
        wait_q[d] <= wait_q[d] + 1'b1;
      end
    end

    `ARP_ASSERT_EXPR(a_wait_bound, 32'(wait_q[d]) < NUM_PD, aon_clk_i, aon_rst_ni)
    // A present weight changes only at a write-back of its domain.
    `ARP_ASSERT(a_pw_stable, !wb[d] |=> $stable(pw_q[d]), aon_clk_i, aon_rst_ni)
  end
`endif

`ifdef ARP_CHECKERS
  logic [NUM_PD-1:0] c_inflight;  // a change while the domain's issue is in the pipeline

  for (genvar d = 0; d < NUM_PD; d++) begin : g_cov
    assign c_inflight[d] = chg_i[d] &&
        ((m1_v_q && (m1_id_q == IDX_W'(d))) || (m2_v_q && (m2_id_q == IDX_W'(d))));
  end

  `ARP_COVER(c_all_pending, &pend_q, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_pend_inflight, |c_inflight, aon_clk_i, aon_rst_ni)
`endif

endmodule
