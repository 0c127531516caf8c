// Inrush arbiter bench, 24 requesters (Phone).
module tb_inr_pd24;
  tb_inr_bench #(.NUM_PD(24)) u_bench ();
endmodule
