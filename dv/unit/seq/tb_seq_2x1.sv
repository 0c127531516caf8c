// Switch sequencer bench, 2 logic and 1 RAM segment (Bring-up).
module tb_seq_2x1;
  tb_seq_bench #(
      .NUM_LGC_SEG(2),
      .NUM_RAM_SEG(1)
  ) u_bench ();
endmodule
