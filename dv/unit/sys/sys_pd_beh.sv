// Behavioural policy unit of the system controller's unit bench, written from the policy unit's
// contract in the specification's system power-state section: the effective target is ON under a
// raise, else the system target while valid and not dropped, else the own target (the settled
// mode while the system target is valid). A transition towards a new effective target takes
// dly_i + 1 cycles; at its end deny_i keeps the old mode and fault_i enters FAULT (left at OFF by
// fclr_i); either, while the system target is valid, drops it until valid falls or the next
// load pulse (a load in the cycle of the drop's rise clears it: the load is the later decision).
module sys_pd_beh
  import arp_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  arp_sys_tgt_t       tgt_i,
    input  logic               raise_i,
    input  logic               deny_i,
    input  logic               fault_i,
    input  logic               fclr_i,
    input  logic         [7:0] dly_i,
    output arp_pd_sts_t        sts_o,
    output logic               drop_o
);

  arp_mode_e       cur_q;
  arp_mode_e       cur_d;
  arp_mode_e       own_q;
  arp_mode_e       tmode_q;
  arp_mode_e       eff;
  logic            busy_q;
  logic            fault_q;
  logic            drop_q;
  logic      [7:0] cnt_q;
  logic            ending;

  assign eff = raise_i ? MODE_ON : ((tgt_i.valid && (tgt_i.load || !drop_q)) ? tgt_i.mode : own_q);
  assign ending = busy_q && (cnt_q == 8'd0);
  assign cur_d  = fault_q ? (fclr_i ? MODE_OFF : cur_q) :
      ((ending && !deny_i && !fault_i) ? tmode_q : cur_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q   <= MODE_OFF;
      own_q   <= MODE_OFF;
      tmode_q <= MODE_OFF;
      busy_q  <= 1'b0;
      fault_q <= 1'b0;
      drop_q  <= 1'b0;
      cnt_q   <= 8'd0;
    end else begin
      cur_q  <= cur_d;
      drop_q <= tgt_i.valid && !tgt_i.load && (drop_q || (ending && (deny_i || fault_i)));
      if (tgt_i.valid || (ending && deny_i)) own_q <= cur_d;
      if (fault_q) begin
        if (fclr_i) fault_q <= 1'b0;
      end else if (busy_q) begin
        if (ending) begin
          busy_q  <= 1'b0;
          fault_q <= fault_i;
        end else begin
          cnt_q <= cnt_q - 8'd1;
        end
      end else if (eff != cur_q) begin
        busy_q  <= 1'b1;
        tmode_q <= eff;
        cnt_q   <= dly_i;
      end
    end
  end

  always_comb begin
    sts_o          = '0;
    sts_o.cur_mode = cur_q;
    sts_o.tgt_mode = eff;
    sts_o.busy     = busy_q;
    sts_o.fault    = fault_q;
    sts_o.raise    = raise_i;
  end

  assign drop_o = drop_q;

endmodule
