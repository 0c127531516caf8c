// Probe on one DVFS controller's requested index (its status's req_opp): records in
// arp_sys_probe_pkg every change with the aon_clk edge time at which the new value is first seen.
// Drives nothing in the design. Bound into every arp_dvfs.
module arp_sys_dvfs_req_probe (
    input logic       aon_clk,
    input logic [3:0] req_opp
);
  int unsigned       id;
  logic        [3:0] req_q;

  initial begin
    id    = arp_sys_probe_pkg::register_req();
    req_q = 4'hX;
  end

  always @(posedge aon_clk) begin
    if (id < arp_sys_probe_pkg::MAXK && req_opp !== req_q) begin
      arp_sys_probe_pkg::rq_t[id].push_back($realtime);
      arp_sys_probe_pkg::rq_v[id].push_back(int'(req_opp));
    end
    req_q = req_opp;
  end
endmodule

bind arp_dvfs arp_sys_dvfs_req_probe u_sys_dvfs_req_probe (
    .aon_clk(aon_clk_i),
    .req_opp(sts_o.req_opp)
);
