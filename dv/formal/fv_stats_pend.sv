// Formal wrapper of the statistics unit's pending counters and flush schedule, also run in
// simulation.
// Function : the unit's schedule (arp_stats_sched) and every domain's pending counters
//            (arp_stats_pend), with every input free: status and result pulses of each domain,
//            counted cycle, clears, and reads of ST_LO of any domain in any cycle under the
//            register block's spacing rule (no two reads in consecutive cycles). Property: no
//            pending counter ever increments at its maximum (the local counter cannot overflow
//            between two flushes of its domain), and none exceeds the bound 6 NUM_PD of the
//            unit's microarchitecture. The proof lemmas bound the cycles since each domain's last
//            step of the round robin by the domain's place in the order.
// Latency  : none (the properties are checked in every cycle).
// Handshake: none.
module fv_stats_pend
  import arp_pkg::*;
  import arp_stats_pkg::*;
#(
    parameter int unsigned NUM_PD = 3
) (
    // Clock and reset
    input logic                      clk_i,
    input logic                      rst_ni,
    // Registered inputs of each domain, counted cycle (before the walk's gate), clears
    input arp_st_in_t [  NUM_PD-1:0] in_i,
    input logic                      cnt_i,
    input logic       [  NUM_PD-1:0] clr_i,
    // Read of ST_LO and its domain
    input logic                      rd_lo_i,
    input logic       [PD_IDX_W-1:0] rd_dom_i
);

  `include "fv_prop.svh"

  localparam int unsigned PEND_W = st_pend_w(NUM_PD);
  localparam int unsigned ADDR_W = (NUM_PD < 2) ? 1 : $clog2(NUM_PD);
  localparam int unsigned BOUND = 6 * NUM_PD;  // the microarchitecture's bound
  localparam int unsigned AGE_W = $clog2(BOUND + 8) + 1;  // room past the bound

  logic                                            init;
  logic                                            issue;
  logic                                            step;
  logic [PD_IDX_W-1:0]                             q;  // round-robin domain
  logic                                            st_add;
  logic                                            st_inc;
  logic                                            st_wr;
  logic [PD_IDX_W-1:0]                             fl_dom;
  logic                                            ram_req;
  logic                                            ram_we;
  logic [  ADDR_W-1:0]                             ram_addr;
  logic [  NUM_PD-1:0]                             pend_nz;
  logic [  NUM_PD-1:0]                             take;
  logic [  NUM_PD-1:0]                             ovf;
  logic [  NUM_PD-1:0][ST_NUM_RAM-1:0][PEND_W-1:0] pend;
  logic                                            cnt;

  // The unit counts only after its walk
  assign cnt = cnt_i && init;

  arp_stats_sched #(
      .NUM_PD(NUM_PD),
      .ADDR_W(ADDR_W)
  ) u_sched (
      .aon_clk_i  (clk_i),
      .aon_rst_ni (rst_ni),
      .pend_nz_i  (pend_nz),
      .rd_lo_i    (rd_lo_i),
      .rd_dom_i   (rd_dom_i),
      .init_o     (init),
      .issue_o    (issue),
      .step_o     (step),
      .issue_dom_o(q),
      .st_add_o   (st_add),
      .st_inc_o   (st_inc),
      .st_wr_o    (st_wr),
      .fl_dom_o   (fl_dom),
      .ram_req_o  (ram_req),
      .ram_we_o   (ram_we),
      .ram_addr_o (ram_addr)
  );

  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd
    logic [ST_LONG_W-1:0] long_up;
    logic [ST_LONG_W-1:0] long_dn;

    assign take[d]    = issue && (32'(q) == d);
    assign pend_nz[d] = (pend[d] != '0);

    arp_stats_pend #(
        .PEND_W(PEND_W)
    ) u_pend (
        .aon_clk_i (clk_i),
        .aon_rst_ni(rst_ni),
        .in_i      (in_i[d]),
        .cnt_i     (cnt),
        .clr_i     (clr_i[d]),
        .take_i    (take[d]),
        .pend_o    (pend[d]),
        .long_up_o (long_up),
        .long_dn_o (long_dn),
        .ovf_o     (ovf[d])
    );
  end

  // ----------------------------------------------------------------------------------------------
  // Environment: the register block executes no two reads in consecutive cycles (it issues one
  // every four cycles at most), and reads only mapped domains
  // ----------------------------------------------------------------------------------------------
  logic rd_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rd_prev_q <= 1'b0;
    else rd_prev_q <= rd_lo_i;
  end

  `FV_RESET_FIRST(clk_i, rst_ni)
  `FV_ASSUME(m_rd_gap, !(rd_lo_i && rd_prev_q), clk_i, rst_ni)
  `FV_ASSUME(m_rd_dom, !rd_lo_i || (32'(rd_dom_i) < NUM_PD), clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Model: cycles since each domain's last step of the round robin (its issue, or passed over
  // with nothing pending), and since the last step of any domain (saturating)
  // ----------------------------------------------------------------------------------------------
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  logic [NUM_PD-1:0][AGE_W-1:0] age_q;
  logic [ AGE_W-1:0]            e_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
      e_q   <= '0;
    end else if (init) begin
      for (int unsigned d = 0; d < NUM_PD; d++) begin
        if (step && (32'(q) == d)) age_q[d] <= AGE_W'(1);
        else if (age_q[d] != AGE_MAX) age_q[d] <= age_q[d] + 1'b1;
      end
      if (step) e_q <= AGE_W'(1);
      else if (e_q != AGE_MAX) e_q <= e_q + 1'b1;
    end
  end

  // Place of domain d in the round robin: the steps before its own
  function automatic int unsigned f_place(int unsigned d, logic [PD_IDX_W-1:0] qv);
    return (d >= 32'(qv)) ? (d - 32'(qv)) : (d + NUM_PD - 32'(qv));
  endfunction

  // ----------------------------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------------------------
  for (genvar d = 0; d < NUM_PD; d++) begin : g_prop
    logic bound_ok;  // every pending counter of d within the bound
    logic age_ok;  // the counters within the cycles since d's last step

    always_comb begin
      bound_ok = 1'b1;
      age_ok   = 1'b1;
      for (int unsigned i = 0; i < ST_NUM_RAM; i++) begin
        bound_ok = bound_ok && (32'(pend[d][i]) <= BOUND);
        age_ok   = age_ok && (32'(pend[d][i]) <= 32'(age_q[d]));
      end
    end

    // The local counter never passes its maximum, and stays within the bound
    `FV_ASSERT(p_no_ovf, !ovf[d], clk_i, rst_ni)
    `FV_ASSERT(p_bound, bound_ok, clk_i, rst_ni)
    // Lemmas: the pending counts within the cycles since the domain's last step, and those
    // within six cycles per step before its next one
    `FV_ASSERT(l_age, age_ok, clk_i, rst_ni)
    `FV_ASSERT(l_place, 32'(age_q[d]) <= 6 * (NUM_PD - 1 - f_place(d, q)) + 32'(e_q), clk_i, rst_ni)
    `FV_ASSERT(l_walk, init || ((age_q[d] == '0) && (pend[d] == '0)), clk_i, rst_ni)
  end

  // Lemmas of the step spacing: cycles since the last step by the flush's stage
  `FV_ASSERT(l_e_add, !st_add || (e_q == AGE_W'(1)), clk_i, rst_ni)
  `FV_ASSERT(l_e_inc, !st_inc || (e_q == AGE_W'(2)), clk_i, rst_ni)
  `FV_ASSERT(l_e_wr, !st_wr || (e_q == AGE_W'(3)) || ((e_q == AGE_W'(4)) && rd_prev_q), clk_i,
             rst_ni)
  logic idle;  // the walk is done and no flush is in flight

  assign idle = init && !st_add && !st_inc && !st_wr;

  `FV_ASSERT(l_e_idle, !idle || (e_q <= AGE_W'(5)) || ((e_q == AGE_W'(6)) && rd_prev_q), clk_i,
             rst_ni)
  `FV_ASSERT(l_q_range, 32'(q) < NUM_PD, clk_i, rst_ni)
  `FV_ASSERT(l_e_walk, init || (e_q == '0), clk_i, rst_ni)

  // ----------------------------------------------------------------------------------------------
  // Covers
  // ----------------------------------------------------------------------------------------------
  logic pend_max;  // a pending counter of domain 0 at the bound (so the bound is exact)

  always_comb begin
    pend_max = 1'b0;
    for (int unsigned i = 0; i < ST_NUM_RAM; i++) begin
      pend_max = pend_max || (32'(pend[0][i]) == BOUND);
    end
  end

  `FV_COVER(c_wr_held, st_wr && rd_lo_i, clk_i, rst_ni)
  `FV_COVER(c_issue_held, idle && u_sched.q_nz && rd_lo_i, clk_i, rst_ni)
  `FV_COVER(c_pass_over, step && !issue, clk_i, rst_ni)
  `FV_COVER(c_pend_at_bound, pend_max, clk_i, rst_ni)

  // The RAM port and the flush's domain are the unit's, checked by its own assertions
  logic unused_port;
  assign unused_port = ^{ram_req, ram_we, ram_addr, fl_dom};

endmodule
