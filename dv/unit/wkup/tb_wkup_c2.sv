// Wake-up timer bench: 2 comparators, 3 power domains.
module tb_wkup_c2;
  tb_wkup_bench #(
      .NUM_WKUP_CMP(2),
      .NUM_PD      (3)
  ) u_bench ();
endmodule
