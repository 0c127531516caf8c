// Wake-up timer unit bench: arp_wkup_timer and arp_wkup_regs as the top level connects them, the
// bench interface, the clock, and the test chosen by +test=<rand|past|periodic>.
module tb_wkup_bench #(
    parameter int unsigned NUM_WKUP_CMP = 2,
    parameter int unsigned NUM_PD       = 3
);
  import arp_pkg::*;
  import wkup_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  wkup_if vif (.clk(clk));

  arp_wkup_cfg_t [NUM_WKUP_CMP-1:0] cfg;
  arp_wkup_upd_t [NUM_WKUP_CMP-1:0] upd;
  logic          [NUM_WKUP_CMP-1:0] match;
  logic          [NUM_WKUP_CMP-1:0] late;
  logic          [      NUM_PD-1:0] wake;

  arp_wkup_timer #(
      .NUM_WKUP_CMP(NUM_WKUP_CMP),
      .NUM_PD      (NUM_PD)
  ) u_timer (
      .aon_clk_i   (clk),
      .aon_rst_ni  (vif.rst_n),
      .cfg_i       (cfg),
      .upd_o       (upd),
      .ts_lo_o     (vif.ts_lo),
      .ts_hi_o     (vif.ts_hi),
      .pd_ns_i     (vif.pd_ns[NUM_PD-1:0]),
      .wkup_match_o(match),
      .late_o      (late),
      .wake_o      (wake)
  );

  arp_wkup_regs #(
      .NUM_WKUP_CMP(NUM_WKUP_CMP),
      .NUM_PD      (NUM_PD)
  ) u_regs (
      .aon_clk_i (clk),
      .aon_rst_ni(vif.rst_n),
      .sub_req_i (vif.req),
      .sub_rsp_o (vif.rsp),
      .cmp_ns_i  (vif.cmp_ns[NUM_WKUP_CMP-1:0]),
      .cfg_o     (cfg),
      .upd_i     (upd),
      .ts_lo_i   (vif.ts_lo),
      .ts_hi_i   (vif.ts_hi),
      .match_i   (match),
      .late_i    (late)
  );

  assign vif.match = MAX_WKUP_CMP'(match);
  assign vif.late  = MAX_WKUP_CMP'(late);
  assign vif.wake  = MAX_PD'(wake);
  always_comb begin
    vif.cfg = '0;
    for (int unsigned j = 0; j < NUM_WKUP_CMP; j++) vif.cfg[j] = cfg[j];
  end

  // The timestamp jump of the tests: the counter flops are forced to a value just below a carry
  // of the low half (2^32 cycles cannot be simulated), then released; they count on from there.
  // The timer's own checks that the timestamp moves by one are off across the jump's edge.
  task automatic jump(logic [63:0] t);
    $assertoff(0, u_timer);
    force u_timer.lo_q = t[31:0];
    force u_timer.hi_q = t[63:32];
    force u_timer.c_q = 1'b0;
    force u_timer.lo_p_q = t[31:0] - 1'b1;
    #1;
    release u_timer.lo_q;
    release u_timer.hi_q;
    release u_timer.c_q;
    release u_timer.lo_p_q;
    @(posedge clk);
    #1;
    $asserton(0, u_timer);
  endtask

  initial begin
    string       tname;
    wkup_test    t;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", tname)) tname = "rand";
    t = new(vif, NUM_WKUP_CMP, NUM_PD, tname);
    $display("tb_wkup_bench NUM_WKUP_CMP=%0d NUM_PD=%0d test %s seed %0d", NUM_WKUP_CMP, NUM_PD,
             tname, seed);
    t.run();
  end

  // The jump request of the test, served here (the flops are the bench's to force)
  initial begin
    vif.jump_done = 1'b0;
    @(posedge vif.jump_req);
    fork
      jump(vif.jump_to);
      begin
        #2;
        vif.jump_done = 1'b1;
      end
    join
  end
endmodule
