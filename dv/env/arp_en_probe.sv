// Probe on the energy unit's ports (bound into arp_energy): at every rising aon_clk edge the
// values of the cycle that edge ends go into arp_en_probe_pkg's queue, for the energy reference
// model. The unit's register strobes, status inputs and thermal caps are the inputs the
// specification's cycle rules are written on and are not visible at the block's pins (a register
// strobe comes out of the register block's execute stage a variable number of cycles after its
// APB transfer); the outputs are recorded only for comparison. Drives nothing in the design.
module arp_en_probe
  import arp_pkg::*;
#(
    parameter int unsigned NPD = 3,
    parameter int unsigned NK  = 1
) (
    input logic                               aon_clk,
    input logic                               rst_n,
    input arp_sub_req_t  [    1:0]            sub_req,
    input arp_sub_rsp_t  [    1:0]            sub_rsp,
    input arp_pd_sts_t   [NPD-1:0]            pd_sts,
    input arp_dvfs_sts_t [ NK-1:0]            dvfs_sts,
    input logic          [ NK-1:0][OPP_W-1:0] th_cap,
    input logic          [ NK-1:0][OPP_W-1:0] cap
);
  initial begin
    if (NPD > arp_en_probe_pkg::MAXPD || NK > arp_en_probe_pkg::MAXK)
      $fatal(1, "arp_en_probe: %0d domains, %0d DVFS domains: above the probe's size", NPD, NK);
    arp_en_probe_pkg::present = 1'b1;
  end

  // A value seen at a rising edge is the value of the cycle that edge ends
  always @(posedge aon_clk) begin
    arp_en_probe_pkg::smp_t s;
    s       = '0;
    s.rst_n = rst_n;
    for (int r = 0; r < 2; r++) begin
      s.wr[r]    = sub_req[r].wr;
      s.rd[r]    = sub_req[r].rd;
      s.addr[r]  = sub_req[r].addr;
      s.strb[r]  = sub_req[r].strb;
      s.wdata[r] = sub_req[r].wdata;
      s.rdata[r] = sub_rsp[r].rdata;
      s.evt[r]   = sub_rsp[r].evt;
    end
    for (int d = 0; d < NPD; d++) begin
      s.mode[d] = pd_sts[d].cur_mode;
      s.idle[d] = pd_sts[d].clk_idle;
    end
    for (int k = 0; k < NK; k++) begin
      s.volt[k]  = dvfs_sts[k].volt_opp;
      s.freq[k]  = dvfs_sts[k].freq_opp;
      s.req[k]   = dvfs_sts[k].req_opp;
      s.thcap[k] = th_cap[k];
      s.cap[k]   = cap[k];
    end
    arp_en_probe_pkg::q.push_back(s);
  end
endmodule

bind arp_energy arp_en_probe #(
    .NPD(NUM_PD),
    .NK (NUM_DVFS)
) u_en_probe (
    .aon_clk (aon_clk_i),
    .rst_n   (aon_rst_ni),
    .sub_req (sub_req_i),
    .sub_rsp (sub_rsp_o),
    .pd_sts  (pd_sts_i),
    .dvfs_sts(dvfs_sts_i),
    .th_cap  (th_cap_i),
    .cap     (cap_o)
);
