// Ports of one arp_qch_combiner under test, padded to MAX_PD controller ports, with the bench's
// clocking block: inputs sampled one step before the rising edge, outputs driven 1 ns after it.
interface qch_if (
    input logic clk
);
  import arp_pkg::*;

  logic              rst_n;
  logic [MAX_PD-1:0] ctl_qreqn;
  logic [MAX_PD-1:0] ctl_qacceptn;
  logic [MAX_PD-1:0] ctl_qdeny;
  logic [MAX_PD-1:0] ctl_qactive;
  logic              dev_qreqn;
  logic              dev_qacceptn;
  logic              dev_qdeny;
  logic              dev_qactive;

  clocking cb @(posedge clk);
    default input #1step output #1;
    inout ctl_qreqn;
    inout dev_qacceptn;
    inout dev_qdeny;
    inout dev_qactive;
    input rst_n;
    input ctl_qacceptn;
    input ctl_qdeny;
    input ctl_qactive;
    input dev_qreqn;
  endclocking
endinterface
