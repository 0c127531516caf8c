// Simulation of the wake-up timer's formal wrapper (fv_wkup_timer): comparators programmed near
// the timestamp, in the past and ahead, one-shot and periodic with short intervals, random masks
// and attributes; the bench applies the unit's update port to the comparator registers as the
// register file does, and rewrites registers at random. Every property of the wrapper is checked
// in every cycle and every cover must be hit. Plusargs: +seed=<n>, +cycles=<n>.
module tb_fv_wkup_timer;
  import arp_pkg::*;

  localparam int unsigned NUM_WKUP_CMP = 2;
  localparam int unsigned NUM_PD = 3;

  logic                             clk = 1'b0;
  logic                             rst_n;
  arp_wkup_cfg_t [NUM_WKUP_CMP-1:0] cfg;
  logic          [      NUM_PD-1:0] pd_ns;
  arp_wkup_upd_t [NUM_WKUP_CMP-1:0] upd;
  logic          [ WKUP_HALF_W-1:0] ts_lo;
  logic          [ WKUP_HALF_W-1:0] ts_hi;
  logic          [NUM_WKUP_CMP-1:0] match;
  logic          [NUM_WKUP_CMP-1:0] late;
  logic          [      NUM_PD-1:0] wake;

  always #5 clk = ~clk;

  fv_wkup_timer #(
      .NUM_WKUP_CMP(NUM_WKUP_CMP),
      .NUM_PD      (NUM_PD)
  ) u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .pd_ns_i     (pd_ns),
      .upd_o       (upd),
      .ts_lo_o     (ts_lo),
      .ts_hi_o     (ts_hi),
      .wkup_match_o(match),
      .late_o      (late),
      .wake_o      (wake)
  );

  // The register file's hardware update, taken at the clock edge
  arp_wkup_upd_t [NUM_WKUP_CMP-1:0] upd_q;

  always @(posedge clk) upd_q <= upd;

  initial begin
    int unsigned                 seed;
    int unsigned                 cycles;
    logic        [WKUP_TS_W-1:0] ts;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    rst_n = 1'b0;
    cfg   = '0;
    pd_ns = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      ts = {ts_hi, ts_lo};
      if ($urandom_range(499) == 0) begin
        // A reset now and then: the timestamp restarts from zero
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        cfg   = '0;
        continue;
      end
      for (int unsigned j = 0; j < NUM_WKUP_CMP; j++) begin
        if (upd_q[j].en_clr) cfg[j].en = 1'b0;
        if (upd_q[j].adv) cfg[j].val = upd_q[j].val;
        if ($urandom_range(15) == 0) begin
          cfg[j].en = ($urandom_range(3) != 0);
          cfg[j].periodic = ($urandom_range(1) == 0);
          cfg[j].ival = ($urandom_range(7) == 0) ? WKUP_IVAL_W'($urandom()) :
              WKUP_IVAL_W'($urandom_range(4));
        end
        if ($urandom_range(11) == 0) begin
          unique case ($urandom_range(
              3
          ))
            0:       cfg[j].val = ts + WKUP_TS_W'($urandom_range(12));
            1:       cfg[j].val = ts - WKUP_TS_W'($urandom_range(12));
            2:       cfg[j].val = {$urandom(), $urandom()};
            default: cfg[j].val = ts + WKUP_TS_W'($urandom_range(1, 2));
          endcase
        end
        if ($urandom_range(9) == 0) cfg[j].mask = MAX_PD'($urandom());
        if ($urandom_range(19) == 0) cfg[j].ns = ~cfg[j].ns;
      end
      if ($urandom_range(9) == 0) pd_ns = NUM_PD'($urandom());
    end
    @(negedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
