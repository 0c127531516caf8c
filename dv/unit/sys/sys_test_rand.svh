// Random test: commands (rows, holds, releases, rows past the table), a requester following the
// sleep handshake (with early withdrawals now and then), wake inputs, timer matches, interrupt
// lines, denies, FAULTs and their clears, raises, emergencies, configuration and table rewrites,
// and the trip for the last cycles; every flop is compared with the model in every cycle. The
// test fails if the stimulus did not reach sleep entries, wakes, reversals, partial moves,
// returns, completed software moves, refused commands and releases.
class sys_test_rand extends sys_test_base;
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned TRIP_AT = CYCLES - 300;

  typedef enum int {
    R_IDLE,
    R_WAIT_ACK,
    R_WAIT_FALL,
    R_LOWER
  } rq_e;
  rq_e         rq;
  int unsigned rq_wait;

  function new(virtual sys_if vif);
    super.new(vif);
  endfunction

  function bit chance(int unsigned per_mille);
    return ($urandom_range(999) < per_mille);
  endfunction

  function bit chance10k(int unsigned per_10k);
    return ($urandom_range(9999) < per_10k);
  endfunction

  // A level that is mostly low: rises with rise_10k, falls with fall_10k per cycle (out of 10000);
  // scaled by the number of such levels so that the chance that one is high stays the same
  function bit pulse(bit cur, int unsigned rise_10k, int unsigned fall_10k, int unsigned n);
    if (cur) return !chance10k(fall_10k);
    return chance10k((rise_10k + n - 1) / n);
  endfunction

  function arp_sys_row_t rand_row();
    arp_sys_row_t r;
    r = '0;
    for (int d = 0; d < m.num_pd; d++) begin
      r.mask[d] = chance(600);
      r.mode[d] = arp_mode_e'($urandom_range(3));
    end
    r.wake_row = 3'($urandom_range(m.num_row - 1));
    for (int k = 0; k < m.num_dvfs; k++) begin
      r.dvfs_mask[k] = chance(500);
      r.opp[k]       = 4'($urandom_range(15));
    end
    return r;
  endfunction

  function void rand_cfg();
    vif.cfg.sleep_en     = chance(900);
    vif.cfg.partial_back = chance(500);
    vif.cfg.sleep_row    = 3'($urandom_range(m.num_row - 1));
    vif.cfg.wake_en      = '0;
    for (int i = 0; i < m.num_wake; i++) vif.cfg.wake_en[i] = chance(500);
    vif.cfg.tmr_en = '0;
    for (int j = 0; j < m.num_cmp; j++) vif.cfg.tmr_en[j] = chance(500);
    vif.cfg.irq_s_en  = chance(300);
    vif.cfg.irq_ns_en = chance(300);
  endfunction

  // The requester: raises the request when idle, lowers it after the acknowledge fell; now and
  // then it withdraws the request early
  function void requester();
    unique case (rq)
      R_IDLE: begin
        if (!vif.sleep_ack && chance(20)) begin
          vif.sleep_req = 1'b1;
          rq            = R_WAIT_ACK;
        end
      end
      R_WAIT_ACK: begin
        if (vif.sleep_ack) rq = R_WAIT_FALL;
        else if (chance(1)) begin
          vif.sleep_req = 1'b0;
          rq            = R_IDLE;
        end
      end
      R_WAIT_FALL: begin
        if (!vif.sleep_ack) begin
          rq      = R_LOWER;
          rq_wait = $urandom_range(5);
        end else if (chance(1)) begin
          vif.sleep_req = 1'b0;
          rq            = R_LOWER;
          rq_wait       = 0;
        end
      end
      R_LOWER: begin
        if (rq_wait == 0) begin
          vif.sleep_req = 1'b0;
          if (!vif.sleep_ack) rq = R_IDLE;
        end else begin
          rq_wait--;
        end
      end
      default: rq = R_IDLE;
    endcase
  endfunction

  virtual function void stim();
    // Commands
    if (chance(15)) begin
      vif.cmd.valid = 1'b1;
      vif.cmd.rel   = chance(100);
      vif.cmd.hold  = chance(500);
      vif.cmd.row   = 3'($urandom_range((m.num_row < MAX_SYS_ROW) ? m.num_row : 7));
      if (chance(100)) vif.cmd.row = 3'($urandom_range(7));
    end
    requester();
    // Wake sources
    for (int i = 0; i < m.num_wake; i++) vif.wake[i] = pulse(vif.wake[i], 40, 500, m.num_wake);
    for (int j = 0; j < m.num_cmp; j++) vif.wkup[j] = chance10k(20 / m.num_cmp);
    vif.irq_s  = pulse(vif.irq_s, 20, 500, 1);
    vif.irq_ns = pulse(vif.irq_ns, 20, 500, 1);
    // Configuration and table
    if (chance(2)) rand_cfg();
    if (chance(3)) vif.row[$urandom_range(m.num_row-1)] = rand_row();
    // Behavioural policy units
    for (int d = 0; d < m.num_pd; d++) begin
      vif.b_dly[d]   = 8'($urandom_range(6));
      vif.b_deny[d]  = chance10k(1200 / m.num_pd);
      vif.b_fault[d] = chance10k(60 / m.num_pd);
      vif.b_fclr[d]  = vif.pd_sts[d].fault && chance(30);
      vif.b_raise[d] = pulse(vif.b_raise[d], 30, 200, m.num_pd);
      vif.emerg[d]   = pulse(vif.emerg[d], 10, 200, m.num_pd);
    end
    if (cyc >= TRIP_AT) vif.frozen = 1'b1;
  endfunction

  virtual task run();
    reset_dut();
    rq = R_IDLE;
    rand_cfg();
    for (int r = 0; r < m.num_row; r++) vif.row[r] = rand_row();
    repeat (CYCLES) cycle();
    $display("reached: %0d sleep entries, %0d wakes, %0d reversals, %0d partial, %0d returns,",
             m.n_sleep, m.n_wake, m.n_reverse, m.n_partial, m.n_back);
    $display("         %0d software moves, %0d refused commands, %0d releases", m.n_moves, m.n_err,
             m.n_release);
    if (m.n_sleep == 0) err("no sleep entry completed");
    if (m.n_wake == 0) err("no sleep exit completed");
    if (m.n_reverse == 0) err("no entry reversed by a wake");
    if (m.n_partial == 0) err("no partial move");
    if (m.n_back == 0) err("no return after a partial entry");
    if (m.n_moves == 0) err("no software move completed");
    if (m.n_err == 0) err("no command refused");
    if (m.n_release == 0) err("no release");
  endtask
endclass
