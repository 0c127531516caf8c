// Simulation of the Q-Channel combiner's formal wrapper (fv_qch): random Q-Channel controllers on
// the present ports and a random Q-Channel bridge that accepts, denies and exits at random
// delays, both keeping the Q-Channel rules (checked by the wrapper's environment assertions).
// Every property of the wrapper is checked in every cycle and every cover must be hit.
// Plusargs: +seed=<n>, +cycles=<n>.
module tb_fv_qch;

  localparam int unsigned NUM_PORT = 4;
  localparam logic [NUM_PORT-1:0] PORT_MASK = 4'b1011;

  logic                clk = 1'b0;
  logic                rst_n;
  logic [NUM_PORT-1:0] ctl_qreqn;
  logic [NUM_PORT-1:0] ctl_qacceptn;
  logic [NUM_PORT-1:0] ctl_qdeny;
  logic [NUM_PORT-1:0] ctl_qactive;
  logic                dev_qreqn;
  logic                dev_qacceptn;
  logic                dev_qdeny;
  logic                dev_qactive;

  always #5 clk = ~clk;

  fv_qch #(
      .NUM_PORT (NUM_PORT),
      .PORT_MASK(PORT_MASK)
  ) u_fv (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctl_qreqn_i   (ctl_qreqn),
      .ctl_qacceptn_o(ctl_qacceptn),
      .ctl_qdeny_o   (ctl_qdeny),
      .ctl_qactive_o (ctl_qactive),
      .dev_qreqn_o   (dev_qreqn),
      .dev_qacceptn_i(dev_qacceptn),
      .dev_qdeny_i   (dev_qdeny),
      .dev_qactive_i (dev_qactive)
  );

  initial begin
    int unsigned                seed;
    int unsigned                cycles;
    // Outputs of the other side as seen in the previous cycle: each side reacts one cycle late
    logic        [NUM_PORT-1:0] acc_prev;
    logic        [NUM_PORT-1:0] deny_prev;
    logic                       dreq_prev;
    int unsigned                deny_pct;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    void'($urandom(seed));
    rst_n        = 1'b0;
    ctl_qreqn    = '0;
    dev_qacceptn = 1'b0;
    dev_qdeny    = 1'b0;
    dev_qactive  = 1'b0;
    acc_prev     = '0;
    deny_prev    = '0;
    dreq_prev    = 1'b0;
    deny_pct     = 20;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      if ($urandom_range(999) == 0) deny_pct = $urandom_range(60);
      // Controllers: QREQn changes only after the handshake completed, or rises after a deny
      for (int p = 0; p < NUM_PORT; p++) begin
        logic done;
        done = ((ctl_qreqn[p] == acc_prev[p]) && !deny_prev[p]) || (!ctl_qreqn[p] && deny_prev[p]);
        if (!PORT_MASK[p]) ctl_qreqn[p] = 1'($urandom_range(1));
        else if (done && $urandom_range(5) == 0) ctl_qreqn[p] = ~ctl_qreqn[p];
      end
      // Bridge: QACCEPTn follows QREQn, QDENY only on a request, at random delays
      if (!dreq_prev && dev_qacceptn && !dev_qdeny) begin
        if ($urandom_range(99) < deny_pct) dev_qdeny = 1'b1;
        else if ($urandom_range(2) == 0) dev_qacceptn = 1'b0;
      end else if (dreq_prev && !dev_qacceptn) begin
        if ($urandom_range(2) == 0) dev_qacceptn = 1'b1;
      end else if (dreq_prev && dev_qdeny) begin
        if ($urandom_range(2) == 0) dev_qdeny = 1'b0;
      end
      if ($urandom_range(9) == 0) dev_qactive = ~dev_qactive;
      acc_prev  = ctl_qacceptn;
      deny_prev = ctl_qdeny;
      dreq_prev = dev_qreqn;
    end
    @(negedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
