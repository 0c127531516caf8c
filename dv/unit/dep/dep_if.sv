// Ports of one arp_dep_matrix under test, padded to MAX_PD domains, with the bench's clocking
// block: inputs sampled one step before the rising edge, outputs driven 1 ns after it.
interface dep_if (
    input logic clk
);
  import arp_pkg::*;

  logic                                  rst_n;
  arp_dep_wr_t                           wr;
  logic                                  wr_ready;
  arp_dep_rsp_t                          rsp;
  logic         [MAX_PD-1:0][MAX_PD-1:0] row;
  logic                                  busy;
  logic         [MAX_PD-1:0]             need_on;
  logic         [MAX_PD-1:0]             is_on;
  logic         [MAX_PD-1:0]             raise;
  logic         [MAX_PD-1:0]             parents_ready;
  logic         [MAX_PD-1:0]             children_clear;

  clocking cb @(posedge clk);
    default input #1step output #1;
    inout wr;
    inout need_on;
    inout is_on;
    input rst_n;
    input wr_ready;
    input rsp;
    input row;
    input busy;
    input raise;
    input parents_ready;
    input children_clear;
  endclocking
endinterface
