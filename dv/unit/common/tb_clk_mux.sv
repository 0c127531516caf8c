// Unit test of arp_clk_mux with NUM_SRC 2 and 9 (see tb_mux_test). Plusargs: +seed=<n>,
// +bench=n2 or +bench=n9 to run one instance only (default both). A simulated-time watchdog
// ends a hung test.
module tb_clk_mux;
  import tb_util_pkg::*;

  logic  start;
  logic  en_n2;
  logic  en_n9;
  logic  done_n2;
  logic  done_n9;
  string bench;

  tb_mux_bench #(
      .NUM_SRC (2),
      .N_SWITCH(80),
      .NAME    ("mux_n2")
  ) u_n2 (
      .start_i  (start),
      .enabled_i(en_n2),
      .done_o   (done_n2)
  );

  tb_mux_bench #(
      .NUM_SRC (9),
      .N_SWITCH(80),
      .NAME    ("mux_n9")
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
    en_n2 = (bench == "all" || bench == "n2");
    en_n9 = (bench == "all" || bench == "n9");
    if (!en_n2 && !en_n9) $fatal(1, "tb_clk_mux: unknown +bench=%s", bench);
    $display("tb_clk_mux: seed %0d, bench %s", seed, bench);
    start = 1'b1;
    #1ns;  // every bench has cleared its done flag
    wait (done_n2 && done_n9);
    finish_test("tb_clk_mux");
  end

  initial begin
    #20ms;
    $fatal(1, "tb_clk_mux: watchdog: simulation time limit reached");
  end
endmodule
