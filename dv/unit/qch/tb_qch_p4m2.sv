// Q-Channel combiner bench: 4 ports, ports 0 and 2 present.
module tb_qch_p4m2;
  tb_qch_bench #(
      .NUM_PORT (4),
      .PORT_MASK(4'b0101)
  ) u_bench ();
endmodule
