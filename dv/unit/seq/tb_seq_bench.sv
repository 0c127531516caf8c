// Switch sequencer unit bench: one arp_pd_seq with NUM_LGC_SEG / NUM_RAM_SEG segments, its
// interface, the clock, and the test chosen by +test=<pairs|rand|deny|timeout|grantwait|reset|
// notimeout|clrclk>.
module tb_seq_bench #(
    parameter int unsigned NUM_LGC_SEG = 2,
    parameter int unsigned NUM_RAM_SEG = 1
);
  import arp_pkg::*;
  import seq_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  seq_if vif (.clk(clk));

  logic [NUM_LGC_SEG-1:0] lgc_seg_en;
  logic [NUM_RAM_SEG-1:0] ram_seg_en;

  arp_pd_seq #(
      .NUM_LGC_SEG(NUM_LGC_SEG),
      .NUM_RAM_SEG(NUM_RAM_SEG)
  ) u_dut (
      .aon_clk_i    (clk),
      .aon_rst_ni   (vif.rst_n),
      .req_i        (vif.req),
      .rsp_o        (vif.rsp),
      .fault_clr_i  (vif.fault_clr),
      .dly_i        (vif.dly),
      .dly_tick_i   (vif.dly_tick),
      .ack_timeout_i(vif.ack_timeout),
      .arb_req_o    (vif.arb_req),
      .arb_gnt_i    (vif.arb_gnt),
      .clk_req_o    (vif.clk_req),
      .clk_rsp_i    (vif.clk_rsp),
      .rst_req_o    (vif.rst_req),
      .rst_ack_i    (vif.rst_ack),
      .lgcpwrn_o    (vif.lgcpwrn),
      .lgcretn_o    (vif.lgcretn),
      .rampwrn_o    (vif.rampwrn),
      .ramretn_o    (vif.ramretn),
      .lgc_seg_en_o (lgc_seg_en),
      .lgc_seg_ack_i(vif.lgc_seg_ack[NUM_LGC_SEG-1:0]),
      .ram_seg_en_o (ram_seg_en),
      .ram_seg_ack_i(vif.ram_seg_ack[NUM_RAM_SEG-1:0]),
      .iso_en_o     (vif.iso_en),
      .ret_save_o   (vif.ret_save),
      .ret_restore_o(vif.ret_restore)
  );

  assign vif.lgc_seg_en = MAX_SEG'(lgc_seg_en);
  assign vif.ram_seg_en = MAX_SEG'(ram_seg_en);

  initial begin
    string        tname;
    seq_test_base t;
    int unsigned  seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", tname)) tname = "pairs";
    case (tname)
      "pairs": begin
        seq_test_pairs x;
        x = new(vif, NUM_LGC_SEG, NUM_RAM_SEG);
        t = x;
      end
      "rand": begin
        seq_test_rand x;
        x = new(vif, NUM_LGC_SEG, NUM_RAM_SEG);
        t = x;
      end
      "deny": begin
        seq_test_deny x;
        x = new(vif, NUM_LGC_SEG, NUM_RAM_SEG);
        t = x;
      end
      "timeout": begin
        seq_test_timeout x;
        x = new(vif, NUM_LGC_SEG, NUM_RAM_SEG);
        t = x;
      end
      "grantwait": begin
        seq_test_grantwait x;
        x = new(vif, NUM_LGC_SEG, NUM_RAM_SEG);
        t = x;
      end
      "reset": begin
        seq_test_reset x;
        x = new(vif, NUM_LGC_SEG, NUM_RAM_SEG);
        t = x;
      end
      "notimeout": begin
        seq_test_notimeout x;
        x = new(vif, NUM_LGC_SEG, NUM_RAM_SEG);
        t = x;
      end
      "clrclk": begin
        seq_test_clrclk x;
        x = new(vif, NUM_LGC_SEG, NUM_RAM_SEG);
        t = x;
      end
      default: $fatal(1, "unknown +test=%s", tname);
    endcase
    $display("tb_seq_bench %0d logic / %0d RAM segments, test %s seed %0d, prescale %0d",
             NUM_LGC_SEG, NUM_RAM_SEG, t.name(), seed, t.prescale);
    t.run();
  end
endmodule
