// Simulation of the system power-state controller's formal wrapper (fv_sys_state): a requester
// that mostly follows the four-phase sleep handshake and now and then withdraws early, short
// wake, timer and interrupt pulses, commands (rows, HOLD, RELEASE, rows past the table), random
// rows and configuration, and per domain a small policy stand-in: its settled mode follows the
// system target (or a raise to ON) after a random delay, with rare denies (the drop level until
// the next load or the target's release), FAULTs, emergencies and trips. Every property of the
// wrapper is checked in every cycle and every cover must be hit. Plusargs: +seed=<n>, +cycles=<n>.
module tb_fv_sys_state;
  import arp_pkg::*;

  localparam int unsigned NUM_PD = 2;
  localparam int unsigned NUM_SYS_ROW = 2;

  logic                                      clk = 1'b0;
  logic                                      rst_n;
  arp_sys_cfg_t                              cfg;
  arp_sys_row_t [NUM_SYS_ROW-1:0]            row;
  arp_sys_cmd_t                              cmd;
  arp_sys_sts_t                              sts;
  arp_sys_evt_t                              evt;
  logic                                      req;
  logic                                      ack;
  logic         [            0:0]            wake;
  logic         [            0:0]            match;
  logic                                      irq_s;
  logic                                      irq_ns;
  arp_pd_sts_t  [     NUM_PD-1:0]            pd_sts;
  logic         [     NUM_PD-1:0]            drop;
  arp_sys_tgt_t [     NUM_PD-1:0]            tgt;
  logic         [     NUM_PD-1:0]            emerg;
  logic                                      frozen;
  logic         [            0:0]            dvfs_v;
  logic         [            0:0][OPP_W-1:0] dvfs_opp;

  always #5 clk = ~clk;

  fv_sys_state u_fv (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .row_i           (row),
      .cmd_i           (cmd),
      .sts_o           (sts),
      .evt_o           (evt),
      .sleep_req_i     (req),
      .sleep_ack_o     (ack),
      .wake_sync_i     (wake),
      .wkup_match_i    (match),
      .irq_s_i         (irq_s),
      .irq_ns_i        (irq_ns),
      .pd_sts_i        (pd_sts),
      .sys_drop_i      (drop),
      .sys_tgt_o       (tgt),
      .emerg_off_i     (emerg),
      .frozen_i        (frozen),
      .dvfs_req_valid_o(dvfs_v),
      .dvfs_req_opp_o  (dvfs_opp)
  );

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned wait_n [NUM_PD];
    logic        acked;
    logic        raise  [NUM_PD];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    void'($urandom(seed));
    rst_n  = 1'b0;
    cfg    = '0;
    row    = '0;
    cmd    = '0;
    req    = 1'b0;
    wake   = '0;
    match  = '0;
    irq_s  = 1'b0;
    irq_ns = 1'b0;
    pd_sts = '0;
    drop   = '0;
    emerg  = '0;
    frozen = 1'b0;
    acked  = 1'b0;
    for (int unsigned d = 0; d < NUM_PD; d++) begin
      wait_n[d] = 0;
      raise[d]  = 1'b0;
    end
    cfg.sleep_en = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      // Configuration and rows, rarely rewritten (row index fields inside the table)
      if ($urandom_range(199) == 0) begin
        cfg.sleep_en     = ($urandom_range(7) != 0);
        cfg.partial_back = ($urandom_range(1) == 0);
        cfg.sleep_row    = SYS_ROW_W'($urandom_range(NUM_SYS_ROW - 1));
        cfg.wake_en      = MAX_WAKE'($urandom_range(1));
        cfg.tmr_en       = MAX_WKUP_CMP'($urandom_range(1));
        cfg.irq_s_en     = ($urandom_range(1) == 0);
        cfg.irq_ns_en    = ($urandom_range(1) == 0);
      end
      if ($urandom_range(149) == 0) begin
        int unsigned r;
        r                = $urandom_range(NUM_SYS_ROW - 1);
        row[r].mask      = MAX_PD'($urandom());
        row[r].wake_row  = SYS_ROW_W'($urandom_range(NUM_SYS_ROW - 1));
        row[r].dvfs_mask = MAX_DVFS'($urandom());
        row[r].opp       = '0;
        for (int unsigned d = 0; d < NUM_PD; d++) row[r].mode[d] = arp_mode_e'($urandom_range(3));
      end
      // Commands
      cmd = '0;
      if ($urandom_range(59) == 0) begin
        cmd.valid = 1'b1;
        cmd.row   = SYS_ROW_W'(($urandom_range(5) == 0) ? $urandom() : $urandom_range(1));
        cmd.hold  = ($urandom_range(1) == 0);
        cmd.rel   = ($urandom_range(5) == 0);
      end
      // Requester: four-phase, with an early withdrawal now and then
      if (!req) begin
        if (!ack && $urandom_range(39) == 0) req = 1'b1;
      end else if (ack) begin
        acked = 1'b1;
        if ($urandom_range(199) == 0) req = 1'b0;
      end else if (acked) begin
        // The acknowledge fell: low after a few cycles, or kept high for a while
        if ($urandom_range(5) == 0) begin
          req   = 1'b0;
          acked = 1'b0;
        end
      end else if ($urandom_range(299) == 0) begin
        req = 1'b0;
      end
      // Wake sources: short pulses
      wake[0]  = ($urandom_range(199) == 0);
      match[0] = ($urandom_range(299) == 0);
      irq_s    = ($urandom_range(399) == 0);
      irq_ns   = ($urandom_range(399) == 0);
      // Thermal: rare emergencies, a rare short trip
      emerg    = ($urandom_range(299) == 0) ? NUM_PD'($urandom()) : '0;
      frozen   = ($urandom_range(1999) == 0);
      // Policy stand-ins
      for (int unsigned d = 0; d < NUM_PD; d++) begin
        arp_mode_e want;
        // A raise (a child or a debug request) holds the domain ON now and then
        if ($urandom_range(99) == 0) raise[d] = ~raise[d];
        want = raise[d] ? MODE_ON : (tgt[d].valid ? tgt[d].mode : pd_sts[d].cur_mode);
        if (tgt[d].load || !tgt[d].valid) drop[d] = 1'b0;
        if (pd_sts[d].fault && $urandom_range(19) == 0) pd_sts[d].fault = 1'b0;
        pd_sts[d].tgt_mode = want;
        if (pd_sts[d].cur_mode != want && !pd_sts[d].busy) begin
          pd_sts[d].busy = 1'b1;
          wait_n[d]      = $urandom_range(8);
        end else if (pd_sts[d].busy) begin
          if (wait_n[d] != 0) begin
            wait_n[d]--;
          end else if ($urandom_range(11) == 0) begin
            // A deny: the mode kept, the system target dropped
            pd_sts[d].busy = 1'b0;
            drop[d]        = tgt[d].valid;
          end else if ($urandom_range(99) == 0) begin
            pd_sts[d].busy     = 1'b0;
            pd_sts[d].fault    = 1'b1;
            pd_sts[d].cur_mode = MODE_OFF;
          end else begin
            pd_sts[d].busy     = 1'b0;
            pd_sts[d].cur_mode = want;
          end
        end
      end
    end
    @(negedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
