// Dependency matrix unit bench: one arp_dep_matrix of NUM_PD domains, its interface, the clock,
// and the test chosen by +test=<rand|cycle|b2b|reset>.
module tb_dep_bench #(
    parameter int unsigned NUM_PD = 3
);
  import arp_pkg::*;
  import dep_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  dep_if vif (.clk(clk));

  logic [NUM_PD-1:0][NUM_PD-1:0] row;
  logic [NUM_PD-1:0]             raise;
  logic [NUM_PD-1:0]             parents_ready;
  logic [NUM_PD-1:0]             children_clear;

  arp_dep_matrix #(
      .NUM_PD(NUM_PD)
  ) u_dut (
      .aon_clk_i       (clk),
      .aon_rst_ni      (vif.rst_n),
      .wr_i            (vif.wr),
      .wr_ready_o      (vif.wr_ready),
      .rsp_o           (vif.rsp),
      .row_o           (row),
      .busy_o          (vif.busy),
      .need_on_i       (vif.need_on[NUM_PD-1:0]),
      .is_on_i         (vif.is_on[NUM_PD-1:0]),
      .raise_o         (raise),
      .parents_ready_o (parents_ready),
      .children_clear_o(children_clear)
  );

  always_comb begin
    vif.row            = '0;
    vif.raise          = '0;
    vif.parents_ready  = '0;
    vif.children_clear = '0;
    for (int i = 0; i < NUM_PD; i++) begin
      vif.row[i]            = 32'(row[i]);
      vif.raise[i]          = raise[i];
      vif.parents_ready[i]  = parents_ready[i];
      vif.children_clear[i] = children_clear[i];
    end
  end

  initial begin
    string        tname;
    dep_test_base t;
    int unsigned  seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", tname)) tname = "rand";
    case (tname)
      "rand": begin
        dep_test_rand x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "cycle": begin
        dep_test_cycle x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "b2b": begin
        dep_test_b2b x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "reset": begin
        dep_test_reset x;
        x = new(vif, NUM_PD);
        t = x;
      end
      default: $fatal(1, "unknown +test=%s", tname);
    endcase
    $display("tb_dep_bench NUM_PD=%0d test %s seed %0d", NUM_PD, t.name(), seed);
    t.run();
  end
endmodule
