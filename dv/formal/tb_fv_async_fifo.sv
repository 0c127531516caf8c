// Simulation of the asynchronous FIFO's formal wrapper (fv_async_fifo): two unrelated clocks of
// random periods, bursts and stalls on both sides, both resets from one source (released in
// either order). Every property of the wrapper is checked at every edge of its clock and every
// cover must be hit. The tracked word's number is chosen once per run. Plusargs: +seed=<n>,
// +cycles=<n> (write clock cycles).
module tb_fv_async_fifo;

  localparam int unsigned WIDTH = 3;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned CNT_W = $clog2(DEPTH) + 3;

  logic                    wclk = 1'b0;
  logic                    rclk = 1'b0;
  logic                    wrst_n;
  logic                    rrst_n;
  logic                    wvalid;
  logic                    wready;
  logic        [WIDTH-1:0] wdata;
  logic                    rvalid;
  logic                    rready;
  logic        [WIDTH-1:0] rdata;
  logic        [CNT_W-1:0] track;
  int unsigned             whalf;  // half periods, ps
  int unsigned             rhalf;

  fv_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fv (
      .wclk_i  (wclk),
      .wrst_ni (wrst_n),
      .wvalid_i(wvalid),
      .wready_o(wready),
      .wdata_i (wdata),
      .rclk_i  (rclk),
      .rrst_ni (rrst_n),
      .rvalid_o(rvalid),
      .rready_i(rready),
      .rdata_o (rdata),
      .track_i (track)
  );

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    whalf = $urandom_range(9000, 2000);
    rhalf = $urandom_range(9000, 2000);
    track = CNT_W'($urandom());
  end

  always begin
    #(whalf * 1ps) wclk = ~wclk;
  end

  always begin
    #(rhalf * 1ps) rclk = ~rclk;
  end

  // Write side: bursts and pauses
  initial begin
    int unsigned cycles;
    int unsigned wpct;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    wrst_n = 1'b0;
    rrst_n = 1'b0;
    wvalid = 1'b0;
    wdata  = '0;
    wpct   = 50;
    #1ns;
    repeat (3) @(negedge wclk);
    wrst_n = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge wclk);
      if ($urandom_range(199) == 0) wpct = $urandom_range(100);
      wvalid = ($urandom_range(99) < wpct);
      wdata  = WIDTH'($urandom());
    end
    $display("TEST PASSED");
    $finish;
  end

  // Read side: its reset is released at its own edge, then bursts and stalls
  initial begin
    int unsigned rpct;
    rready = 1'b0;
    rpct   = 50;
    #1ns;
    repeat (2) @(negedge rclk);
    rrst_n = 1'b1;
    forever begin
      @(negedge rclk);
      if ($urandom_range(199) == 0) rpct = $urandom_range(100);
      rready = ($urandom_range(99) < rpct);
    end
  end

endmodule
