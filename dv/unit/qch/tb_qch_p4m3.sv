// Q-Channel combiner bench: 4 ports, ports 0, 1 and 3 present.
module tb_qch_p4m3;
  tb_qch_bench #(
      .NUM_PORT (4),
      .PORT_MASK(4'b1011)
  ) u_bench ();
endmodule
