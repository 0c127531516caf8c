// Debug power requests and their register file (aon_clk, range RANGE_DBG, split by power domain).
// Function : per power domain, synchronizes the debugger's power-up request, holds the domain's
//            target at ON through its policy unit while the request is high (hold_o), and drives
//            the acknowledge: high once the domain is settled ON (its clocks running) with the
//            request high, low after the request falls or while the emergency requests the
//            domain OFF (then high again only for a new request). DBG_REQ, DBG_ACK and the
//            sticky DBG_EVT bits (the request rose, or the acknowledge fell to the emergency),
//            with their interrupt pulses (source DBG, instance d).
// Latency  : the request reaches hold_o two to three cycles after its edge (arp_sync2); the
//            acknowledge follows the settled ON, the request's synchronized fall or the
//            emergency by one cycle; an event sets its DBG_EVT bit and pulses sub_rsp_o.evt[d]
//            one cycle after its condition. Read data is registered, valid in the cycle after rd.
// Handshake: req_i / ack_o four-phase per domain (request asynchronous, acknowledge a flop);
//            sub_req_i.wr and sub_req_i.rd are one-cycle strobes (W1C writes of DBG_EVT reach
//            only the bits of the writer's world; the register block masks them).
module arp_dbg
  import arp_pkg::*;
  import arp_reg_pkg::*;
#(
    parameter int unsigned NUM_PD = 3
) (
    // Always-on clock and reset (power-on)
    input  logic                      aon_clk_i,
    input  logic                      aon_rst_ni,
    // Register block: accesses of the debug range, read data and events
    input  arp_sub_req_t              sub_req_i,
    output arp_sub_rsp_t              sub_rsp_o,
    // Debug power-up requests (asynchronous) and acknowledges
    input  logic         [NUM_PD-1:0] req_i,
    output logic         [NUM_PD-1:0] ack_o,
    // Policy units: status, and the hold of each domain's target at ON
    input  arp_pd_sts_t  [NUM_PD-1:0] pd_sts_i,
    output logic         [NUM_PD-1:0] hold_o,
    // Thermal manager: emergency OFF request per domain (level)
    input  logic         [NUM_PD-1:0] emerg_off_i
);

  `include "arp_assert.svh"

  if (NUM_PD < 1 || NUM_PD > MAX_PD) begin : g_chk_num_pd
    $error("arp_dbg: NUM_PD out of range");
  end

  // ----------------------------------------------------------------------------------------------
  // Requests, acknowledges, events
  // ----------------------------------------------------------------------------------------------
  logic [NUM_PD-1:0] req_s;  // synchronized requests
  logic [NUM_PD-1:0] req_q;  // req_s of the previous cycle
  logic [NUM_PD-1:0] on_ok;  // settled ON, no FAULT
  logic [NUM_PD-1:0] ack_q;
  logic [NUM_PD-1:0] ack_d;
  logic [NUM_PD-1:0] block_q;  // the emergency took the domain during this request
  logic [NUM_PD-1:0] block_d;
  logic [NUM_PD-1:0] evt_d;  // a request rose, or an acknowledge fell to the emergency
  logic [NUM_PD-1:0] evt_q;
  logic [NUM_PD-1:0] evt_bits_q;  // DBG_EVT
  logic [NUM_PD-1:0] evt_bits_d;

  arp_sync2 #(
      .WIDTH(NUM_PD)
  ) u_req_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   (req_i),
      .q_o   (req_s)
  );

  always_comb begin : p_ack
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      on_ok[d]   = (pd_sts_i[d].cur_mode == MODE_ON) && !pd_sts_i[d].busy && !pd_sts_i[d].fault;
      block_d[d] = req_s[d] && (block_q[d] || emerg_off_i[d]);
      ack_d[d]   = req_s[d] && !block_d[d] && (ack_q[d] || on_ok[d]);
      evt_d[d]   = (req_s[d] && !req_q[d]) || (ack_q[d] && !ack_d[d] && req_s[d]);
    end
  end

  // DBG_EVT: a hardware set wins over a same-cycle clear
  logic wr_evt;
  assign wr_evt = sub_req_i.wr && ({sub_req_i.addr[SUB_ADDR_W-1:2], 2'b00} == DBG_EVT);

  always_comb begin : p_evt_bits
    evt_bits_d = evt_bits_q;
    if (wr_evt) begin
      evt_bits_d =
          evt_bits_q & ~(sub_req_i.wdata[NUM_PD-1:0] & NUM_PD'(arp_strb_mask(sub_req_i.strb)));
    end
    evt_bits_d = evt_bits_d | evt_q;
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      req_q      <= '0;
      ack_q      <= '0;
      block_q    <= '0;
      evt_q      <= '0;
      evt_bits_q <= '0;
    end else begin
      req_q      <= req_s;
      ack_q      <= ack_d;
      block_q    <= block_d;
      evt_q      <= evt_d;
      evt_bits_q <= evt_bits_d;
    end
  end

  assign hold_o = req_s;
  assign ack_o  = ack_q;

  // ----------------------------------------------------------------------------------------------
  // Read data (registered) and events
  // ----------------------------------------------------------------------------------------------
  logic [SUB_ADDR_W-1:0] addr;
  logic [    DATA_W-1:0] rdata_q;
  logic [    DATA_W-1:0] rdata_d;

  assign addr = {sub_req_i.addr[SUB_ADDR_W-1:2], 2'b00};

  always_comb begin : p_rdata
    unique case (addr)
      DBG_REQ: rdata_d = DATA_W'(req_s);
      DBG_ACK: rdata_d = DATA_W'(ack_q);
      DBG_EVT: rdata_d = DATA_W'(evt_bits_q);
      default: rdata_d = '0;
    endcase
  end

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      rdata_q <= '0;
    end else if (sub_req_i.rd) begin
      rdata_q <= rdata_d;
    end
  end

  always_comb begin : p_rsp
    sub_rsp_o       = '0;
    sub_rsp_o.rdata = rdata_q;
    sub_rsp_o.evt   = SUB_EVT_W'(evt_q);  // bit d: power domain d
  end

  // ----------------------------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------------------------
  // Four-phase: the acknowledge rises only with the request high and the domain ON, and it is
  // low whenever the request is low
  for (genvar d = 0; d < NUM_PD; d++) begin : g_chk
    `ARP_ASSERT(a_ack_rise, $rose(ack_q[d]) |-> $past(req_s[d] && on_ok[d]), aon_clk_i, aon_rst_ni)
    `ARP_ASSERT(a_ack_req, ack_q[d] |-> $past(req_s[d]), aon_clk_i, aon_rst_ni)
    // The emergency wins: no acknowledge while it requests the domain OFF
    `ARP_ASSERT(a_ack_emerg, ack_q[d] |-> $past(!emerg_off_i[d]), aon_clk_i, aon_rst_ni)
  end
  `ARP_ASSERT_KNOWN(a_known, {ack_o, hold_o, sub_rsp_o.evt}, aon_clk_i, aon_rst_ni)

  // Address bits [1:0] are always zero; the strobes of the read-only registers are not used
  logic unused_bits;
  assign unused_bits = ^{sub_req_i.addr[1:0]};

endmodule
