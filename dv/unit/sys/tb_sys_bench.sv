// System power-state controller unit bench: one arp_sys_state, a behavioural policy unit per
// power domain, the clock, and the test chosen by +test=<rand|sleep|partial>.
module tb_sys_bench #(
    parameter int unsigned NUM_PD       = 3,
    parameter int unsigned NUM_DVFS     = 1,
    parameter int unsigned NUM_OPP      = 4,
    parameter int unsigned NUM_WAKE     = 4,
    parameter int unsigned NUM_WKUP_CMP = 2,
    parameter int unsigned NUM_SYS_ROW  = 4
);
  import arp_pkg::*;
  import sys_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  sys_if vif (.clk(clk));

  arp_sys_tgt_t [  NUM_PD-1:0]            tgt;
  arp_pd_sts_t  [  NUM_PD-1:0]            pd_sts;
  logic         [  NUM_PD-1:0]            drop;
  logic         [NUM_DVFS-1:0]            dvfs_v;
  logic         [NUM_DVFS-1:0][OPP_W-1:0] dvfs_opp;

  initial begin
    vif.num_pd   = NUM_PD;
    vif.num_dvfs = NUM_DVFS;
    vif.num_opp  = NUM_OPP;
    vif.num_wake = NUM_WAKE;
    vif.num_cmp  = NUM_WKUP_CMP;
    vif.num_row  = NUM_SYS_ROW;
  end

  arp_sys_state #(
      .NUM_PD      (NUM_PD),
      .NUM_DVFS    (NUM_DVFS),
      .NUM_OPP     (NUM_OPP),
      .NUM_WAKE    (NUM_WAKE),
      .NUM_WKUP_CMP(NUM_WKUP_CMP),
      .NUM_SYS_ROW (NUM_SYS_ROW)
  ) u_dut (
      .aon_clk_i       (clk),
      .aon_rst_ni      (vif.rst_n),
      .cfg_i           (vif.cfg),
      .row_i           (vif.row[NUM_SYS_ROW-1:0]),
      .cmd_i           (vif.cmd),
      .sts_o           (vif.sts),
      .evt_o           (vif.evt),
      .sleep_req_i     (vif.sleep_req),
      .sleep_ack_o     (vif.sleep_ack),
      .wake_sync_i     (vif.wake[NUM_WAKE-1:0]),
      .wkup_match_i    (vif.wkup[NUM_WKUP_CMP-1:0]),
      .irq_s_i         (vif.irq_s),
      .irq_ns_i        (vif.irq_ns),
      .pd_sts_i        (pd_sts),
      .sys_drop_i      (drop),
      .sys_tgt_o       (tgt),
      .emerg_off_i     (vif.emerg[NUM_PD-1:0]),
      .frozen_i        (vif.frozen),
      .dvfs_req_valid_o(dvfs_v),
      .dvfs_req_opp_o  (dvfs_opp)
  );

  for (genvar d = 0; d < NUM_PD; d++) begin : g_pd
    sys_pd_beh u_pd (
        .clk_i  (clk),
        .rst_ni (vif.rst_n),
        .tgt_i  (tgt[d]),
        .raise_i(vif.b_raise[d]),
        .deny_i (vif.b_deny[d]),
        .fault_i(vif.b_fault[d]),
        .fclr_i (vif.b_fclr[d]),
        .dly_i  (vif.b_dly[d]),
        .sts_o  (pd_sts[d]),
        .drop_o (drop[d])
    );
  end

  always_comb begin
    vif.tgt      = '0;
    vif.pd_sts   = '0;
    vif.drop     = '0;
    vif.dvfs_v   = '0;
    vif.dvfs_opp = '0;
    for (int d = 0; d < NUM_PD; d++) begin
      vif.tgt[d]    = tgt[d];
      vif.pd_sts[d] = pd_sts[d];
      vif.drop[d]   = drop[d];
    end
    for (int k = 0; k < NUM_DVFS; k++) begin
      vif.dvfs_v[k]   = dvfs_v[k];
      vif.dvfs_opp[k] = dvfs_opp[k];
    end
  end

  initial begin
    string        tname;
    sys_test_base t;
    int unsigned  seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", tname)) tname = "rand";
    case (tname)
      "rand": begin
        sys_test_rand x;
        x = new(vif);
        t = x;
      end
      "sleep": begin
        sys_test_sleep x;
        x = new(vif);
        t = x;
      end
      "partial": begin
        sys_test_partial x;
        x = new(vif);
        t = x;
      end
      default: $fatal(1, "unknown +test=%s", tname);
    endcase
    $display("tb_sys_bench NUM_PD=%0d rows %0d test %s seed %0d", NUM_PD, NUM_SYS_ROW, tname, seed);
    t.run();
    if (t.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", t.errors);
    end
    $finish;
  end
endmodule
