// Unit test of arp_clk_gen with NUM_SRC 3 and 9 (see tb_cg_test). Plusargs: +seed=<n>,
// +bench=n3 or +bench=n9 to run one instance only (default both). A simulated-time watchdog
// ends a hung test; every change also has a cycle bound in the aon-side driver.
module tb_clk_gen;
  import tb_util_pkg::*;

  logic  start;
  logic  en_n3;
  logic  en_n9;
  logic  done_n3;
  logic  done_n9;
  string bench;

  tb_cg_bench #(
      .NUM_SRC(3),
      .N_OPS  (60),
      .NAME   ("clk_gen_n3")
  ) u_n3 (
      .start_i  (start),
      .enabled_i(en_n3),
      .done_o   (done_n3)
  );

  tb_cg_bench #(
      .NUM_SRC(9),
      .N_OPS  (60),
      .NAME   ("clk_gen_n9")
  ) u_n9 (
      .start_i  (start),
      .enabled_i(en_n9),
      .done_o   (done_n9)
  );

  initial begin
    int unsigned seed;
    start = 1'b0;
    seed  = seed_from_plusarg();
    if (!$value$plusargs("bench=%s", bench)) bench = "all";
    en_n3 = (bench == "all" || bench == "n3");
    en_n9 = (bench == "all" || bench == "n9");
    if (!en_n3 && !en_n9) $fatal(1, "tb_clk_gen: unknown +bench=%s", bench);
    $display("tb_clk_gen: seed %0d, bench %s", seed, bench);
    start = 1'b1;
    #1ns;  // every bench has cleared its done flag
    wait (done_n3 && done_n9);
    finish_test("tb_clk_gen");
  end

  initial begin
    #20ms;
    $fatal(1, "tb_clk_gen: watchdog: simulation time limit reached");
  end
endmodule
