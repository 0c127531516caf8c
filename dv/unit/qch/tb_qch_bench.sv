// Q-Channel combiner unit bench: one arp_qch_combiner of NUM_PORT controller ports of which those
// in PORT_MASK are present, its interface, the clock, and the test chosen by
// +test=<rand|deny|overlap>.
module tb_qch_bench #(
    parameter int unsigned                NUM_PORT  = 4,
    parameter logic        [NUM_PORT-1:0] PORT_MASK = '1
);
  import arp_pkg::*;
  import qch_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  qch_if vif (.clk(clk));

  logic [NUM_PORT-1:0] qacceptn;
  logic [NUM_PORT-1:0] qdeny;
  logic [NUM_PORT-1:0] qactive;

  arp_qch_combiner #(
      .NUM_PORT (NUM_PORT),
      .PORT_MASK(PORT_MASK)
  ) u_dut (
      .aon_clk_i     (clk),
      .aon_rst_ni    (vif.rst_n),
      .ctl_qreqn_i   (vif.ctl_qreqn[NUM_PORT-1:0]),
      .ctl_qacceptn_o(qacceptn),
      .ctl_qdeny_o   (qdeny),
      .ctl_qactive_o (qactive),
      .dev_qreqn_o   (vif.dev_qreqn),
      .dev_qacceptn_i(vif.dev_qacceptn),
      .dev_qdeny_i   (vif.dev_qdeny),
      .dev_qactive_i (vif.dev_qactive)
  );

  assign vif.ctl_qacceptn = MAX_PD'(qacceptn);
  assign vif.ctl_qdeny    = MAX_PD'(qdeny);
  assign vif.ctl_qactive  = MAX_PD'(qactive);

  initial begin
    string        tname;
    qch_test_base t;
    int unsigned  seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", tname)) tname = "rand";
    case (tname)
      "rand": begin
        qch_test_rand x;
        x = new(vif, NUM_PORT, 32'(PORT_MASK));
        t = x;
      end
      "deny": begin
        qch_test_deny x;
        x = new(vif, NUM_PORT, 32'(PORT_MASK));
        t = x;
      end
      "overlap": begin
        qch_test_overlap x;
        x = new(vif, NUM_PORT, 32'(PORT_MASK));
        t = x;
      end
      default: $fatal(1, "unknown +test=%s", tname);
    endcase
    $display("tb_qch_bench NUM_PORT=%0d PORT_MASK=%0h test %s seed %0d", NUM_PORT, PORT_MASK,
             t.name(), seed);
    t.run();
  end
endmodule
