// Probe on one DVFS controller's status and divider command, for the specification's DVFS
// frequency-change measurement (start: the edge at which the divider command rises; end (a): the
// first edge at which the status shows frequency and voltage point equal to the target with busy
// low). Records edge times in arp_pdt_probe_pkg; drives nothing in the design. Bound into every
// arp_dvfs.
module arp_pdt_dvfs_probe
  import arp_pkg::*;
(
    input logic          aon_clk,
    input arp_dvfs_sts_t sts,
    input logic          div_req
);
  int unsigned id;
  realtime     t_prev;
  logic        div_req_q;
  logic        at_tgt_q;
  logic        at_tgt;

  initial begin
    id        = arp_pdt_probe_pkg::register_dvfs();
    t_prev    = 0.0;
    div_req_q = 1'b0;
    at_tgt_q  = 1'b0;
    if (id < arp_pdt_probe_pkg::MAXK) begin
      arp_pdt_probe_pkg::dv_div_rise_t[id] = -1.0;
      arp_pdt_probe_pkg::dv_at_tgt_t[id]   = -1.0;
      arp_pdt_probe_pkg::dv_n_div[id]      = 0;
    end
  end

  assign at_tgt = (sts.freq_opp == sts.tgt_opp) && (sts.volt_opp == sts.tgt_opp) && !sts.busy;

  // A value seen at a rising edge was set by the flop at the previous edge (t_prev)
  always @(posedge aon_clk) begin
    if (id < arp_pdt_probe_pkg::MAXK) begin
      if (div_req === 1'b1 && div_req_q !== 1'b1) begin
        arp_pdt_probe_pkg::dv_div_rise_t[id] = t_prev;
        arp_pdt_probe_pkg::dv_n_div[id]++;
      end
      if (at_tgt === 1'b1 && at_tgt_q !== 1'b1) arp_pdt_probe_pkg::dv_at_tgt_t[id] = t_prev;
    end
    div_req_q = div_req;
    at_tgt_q  = at_tgt;
    t_prev    = $realtime;
  end
endmodule

bind arp_dvfs arp_pdt_dvfs_probe u_pdt_dvfs_probe (
    .aon_clk(aon_clk_i),
    .sts    (sts_o),
    .div_req(div_req_o)
);
