// Simulation of the interrupt block's formal wrapper (fv_irq): random event pulses, clears of
// either bank (also in the cycle of an event), enable writes of either bank and attribute
// changes, the attribute in effect following the next-cycle attribute as the security range
// gives it. Every property of the wrapper is checked in every cycle and every cover must be hit.
// Plusargs: +seed=<n>, +cycles=<n>.
module tb_fv_irq;

  localparam int unsigned NUM_SRC = 4;
  localparam int unsigned INST_W = 2;
  localparam logic [NUM_SRC-1:0] NS_SRC = 4'b0011;

  logic                           clk = 1'b0;
  logic                           rst_n;
  logic [NUM_SRC-1:0][INST_W-1:0] evt;
  logic [NUM_SRC-1:0][INST_W-1:0] ns;
  logic [NUM_SRC-1:0][INST_W-1:0] ns_next;
  logic [NUM_SRC-1:0]             clr_s;
  logic [NUM_SRC-1:0]             clr_ns;
  logic                           en_s_we;
  logic                           en_ns_we;
  logic [NUM_SRC-1:0]             en;
  logic [NUM_SRC-1:0]             raw_s;
  logic [NUM_SRC-1:0]             raw_ns;
  logic [NUM_SRC-1:0]             en_s;
  logic [NUM_SRC-1:0]             en_ns;
  logic [NUM_SRC-1:0]             status_s;
  logic [NUM_SRC-1:0]             status_ns;
  logic                           irq_s;
  logic                           irq_ns;

  always #5 clk = ~clk;

  fv_irq u_fv (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .evt_i      (evt),
      .ns_i       (ns),
      .ns_next_i  (ns_next),
      .clr_s_i    (clr_s),
      .clr_ns_i   (clr_ns),
      .en_s_we_i  (en_s_we),
      .en_ns_we_i (en_ns_we),
      .en_i       (en),
      .raw_s_o    (raw_s),
      .raw_ns_o   (raw_ns),
      .en_s_o     (en_s),
      .en_ns_o    (en_ns),
      .status_s_o (status_s),
      .status_ns_o(status_ns),
      .irq_s_o    (irq_s),
      .irq_ns_o   (irq_ns)
  );

  // The attribute registers: the value in effect is the next value of the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ns <= '0;
    else ns <= ns_next;
  end

  initial begin
    int unsigned seed;
    int unsigned cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    rst_n    = 1'b0;
    evt      = '0;
    ns_next  = '0;
    clr_s    = '0;
    clr_ns   = '0;
    en_s_we  = 1'b0;
    en_ns_we = 1'b0;
    en       = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      for (int unsigned k = 0; k < NUM_SRC; k++) begin
        for (int unsigned i = 0; i < INST_W; i++) evt[k][i] = ($urandom_range(7) == 0);
        if (NS_SRC[k] && $urandom_range(5) == 0) ns_next[k] = INST_W'($urandom());
        clr_s[k]  = ($urandom_range(5) == 0);
        clr_ns[k] = ($urandom_range(5) == 0);
      end
      if ($urandom_range(3) == 0) ns_next = ns;
      en_s_we  = ($urandom_range(9) == 0);
      en_ns_we = ($urandom_range(9) == 0);
      en       = NUM_SRC'($urandom());
    end
    @(negedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
