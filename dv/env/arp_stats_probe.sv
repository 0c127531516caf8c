// Probe on the statistics unit's ports (bound into arp_stats): at every rising aon_clk edge the
// values of the cycle that edge ends, recorded into arp_stats_probe_pkg's queue when the cycle
// carries anything the specification's rules read (see the package). The register strobes and
// the policy units' status and pulses are the inputs the rules are written on; the read data
// and events are recorded only for comparison. Drives nothing in the design.
module arp_stats_probe
  import arp_pkg::*;
#(
    parameter int unsigned NPD = 3
) (
    input logic                   aon_clk,
    input logic                   rst_n,
    input arp_sub_req_t           sub_req,
    input arp_sub_rsp_t           sub_rsp,
    input arp_pd_sts_t  [NPD-1:0] pd_sts,
    input arp_pd_evt_t  [NPD-1:0] pd_evt
);
  arp_stats_probe_pkg::smp_t last;
  logic                      last_rd;
  logic                      last_rst;
  longint unsigned           t;

  initial begin
    if (NPD > arp_stats_probe_pkg::MAXPD)
      $fatal(1, "arp_stats_probe: %0d domains: above the probe's size", NPD);
    arp_stats_probe_pkg::present = 1'b1;
    last                         = '0;
    last_rd                      = 1'b0;
    last_rst                     = 1'b0;
    t                            = 0;
  end

  function automatic logic [2:0] cls_of(arp_mode_e m, logic idle);
    case (m)
      MODE_MEM_RET:  return 3'd1;
      MODE_FULL_RET: return 3'd2;
      MODE_ON:       return idle ? 3'd4 : 3'd3;
      default:       return 3'd0;
    endcase
  endfunction

  always @(posedge aon_clk) begin
    arp_stats_probe_pkg::smp_t s;
    bit                        keep;
    s       = '0;
    s.rst_n = rst_n;
    s.t     = t;
    s.wr    = sub_req.wr;
    s.rd    = sub_req.rd;
    s.addr  = sub_req.addr;
    s.strb  = sub_req.strb;
    s.wdata = sub_req.wdata;
    s.rdata = sub_rsp.rdata;
    s.evt   = sub_rsp.evt[7:0];
    for (int d = 0; d < NPD; d++) begin
      s.cls[d]  = cls_of(pd_sts[d].cur_mode, pd_sts[d].clk_idle);
      s.busy[d] = pd_sts[d].busy;
      s.up[d]   = pd_sts[d].tgt_mode > pd_sts[d].cur_mode;
      s.den[d]  = pd_evt[d].denied;
      s.abt[d]  = pd_evt[d].aborted;
      s.flt[d]  = pd_evt[d].fault;
    end
    keep = (rst_n !== 1'b1) || (last_rst !== 1'b1) || s.wr || s.rd || last_rd || (s.evt != 0) ||
        (s.den != 0) || (s.abt != 0) || (s.flt != 0) || (s.cls != last.cls) ||
        (s.busy != last.busy) || (s.up != last.up);
    arp_stats_probe_pkg::n_cycles++;
    if (keep) begin
      arp_stats_probe_pkg::q.push_back(s);
      arp_stats_probe_pkg::n_pushed++;
    end
    last     = s;
    last_rd  = s.rd;
    last_rst = rst_n;
    t        = (rst_n === 1'b1) ? t + 1 : 0;
  end
endmodule

bind arp_stats arp_stats_probe #(
    .NPD(NUM_PD)
) u_stats_probe (
    .aon_clk(aon_clk_i),
    .rst_n  (aon_rst_ni),
    .sub_req(sub_req_i),
    .sub_rsp(sub_rsp_o),
    .pd_sts (pd_sts_i),
    .pd_evt (pd_evt_i)
);
