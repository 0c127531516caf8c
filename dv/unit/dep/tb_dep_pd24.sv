// Dependency matrix bench, 24 domains (Phone).
module tb_dep_pd24;
  tb_dep_bench #(.NUM_PD(24)) u_bench ();
endmodule
