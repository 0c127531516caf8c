// Probe on the register block's aon-side ports (bound into arp_regs): the command FIFO's read
// side (head, pop), the response FIFO's write side, the unit ranges' strobes, the policy queue
// pushes and the fault-clear strobes, recorded into arp_ord_probe_pkg while the test asks for it.
// These ports are the block's interfaces of the integration specification; the probe reads
// nothing inside the block and drives nothing.
module arp_ord_probe
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NPD = 3
) (
    input logic                          aon_clk,
    input logic                          cmd_valid,
    input logic                          cmd_ready,
    input arp_reg_cmd_t                  cmd,
    input logic                          rsp_valid,
    input logic                          rsp_ready,
    input arp_sub_req_t  [NUM_RANGE-1:0] sub_req,
    input arp_pol_push_t [      NPD-1:0] pol_push,
    input logic          [      NPD-1:0] pol_push_ready,
    input logic          [      NPD-1:0] fault_clr
);
  initial begin
    if (NPD > arp_ord_probe_pkg::MAXPD || NUM_RANGE > arp_ord_probe_pkg::NRANGE)
      $fatal(1, "arp_ord_probe: %0d domains, %0d ranges: above the probe's size", NPD, NUM_RANGE);
    arp_ord_probe_pkg::present = 1'b1;
  end

  always @(posedge aon_clk) begin
    arp_ord_probe_pkg::smp_t s;
    bit                      any;
    arp_ord_probe_pkg::cyc++;
    if (arp_ord_probe_pkg::on) begin
      s           = '{default: '0};
      s.cyc       = arp_ord_probe_pkg::cyc;
      s.head_vld  = (cmd_valid === 1'b1);
      s.pop       = (cmd_valid === 1'b1) && (cmd_ready === 1'b1);
      s.head_wr   = cmd.write;
      s.head_addr = cmd.addr;
      s.rsp       = (rsp_valid === 1'b1) && (rsp_ready === 1'b1);
      for (int r = 0; r < NUM_RANGE; r++) begin
        s.sub_wr[r]   = (sub_req[r].wr === 1'b1);
        s.sub_rd[r]   = (sub_req[r].rd === 1'b1);
        s.sub_addr[r] = sub_req[r].addr;
      end
      for (int d = 0; d < NPD; d++) begin
        s.push[d] = (pol_push[d].valid === 1'b1) && (pol_push_ready[d] === 1'b1);
        s.fclr[d] = (fault_clr[d] === 1'b1);
      end
      any = s.head_vld || s.rsp || (s.sub_wr != 0) || (s.sub_rd != 0) || (s.push != 0) ||
          (s.fclr != 0);
      if (any) arp_ord_probe_pkg::q.push_back(s);
    end
  end
endmodule

bind arp_regs arp_ord_probe #(
    .NPD(NUM_PD)
) u_ord_probe (
    .aon_clk       (aon_clk_i),
    .cmd_valid     (cmd_valid_i),
    .cmd_ready     (cmd_ready_o),
    .cmd           (cmd_i),
    .rsp_valid     (rsp_valid_o),
    .rsp_ready     (rsp_ready_i),
    .sub_req       (sub_req_o),
    .pol_push      (pol_push_o),
    .pol_push_ready(pol_push_ready_i),
    .fault_clr     (fault_clr_o)
);
