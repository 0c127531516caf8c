// Ring-oscillator monitor and busy-input pins of the PMU (specification: integration, ring
// oscillator monitors and busy inputs), sized for the configuration under test, and the
// observation points of the AVS units and governors on the interfaces between units (settled,
// the AVS step request and acknowledge, the request path into each DVFS controller, the
// governor's restart, and the AVS_CTRL enables and failed clear as they reach each AVS unit),
// which the test bench drives from the design's hierarchy: the AVS and governor reference models
// time their predictions from them; every expected value comes from the models. The monitor and
// busy-input models drive the inputs, asynchronously to aon_clk.
interface arp_avs_intf (
    input logic aon_clk
);
  import arp_tb_cfg_pkg::*;

  localparam int unsigned CNT_W = 16;  // ROSC_CNT_W of the specification

  logic [NUM_DVFS-1:0][NUM_ROSC-1:0]            rosc_req;
  logic [NUM_DVFS-1:0][NUM_ROSC-1:0]            rosc_ack;
  logic [NUM_DVFS-1:0][NUM_ROSC-1:0][CNT_W-1:0] rosc_cnt;
  logic [NUM_DVFS-1:0][NUM_BUSY-1:0]            busy;
  // Observation points (design hierarchy), one per DVFS domain
  logic [NUM_DVFS-1:0]                          settled;  // DVFS[k] -> AVS/GOV[k] settled
  logic [NUM_DVFS-1:0]                          avs_req;  // AVS[k] -> DVFS[k] AVS step request
  logic [NUM_DVFS-1:0]                          avs_ack;  // DVFS[k] -> AVS[k] acknowledge
  logic [NUM_DVFS-1:0]                          req_valid;  // request path into DVFS[k]
  logic [NUM_DVFS-1:0][         3:0]            req_opp;  // its index
  logic [NUM_DVFS-1:0][         3:0]            tgt_opp;  // DVFS[k] effective target
  logic [NUM_DVFS-1:0][         3:0]            cur_opp;  // DVFS[k] requested index
  logic [NUM_DVFS-1:0]                          dv_fault;  // DVFS[k] in FAULT
  logic [NUM_DVFS-1:0]                          gov_restart;  // GOV_CTRL write reaching GOV[k]
  logic [NUM_DVFS-1:0]                          avs_en;  // AVS_CTRL enable reaching AVS[k]
  logic [NUM_DVFS-1:0][NUM_ROSC-1:0]            avs_mon_en;  // monitor enables at AVS[k]
  logic [NUM_DVFS-1:0][NUM_ROSC-1:0]            avs_fclr;  // failed clear pulse at AVS[k]
endinterface
