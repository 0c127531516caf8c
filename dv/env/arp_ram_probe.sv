// Probe on the RAM wrapper's ports (bound into arp_ram_sp): every access of the statistics unit's
// RAM (WIDTH 509) and of the trace buffer's (WIDTH 64) goes into arp_ram_probe_pkg's queues with
// its cycle counted from the reset release. Drives nothing in the design.
module arp_ram_probe #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = 7
) (
    input logic              clk,
    input logic              rst_n,
    input logic              req,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wdata
);
  longint unsigned t;

  initial begin
    t = 0;
    if ($test$plusargs("RAM_PATHS")) $display("RAM PROBE %m: WIDTH %0d", WIDTH);
    if (WIDTH == arp_ram_probe_pkg::STATS_W) arp_ram_probe_pkg::present_stats = 1'b1;
    if (WIDTH == 64) arp_ram_probe_pkg::present_trace = 1'b1;
  end

  always @(posedge clk) begin
    arp_ram_probe_pkg::acc_t a;
    if (rst_n === 1'b1 && req === 1'b1) begin
      a.t     = t;
      a.we    = we;
      a.addr  = 10'(addr);
      a.wdata = 64'(wdata);
      if (WIDTH == arp_ram_probe_pkg::STATS_W) begin
        arp_ram_probe_pkg::q_stats.push_back(a);
        arp_ram_probe_pkg::n_stats++;
      end else if (WIDTH == 64) begin
        arp_ram_probe_pkg::q_trace.push_back(a);
        arp_ram_probe_pkg::n_trace++;
      end
    end
    t = (rst_n === 1'b1) ? t + 1 : 0;
  end
endmodule

bind arp_ram_sp arp_ram_probe #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_ram_probe (
    .clk  (clk_i),
    .rst_n(rst_ni),
    .req  (req_i),
    .we   (we_i),
    .addr (addr_i),
    .wdata(wdata_i)
);
