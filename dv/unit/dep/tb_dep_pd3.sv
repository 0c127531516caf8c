// Dependency matrix bench, 3 domains (Bring-up).
module tb_dep_pd3;
  tb_dep_bench #(.NUM_PD(3)) u_bench ();
endmodule
