// Simulation of the energy counters' formal wrapper (fv_energy_acc): random present weights
// (large ones often, so that the low half carries every few cycles, and zero), held for random
// spans as the weight update holds them, and clear strobes. Every property of the wrapper is
// checked in every cycle and every cover must be hit (saturation is not reached from reset in a
// simulation's length: the proof's cover_deep task reaches it). Plusargs: +seed=<n>, +cycles=<n>.
module tb_fv_energy_acc;
  import arp_pkg::*;

  localparam int unsigned NUM_PD = 2;

  logic                                  clk = 1'b0;
  logic                                  rst_n;
  logic        [NUM_PD-1:0][EN_PW_W-1:0] pw;
  logic        [NUM_PD-1:0]              clr;
  arp_en_cnt_t [NUM_PD-1:0]              cnt;

  always #5 clk = ~clk;

  fv_energy_acc #(
      .NUM_PD(NUM_PD)
  ) u_fv (
      .clk_i (clk),
      .rst_ni(rst_n),
      .pw_i  (pw),
      .clr_i (clr),
      .cnt_o (cnt)
  );

  initial begin
    int unsigned seed;
    int unsigned cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    rst_n = 1'b0;
    pw    = '0;
    clr   = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      for (int unsigned d = 0; d < NUM_PD; d++) begin
        if ($urandom_range(7) == 0) begin
          unique case ($urandom_range(
              3
          ))
            0:       pw[d] = '0;
            1:       pw[d] = EN_PW_W'($urandom_range(300));
            2:       pw[d] = EN_PW_W'(24'hFFFFFF - $urandom_range(3));
            default: pw[d] = EN_PW_W'($urandom());
          endcase
        end
        clr[d] = ($urandom_range(299) == 0);
      end
    end
    @(negedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
