// System controller bench, Bring-up sizes: 3 domains, 1 DVFS domain of 4 points, 4 wake inputs,
// 2 timer comparators, 4 rows.
module tb_sys_pd3;
  tb_sys_bench #(
      .NUM_PD      (3),
      .NUM_DVFS    (1),
      .NUM_OPP     (4),
      .NUM_WAKE    (4),
      .NUM_WKUP_CMP(2),
      .NUM_SYS_ROW (4)
  ) u_bench ();
endmodule
