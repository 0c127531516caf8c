// Q-Channel combiner bench: 4 ports, all present.
module tb_qch_p4m4;
  tb_qch_bench #(
      .NUM_PORT (4),
      .PORT_MASK(4'b1111)
  ) u_bench ();
endmodule
