// System controller bench, Phone sizes: 24 domains, 4 DVFS domains of 16 points, 32 wake inputs,
// 4 timer comparators, 8 rows.
module tb_sys_pd24;
  tb_sys_bench #(
      .NUM_PD      (24),
      .NUM_DVFS    (4),
      .NUM_OPP     (16),
      .NUM_WAKE    (32),
      .NUM_WKUP_CMP(4),
      .NUM_SYS_ROW (8)
  ) u_bench ();
endmodule
