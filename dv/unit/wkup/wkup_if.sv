// Signals of the wake-up timer unit bench: the register range port, the attributes, the timer's
// outputs and the register file's comparator outputs (checked against the model every cycle).
interface wkup_if (
    input logic clk
);
  import arp_pkg::*;

  logic                             rst_n;
  arp_sub_req_t                     req;
  arp_sub_rsp_t                     rsp;
  logic          [MAX_WKUP_CMP-1:0] cmp_ns;
  logic          [      MAX_PD-1:0] pd_ns;
  logic          [MAX_WKUP_CMP-1:0] match;
  logic          [MAX_WKUP_CMP-1:0] late;
  logic          [      MAX_PD-1:0] wake;
  logic          [ WKUP_HALF_W-1:0] ts_lo;
  logic          [ WKUP_HALF_W-1:0] ts_hi;
  arp_wkup_cfg_t [MAX_WKUP_CMP-1:0] cfg;
  // Timestamp jump: the test asks, the bench forces the counter (see tb_wkup_bench)
  logic                             jump_req;
  logic          [   WKUP_TS_W-1:0] jump_to;
  logic                             jump_done;
endinterface
