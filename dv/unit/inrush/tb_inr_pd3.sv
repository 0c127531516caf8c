// Inrush arbiter bench, 3 requesters (Bring-up).
module tb_inr_pd3;
  tb_inr_bench #(.NUM_PD(3)) u_bench ();
endmodule
