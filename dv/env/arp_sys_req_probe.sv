// Probe on a DVFS request pulse vector (one bit per DVFS domain): records in arp_sys_probe_pkg the
// aon_clk edge time at which each bit is seen high (SRC 0: a row's request of the system
// power-state controller; SRC 1: a DVFS_REQ write's pulse of the DVFS register file). Drives
// nothing in the design.
module arp_sys_req_probe #(
    parameter int unsigned SRC = 0
) (
    input logic                               aon_clk,
    input logic [arp_sys_probe_pkg::MAXK-1:0] valid
);
  always @(posedge aon_clk) begin
    for (int k = 0; k < arp_sys_probe_pkg::MAXK; k++) begin
      if (valid[k] === 1'b1) begin
        if (SRC == 0) arp_sys_probe_pkg::row_t[k].push_back($realtime);
        else arp_sys_probe_pkg::sw_t[k].push_back($realtime);
      end
    end
  end
endmodule

bind arp_sys_state arp_sys_req_probe #(
    .SRC(0)
) u_sys_req_probe (
    .aon_clk(aon_clk_i),
    .valid  (dvfs_req_valid_o)
);

bind arp_dvfs_regs arp_sys_req_probe #(
    .SRC(1)
) u_sys_req_probe (
    .aon_clk(aon_clk_i),
    .valid  (req_valid_o)
);
