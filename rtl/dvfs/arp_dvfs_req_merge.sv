// Merge of a DVFS domain's two request sources onto its software request path (aon_clk).
// Function : the system state controller's row request and the register file's DVFS_REQ both
//            enter the DVFS controller (through its governor) as software requests. In a cycle
//            with both, the row's point is passed on and the software point is kept in a
//            one-entry buffer, passed on in the next cycle without a row request: it is served
//            after the row's and, as a later request, replaces it. A software request in the
//            buffer's cycle supersedes the buffered one (requests coalesce, the later wins).
// Latency  : a request without a competitor passes in the same cycle (combinational); a software
//            request that meets a row request passes one cycle after the last row request of a
//            run of consecutive ones.
// Handshake: none; every request is a one-cycle pulse with its point.
module arp_dvfs_req_merge
  import arp_pkg::*;
(
    // Always-on clock and reset
    input  logic             aon_clk_i,
    input  logic             aon_rst_ni,
    // Row request of the system state controller
    input  logic             sys_valid_i,
    input  logic [OPP_W-1:0] sys_opp_i,
    // Software request (DVFS_REQ write)
    input  logic             sw_valid_i,
    input  logic [OPP_W-1:0] sw_opp_i,
    // Merged request to the governor's software input
    output logic             req_valid_o,
    output logic [OPP_W-1:0] req_opp_o
);

  `include "arp_assert.svh"

  logic             buf_v_q;  // a software request waits behind a row request
  logic             buf_v_d;
  logic [OPP_W-1:0] buf_opp_q;
  logic [OPP_W-1:0] buf_opp_d;
  logic             sw_any;  // a software request to pass on: this cycle's or the buffered one
  logic [OPP_W-1:0] sw_any_opp;

  assign sw_any      = sw_valid_i || buf_v_q;
  assign sw_any_opp  = sw_valid_i ? sw_opp_i : buf_opp_q;

  // A row request takes the path this cycle; a software request waits for the next
  assign buf_v_d     = sys_valid_i && sw_any;
  assign buf_opp_d   = sw_any_opp;

  assign req_valid_o = sys_valid_i || sw_any;
  assign req_opp_o   = sys_valid_i ? sys_opp_i : sw_any_opp;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      buf_v_q <= 1'b0;
    end else begin
      buf_v_q <= buf_v_d;
    end
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      buf_opp_q <= '0;
    end else if (buf_v_d) begin
      buf_opp_q <= buf_opp_d;
    end
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // No software request is lost: one met by a row request is passed on in a later cycle
  `ARP_ASSERT(a_sw_kept, sys_valid_i && sw_valid_i |=> buf_v_q && (buf_opp_q == $past(sw_opp_i)),
              aon_clk_i, aon_rst_ni)
  // The buffer is passed on in the first cycle without a row request
  `ARP_ASSERT_EXPR(a_buf_out,
                   !(buf_v_q && !sys_valid_i) || (req_valid_o && (req_opp_o == sw_any_opp)),
                   aon_clk_i, aon_rst_ni)
  `ARP_ASSERT_KNOWN(a_known, {req_valid_o, buf_v_q}, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_both, sys_valid_i && sw_valid_i, aon_clk_i, aon_rst_ni)
  `ARP_COVER(c_buf_served, buf_v_q && !sys_valid_i && !sw_valid_i, aon_clk_i, aon_rst_ni)

endmodule
