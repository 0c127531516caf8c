// Response of a unit register file to the register block (aon_clk): the range's read register
// and its interrupt events, the part every unit range's register file shares.
// Function : selects the read word of the instance addressed (idx_i among the NUM_INST words the
//            file presents, zero past them; the one word when the range has no instance blocks),
//            loads it into the read register on the range's read strobe and holds it until the
//            next one; gives the range's event bits (one per instance, or per secure-only
//            source) either from a flop (EVT_REG: a pulse in the cycle after evt_i) or straight
//            from evt_i.
// Latency  : sub_rsp_o.rdata valid in the cycle after rd_i, held until the next rd_i;
//            sub_rsp_o.evt one cycle after evt_i (EVT_REG = 1) or in the same cycle (0).
// Handshake: rd_i and evt_i are one-cycle strobes.
module arp_sub_rsp
  import arp_pkg::*;
#(
    parameter int unsigned NUM_INST = 1,    // instance blocks whose words the file presents
    parameter int unsigned IDX_W    = 1,    // width of the instance index
    parameter int unsigned EVT_N    = 1,    // event bits of the range
    parameter bit          EVT_REG  = 1'b1  // events registered (1) or passed through (0)
) (
    // Always-on clock and reset
    input  logic                                    aon_clk_i,
    input  logic                                    aon_rst_ni,
    // Read strobe of the range, the read word of the address in each instance block
    // (combinational) and the instance index of the address
    input  logic                                    rd_i,
    input  logic         [NUM_INST-1:0][DATA_W-1:0] rdata_i,
    input  logic         [   IDX_W-1:0]             idx_i,
    // Events of the range in this cycle: bit i instance i (or secure-only source i)
    input  logic         [   EVT_N-1:0]             evt_i,
    // Response to the register block
    output arp_sub_rsp_t                            sub_rsp_o
);

  `include "arp_assert.svh"

  if (EVT_N < 1 || EVT_N > SUB_EVT_W) begin : g_chk_evt_n
    $error("arp_sub_rsp: EVT_N must be 1 to SUB_EVT_W");
  end
  if (NUM_INST < 1 || IDX_W < 1 || IDX_W > 8 || NUM_INST > (1 << IDX_W)) begin : g_chk_num_inst
    $error("arp_sub_rsp: NUM_INST must be 1 to 2^IDX_W, IDX_W 1 to 8");
  end

  logic [DATA_W-1:0] rdata_d;
  logic [DATA_W-1:0] rdata_q;
  logic [ EVT_N-1:0] evt;

  // Word of the instance addressed (an index past the instances reads zero)
  always_comb begin : p_inst_sel
    rdata_d = '0;
    for (int unsigned k = 0; k < NUM_INST; k++) begin
      if ((NUM_INST == 1) || (32'(idx_i) == k)) rdata_d = rdata_i[k];
    end
  end

  // Read register (datapath): loaded by a read of the range
  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rdata_q <= '0;
    end else if (rd_i) begin
      rdata_q <= rdata_d;
    end
  end

  if (EVT_REG) begin : g_evt_reg
    logic [EVT_N-1:0] evt_q;

    always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
      if (!aon_rst_ni) begin
        evt_q <= '0;
      end else begin
        evt_q <= evt_i;
      end
    end

    assign evt = evt_q;
  end else begin : g_evt_comb
    assign evt = evt_i;
  end

  assign sub_rsp_o.rdata = rdata_q;
  assign sub_rsp_o.evt   = SUB_EVT_W'(evt);

  `ARP_ASSERT_KNOWN(a_evt_known, sub_rsp_o.evt, aon_clk_i, aon_rst_ni)

  // With one word the index is not used
  logic unused_idx;
  assign unused_idx = ^idx_i;

endmodule
