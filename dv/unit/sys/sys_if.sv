// Signals of the system power-state controller's unit bench, at their largest sizes: the
// controller's ports, the behavioural policy units' controls, and the configuration of the bench.
interface sys_if (
    input logic clk
);
  import arp_pkg::*;

  logic                                 rst_n;
  // Configuration of the bench (set by the bench module)
  int unsigned                          num_pd;
  int unsigned                          num_dvfs;
  int unsigned                          num_opp;
  int unsigned                          num_wake;
  int unsigned                          num_cmp;
  int unsigned                          num_row;
  // Controller inputs
  arp_sys_cfg_t                         cfg;
  arp_sys_row_t [ MAX_SYS_ROW-1:0]      row;
  arp_sys_cmd_t                         cmd;
  logic                                 sleep_req;
  logic         [    MAX_WAKE-1:0]      wake;
  logic         [MAX_WKUP_CMP-1:0]      wkup;
  logic                                 irq_s;
  logic                                 irq_ns;
  logic         [      MAX_PD-1:0]      emerg;
  logic                                 frozen;
  // Controller outputs
  arp_sys_sts_t                         sts;
  arp_sys_evt_t                         evt;
  logic                                 sleep_ack;
  arp_sys_tgt_t [      MAX_PD-1:0]      tgt;
  logic         [    MAX_DVFS-1:0]      dvfs_v;
  logic         [    MAX_DVFS-1:0][3:0] dvfs_opp;
  // Behavioural policy units: status and drop (outputs), controls (inputs)
  arp_pd_sts_t  [      MAX_PD-1:0]      pd_sts;
  logic         [      MAX_PD-1:0]      drop;
  logic         [      MAX_PD-1:0]      b_raise;  // dependency raise: effective target ON
  logic         [      MAX_PD-1:0]      b_deny;  // a transition ending now is denied
  logic         [      MAX_PD-1:0]      b_fault;  // a transition ending now enters FAULT
  logic         [      MAX_PD-1:0]      b_fclr;  // fault clear (to OFF)
  logic         [      MAX_PD-1:0][7:0] b_dly;  // cycles of a transition, less one
endinterface
