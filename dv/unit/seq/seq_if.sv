// Ports of one arp_pd_seq under test (segment vectors padded to MAX_SEG), with the bench's
// clocking block: inputs sampled one step before the rising edge, outputs driven 1 ns after it.
interface seq_if (
    input logic clk
);
  import arp_pkg::*;

  logic                                        rst_n;
  arp_seq_req_t                                req;
  arp_seq_rsp_t                                rsp;
  logic                                        fault_clr;
  logic             [  NUM_DLY-1:0][DLY_W-1:0] dly;
  logic                                        dly_tick;
  logic             [TIMEOUT_W-1:0]            ack_timeout;
  arp_arb_req_t                                arb_req;
  logic                                        arb_gnt;
  arp_clk_dom_req_t                            clk_req;
  arp_clk_dom_rsp_t                            clk_rsp;
  logic                                        rst_req;
  logic                                        rst_ack;
  logic                                        lgcpwrn;
  logic                                        lgcretn;
  logic                                        rampwrn;
  logic                                        ramretn;
  logic             [  MAX_SEG-1:0]            lgc_seg_en;
  logic             [  MAX_SEG-1:0]            lgc_seg_ack;
  logic             [  MAX_SEG-1:0]            ram_seg_en;
  logic             [  MAX_SEG-1:0]            ram_seg_ack;
  logic                                        iso_en;
  logic                                        ret_save;
  logic                                        ret_restore;

  clocking cb @(posedge clk);
    default input #1step output #1;
    inout req;
    inout fault_clr;
    inout dly;
    inout dly_tick;
    inout ack_timeout;
    inout arb_gnt;
    inout clk_rsp;
    inout rst_ack;
    inout lgc_seg_ack;
    inout ram_seg_ack;
    input rst_n;
    input rsp;
    input arb_req;
    input clk_req;
    input rst_req;
    input lgcpwrn;
    input lgcretn;
    input rampwrn;
    input ramretn;
    input lgc_seg_en;
    input ram_seg_en;
    input iso_en;
    input ret_save;
    input ret_restore;
  endclocking
endinterface
