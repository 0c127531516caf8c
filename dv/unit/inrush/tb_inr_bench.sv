// Inrush arbiter unit bench: one arp_inrush_arb of NUM_PD requesters, its interface, the clock,
// and the test chosen by +test=<name> (the class inr_test_<name>).
module tb_inr_bench #(
    parameter int unsigned NUM_PD = 3
);
  import arp_pkg::*;
  import inr_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  inr_if vif (.clk(clk));

  logic [NUM_PD-1:0] gnt;

  arp_inrush_arb #(
      .NUM_PD(NUM_PD)
  ) u_dut (
      .aon_clk_i   (clk),
      .aon_rst_ni  (vif.rst_n),
      .req_i       (vif.req[NUM_PD-1:0]),
      .gnt_o       (gnt),
      .lgc_weight_i(vif.lgc_weight[NUM_PD-1:0]),
      .ram_weight_i(vif.ram_weight[NUM_PD-1:0]),
      .lat_crit_i  (vif.lat_crit[NUM_PD-1:0]),
      .budget_i    (vif.budget),
      .age_i       (vif.age),
      .in_use_o    (vif.in_use),
      .cfg_err_o   (vif.cfg_err)
  );

  assign vif.gnt = MAX_PD'(gnt);

  initial begin
    string        tname;
    inr_test_base t;
    int unsigned  seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", tname)) tname = "rand";
    case (tname)
      "rand": begin
        inr_test_rand x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "heavy": begin
        inr_test_heavy x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "overbudget": begin
        inr_test_overbudget x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "wchange": begin
        inr_test_wchange x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "budget": begin
        inr_test_budget x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "age": begin
        inr_test_age x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "age0": begin
        inr_test_age0 x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "second": begin
        inr_test_second x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "multi": begin
        inr_test_multi x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "prefix": begin
        inr_test_prefix x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "agedmulti": begin
        inr_test_agedmulti x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "obmulti": begin
        inr_test_obmulti x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "critmulti": begin
        inr_test_critmulti x;
        x = new(vif, NUM_PD);
        t = x;
      end
      "relmulti": begin
        inr_test_relmulti x;
        x = new(vif, NUM_PD);
        t = x;
      end
      default: $fatal(1, "unknown +test=%s", tname);
    endcase
    $display("tb_inr_bench NUM_PD=%0d test %s seed %0d", NUM_PD, t.name(), seed);
    t.run();
  end
endmodule
