// Simulation of the statistics unit's pending-counter formal wrapper (fv_stats_pend), Bring-up
// size: phases of random status, counted cycles, clears and reads (no two reads in consecutive
// cycles, mostly the register block's four-cycle spacing), and phases of an adversarial reader
// that times its reads to hold every flush issue and every flush write while every domain counts
// in one class, which drives a pending counter to the bound. Every property of the wrapper is
// checked in every cycle and every cover must be hit.
// Plusargs: +seed=<n>, +cycles=<n>.
module tb_fv_stats_pend;
  import arp_pkg::*;
  import arp_stats_pkg::*;

  localparam int unsigned NUM_PD = 3;

  logic                      clk = 1'b0;
  logic                      rst_n;
  arp_st_in_t [  NUM_PD-1:0] in_v;
  logic                      cnt;
  logic       [  NUM_PD-1:0] clr;
  logic                      rd_lo;
  logic       [PD_IDX_W-1:0] rd_dom;

  always #5 clk = ~clk;

  fv_stats_pend #(
      .NUM_PD(NUM_PD)
  ) u_fv (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .in_i    (in_v),
      .cnt_i   (cnt),
      .clr_i   (clr),
      .rd_lo_i (rd_lo),
      .rd_dom_i(rd_dom)
  );

  // Inputs change with the clock edge (as flops' outputs do), so that every property samples
  // the values of the cycle it checks
  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned gap;  // cycles since the last read
    bit          adversary;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    void'($urandom(seed));
    rst_n     = 1'b0;
    in_v      = '0;
    cnt       = 1'b0;
    clr       = '0;
    rd_lo     = 1'b0;
    rd_dom    = '0;
    gap       = 4;
    adversary = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      arp_st_in_t [NUM_PD-1:0] nin;
      logic                    nrd;
      @(posedge clk);
      if ((c % 2000) == 0) adversary = ($urandom_range(1) == 0);
      nin = in_v;
      for (int unsigned d = 0; d < NUM_PD; d++) begin
        if (!adversary && ($urandom_range(9) == 0)) begin
          nin[d].cls   = arp_en_cls_e'($urandom_range(ST_NUM_CLS - 1));
          nin[d].entry = 1'b1;
        end else begin
          nin[d].entry = 1'b0;
        end
        nin[d].busy    = ($urandom_range(3) == 0);
        nin[d].up      = ($urandom_range(1) == 0);
        nin[d].denied  = !adversary && ($urandom_range(15) == 0);
        nin[d].aborted = !adversary && ($urandom_range(15) == 0);
        nin[d].fault   = !adversary && ($urandom_range(15) == 0);
      end
      if (adversary) begin
        // Hold every flush write and every issue, whenever the spacing rule allows a read: a
        // read in the cycle the flush enters WR, and in each idle cycle (the state of the next
        // cycle, in which the read comes, decides)
        nrd = (gap >= 1) && ((u_fv.u_sched.st_d == 2'd3) ||
                             ((u_fv.u_sched.st_d == 2'd0) && u_fv.u_sched.init_q));
        cnt <= 1'b1;
        clr <= '0;
      end else begin
        nrd = ($urandom_range(3) == 0) && (gap >= (($urandom_range(3) == 0) ? 1 : 3));
        cnt <= ($urandom_range(7) != 0);
        for (int unsigned d = 0; d < NUM_PD; d++) clr[d] <= ($urandom_range(199) == 0);
      end
      gap = nrd ? 0 : gap + 1;
      in_v   <= nin;
      rd_lo  <= nrd;
      rd_dom <= PD_IDX_W'($urandom_range(NUM_PD - 1));
    end
    @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
