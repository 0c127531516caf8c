// RAM port and flush schedule of the statistics unit (arp_stats).
// Function : after reset, the clear walk writes a zero word to each domain's address, one a cycle
//            (init_o rises when it is done). Then one RAM access a cycle, in this priority: a read
//            of ST_LO (rd_lo_i, in its own cycle), the write of the flush in flight, a flush issue.
//            A flush is a read-modify-write of one domain's word in four stages: ISSUE (RAM read;
//            the domain's pending counts are taken), ADD, INC, WR (RAM write; held while a read
//            takes the port). With the pipeline empty, the round-robin domain is issued if it has
//            pending counts and no read takes the port, and passed over (no RAM access) if it has
//            none; so a flush issues only into an empty pipeline and a domain is never flushed
//            twice in flight.
// Latency  : a flush takes at least four cycles from its issue to the next step of the round
//            robin, at most six when reads are at least two cycles apart (a read can delay the
//            issue and the write); a domain passed over takes one cycle.
// Handshake: none; rd_lo_i is a one-cycle strobe, at least two cycles from the one before.
module arp_stats_sched
  import arp_pkg::*;
#(
    parameter int unsigned NUM_PD = 3,
    parameter int unsigned ADDR_W = 2   // RAM address
) (
    // Always-on clock and reset
    input  logic                aon_clk_i,
    input  logic                aon_rst_ni,
    // Domains with pending counts, a read of ST_LO in this cycle and its domain
    input  logic [  NUM_PD-1:0] pend_nz_i,
    input  logic                rd_lo_i,
    input  logic [PD_IDX_W-1:0] rd_dom_i,
    // Clear walk done
    output logic                init_o,
    // Round robin: issue of domain issue_dom_o in this cycle, or the domain passed over (a step
    // without issue); the stages of the flush in flight and its domain
    output logic                issue_o,
    output logic                step_o,
    output logic [PD_IDX_W-1:0] issue_dom_o,
    output logic                st_add_o,
    output logic                st_inc_o,
    output logic                st_wr_o,
    output logic [PD_IDX_W-1:0] fl_dom_o,
    // RAM port (the write data is the flush's write register, zero during the walk)
    output logic                ram_req_o,
    output logic                ram_we_o,
    output logic [  ADDR_W-1:0] ram_addr_o
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_stats_sched: NUM_PD out of range");
  end
  if ((1 << ADDR_W) < NUM_PD || ADDR_W > 16) begin : g_chk_addr_w
    $error("arp_stats_sched: ADDR_W must address NUM_PD words");
  end

  typedef enum logic [1:0] {
    FL_IDLE = 2'd0,  // no flush in flight
    FL_ADD  = 2'd1,  // RAM data of the flush: low adds
    FL_INC  = 2'd2,  // high increments, saturation, write register
    FL_WR   = 2'd3   // RAM write, held while a read takes the port
  } fl_st_e;

  localparam logic [PD_IDX_W-1:0] LAST_PD = PD_IDX_W'(NUM_PD - 1);

  logic                  init_q;
  logic   [PD_IDX_W-1:0] wk_q;  // word written by the walk
  fl_st_e                st_q;
  fl_st_e                st_d;
  logic   [PD_IDX_W-1:0] q_q;  // next domain to issue (round robin)
  logic   [PD_IDX_W-1:0] fd_q;  // domain of the flush in flight
  logic                  rd_ram;  // a read takes the port
  logic                  q_nz;  // the round-robin domain has pending counts
  logic                  step;  // the round robin moves on: an issue, or the domain passed over
  logic                  issue;
  logic                  wr_fire;

  // ----------------------------------------------------------------------------------------------
  // Port priority: walk, read, write, issue
  // ----------------------------------------------------------------------------------------------
  always_comb begin : p_q_nz
    q_nz = 1'b0;
    for (int unsigned d = 0; d < NUM_PD; d++) q_nz = q_nz || (pend_nz_i[d] && (32'(q_q) == d));
  end

  assign rd_ram  = init_q && rd_lo_i;
  assign wr_fire = (st_q == FL_WR) && !rd_ram;
  assign issue   = init_q && (st_q == FL_IDLE) && q_nz && !rd_ram;
  assign step    = issue || (init_q && (st_q == FL_IDLE) && !q_nz);

  always_comb begin : p_fsm
    st_d = st_q;
    unique case (st_q)
      FL_IDLE: if (issue) st_d = FL_ADD;
      FL_ADD:  st_d = FL_INC;
      FL_INC:  st_d = FL_WR;
      default: if (wr_fire) st_d = FL_IDLE;
    endcase
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      init_q <= 1'b0;
      wk_q   <= '0;
      st_q   <= FL_IDLE;
      q_q    <= '0;
      fd_q   <= '0;
    end else begin
      if (!init_q) begin
        wk_q   <= wk_q + 1'b1;
        init_q <= (wk_q == LAST_PD);
      end
      st_q <= st_d;
      if (issue) fd_q <= q_q;
      if (step) q_q <= (q_q == LAST_PD) ? '0 : (q_q + 1'b1);
    end
  end

  always_comb begin : p_port
    ram_req_o  = !init_q || rd_ram || wr_fire || issue;
    ram_we_o   = !init_q || wr_fire;
    ram_addr_o = ADDR_W'(q_q);
    if (!init_q) ram_addr_o = ADDR_W'(wk_q);
    else if (rd_ram) ram_addr_o = ADDR_W'(rd_dom_i);
    else if (wr_fire) ram_addr_o = ADDR_W'(fd_q);
  end

  assign init_o      = init_q;
  assign issue_o     = issue;
  assign step_o      = step;
  assign issue_dom_o = q_q;
  assign st_add_o    = (st_q == FL_ADD);
  assign st_inc_o    = (st_q == FL_INC);
  assign st_wr_o     = (st_q == FL_WR);
  assign fl_dom_o    = fd_q;

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // Reads of ST_LO are at least two cycles apart (the register block issues one every four
  // cycles at most): the bound of the pending counters relies on it
  `ARP_ASSERT(a_rd_gap, rd_lo_i |=> !rd_lo_i, aon_clk_i, aon_rst_ni)
  // One access a cycle: the walk alone, the read, the write and the issue exclusive
  `ARP_ASSERT_EXPR(a_one_access, `ARP_ONEHOT0({!init_q, wr_fire, issue, rd_ram}), aon_clk_i,
                   aon_rst_ni)
  // Issue only after the walk and into an empty pipeline
  `ARP_ASSERT_EXPR(a_issue_empty, !issue || (init_q && (st_q == FL_IDLE)), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_walk_range, init_q || (32'(wk_q) < NUM_PD), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_q_range, (32'(q_q) < NUM_PD) && (32'(fd_q) < NUM_PD), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_EXPR(a_rd_dom_range, !rd_ram || (32'(rd_dom_i) < NUM_PD), aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known_port, {ram_req_o, ram_we_o, ram_addr_o, issue_o}, aon_clk_i, aon_rst_ni)

  `ARP_COVER(c_wr_held, (st_q == FL_WR) && rd_ram, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_issue_held, init_q && q_nz && (st_q == FL_IDLE) && rd_ram, aon_clk_i, aon_rst_ni)

endmodule
