// Q-Channel combiner bench: 24 ports, ports 2, 10 and 18 present (a Phone bridge).
module tb_qch_p24m3;
  tb_qch_bench #(
      .NUM_PORT (24),
      .PORT_MASK(24'h040404)
  ) u_bench ();
endmodule
