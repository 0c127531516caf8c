// Switch sequencer bench, 4 logic and 2 RAM segments (Phone).
module tb_seq_4x2;
  tb_seq_bench #(
      .NUM_LGC_SEG(4),
      .NUM_RAM_SEG(2)
  ) u_bench ();
endmodule
