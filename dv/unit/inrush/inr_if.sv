// Ports of one arp_inrush_arb under test, padded to MAX_PD requesters, with the bench's clocking
// block: inputs sampled one step before the rising edge, outputs driven 1 ns after it.
interface inr_if (
    input logic clk
);
  import arp_pkg::*;

  logic                                      rst_n;
  arp_arb_req_t [  MAX_PD-1:0]               req;
  logic         [  MAX_PD-1:0]               gnt;
  logic         [  MAX_PD-1:0][WEIGHT_W-1:0] lgc_weight;
  logic         [  MAX_PD-1:0][WEIGHT_W-1:0] ram_weight;
  logic         [  MAX_PD-1:0]               lat_crit;
  logic         [BUDGET_W-1:0]               budget;
  logic         [   AGE_W-1:0]               age;
  logic         [BUDGET_W-1:0]               in_use;
  logic                                      cfg_err;

  clocking cb @(posedge clk);
    default input #1step output #1;
    inout req;
    inout lgc_weight;
    inout ram_weight;
    inout lat_crit;
    inout budget;
    inout age;
    input rst_n;
    input gnt;
    input in_use;
    input cfg_err;
  endclocking
endinterface
