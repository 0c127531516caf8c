// Wake-up timer bench: 4 comparators, 24 power domains.
module tb_wkup_c4;
  tb_wkup_bench #(
      .NUM_WKUP_CMP(4),
      .NUM_PD      (24)
  ) u_bench ();
endmodule
