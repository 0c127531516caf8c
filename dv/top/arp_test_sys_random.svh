// Random test of the system power-state controller (specification: system power-state
// controller section): rounds of a random table (random participating domains, modes and wake
// rows), then one of: a software move to a random row with or without HOLD (a RELEASE after a
// held one), a sleep through the handshake with a random sleep row and a random wake cause, with
// now and then a device deny of one domain's entry (the domain ON before the round and OFF in the
// row: a partial entry) under a random PARTIAL_BACK; between rounds, software requests to random
// domains while nothing is held, with random device latencies. Every domain's transitions, the
// acknowledge, the registers and the interrupt bit are checked against the models throughout.
// Fails unless the run reached software moves, sleeps and partial outcomes.
class arp_test_sys_random extends arp_test_sys_base;
  int unsigned rounds;

  function new(arp_env env);
    super.new(env, "sys_random");
    rounds = 16;
  endfunction

  task random_table();
    for (int r = 0; r < NUM_SYS_ROW; r++) begin
      masks[r]    = $urandom() & 32'((64'd1 << NUM_PD) - 1);
      wake_row[r] = $urandom_range(NUM_SYS_ROW - 1, 0);
      for (int d = 0; d < NUM_PD; d++) modes[r][d] = $urandom_range(3, 0);
      write_row(r);
    end
  endtask

  task body();
    int causes   [5];
    int n_moves;
    int n_sleeps;
    causes   = '{CauseWake, CauseTimer, CauseTimerNear, CauseIrq, CauseReqLow};
    n_moves  = 0;
    n_sleeps = 0;
    setup_default();
    for (int n = 0; n < rounds; n++) begin
      string w;
      int    r;
      bit    deny;
      int    dd;
      env.drv.set_dev_behaviour(0, 0, $urandom_range(40, 0));
      random_table();
      r    = $urandom_range(NUM_SYS_ROW - 1, 0);
      deny = ($urandom_range(3, 0) == 0);
      dd   = $urandom_range(NUM_PD - 1, 0);
      if (deny) begin
        // The denied domain ON before the round and OFF in its row, so that its entry is one
        req(dd, ModeOn);
        settle($sformatf("round %0d: PD%0d ON before its deny", n, dd));
        masks[r][dd] = 1'b1;
        modes[r][dd] = ModeOff;
        write_row(r);
        env.drv.qdev[dd][0].force_next = 1;
        env.drv.pdev[dd][0].force_next = 1;
      end
      $display("%t SYS RANDOM round %0d: row %0d, deny PD%0d %0d", $realtime, n, r, dd, deny);
      if ($urandom_range(1, 0) == 0) begin
        bit hold;
        hold = $urandom_range(1, 0);
        w = $sformatf("round %0d: move to row %0d, HOLD %0d, deny PD%0d %0d", n, r, hold, dd, deny);
        sys_ctrl(1'b0, $urandom_range(1, 0), 0);
        sys_cmd(r, hold);
        wait_sys_idle(w);
        check_sys(w);
        if (hold) begin
          sys_cmd(0, 1'b0, 1'b1);
          wait_sys_idle({w, ": release"});
        end
        n_moves++;
      end else begin
        int c;
        c = causes[$urandom_range(4, 0)];
        w = $sformatf("round %0d: sleep in row %0d, cause %0d, deny PD%0d %0d", n, r, c, dd, deny);
        sys_ctrl(1'b1, $urandom_range(1, 0), r);
        enable_cause(c);
        wait_sys_idle({w, ": idle before the request"});
        env.drv.sleep_req(1'b1);
        wait_ack(1'b1, {w, ": acknowledge"});
        // Asleep, or the return after a partial entry already running
        `ARP_WAIT_UNTIL(
            !env.model.sys.busy_soon() || env.model.sys.st == arp_ref_sys::ST_EXIT ||
                        env.pmu_vif.sys_sleep_ack === 1'b0,
            MoveMax, {w, ": asleep"})
        if (env.model.sys.st == arp_ref_sys::ST_SLEEP) begin
          `ARP_WAIT_UNTIL(env.model.sys.quiet(), StepMax, {w, ": asleep, quiet"})
          check_sys({w, ": asleep"});
          apply_cause(c);
        end
        wait_ack(1'b0, {w, ": acknowledge fall"});
        env.drv.sleep_req(1'b0);
        remove_cause(c);
        wait_sys_idle({w, ": idle after"});
        check_sys({w, ": after"});
        n_sleeps++;
      end
      // A deny not used by this round's entries is dropped
      env.drv.qdev[dd][0].force_next = -1;
      env.drv.pdev[dd][0].force_next = -1;
      settle({w, ": settled"});
      env.check_status();
      clear_evt();
      // Software traffic while nothing is held
      for (int k = 0; k < 4; k++) req($urandom_range(NUM_PD - 1, 0), $urandom_range(3, 0));
      settle({w, ": software requests"});
    end
    $display(
        "SYS RANDOM %s: %0d moves, %0d sleeps, partial outcomes %0d %0d %0d %0d, %0d reversals",
        CFG_NAME, n_moves, n_sleeps, env.model.sys.cov_partial[0], env.model.sys.cov_partial[1],
        env.model.sys.cov_partial[2], env.model.sys.cov_partial[3], env.model.sys.cov_reverse);
    check(n_moves > 0 && n_sleeps > 0, "the run made no software move or no sleep");
    check(
        env.model.sys.cov_partial[0] + env.model.sys.cov_partial[1] + env.model.sys.cov_partial[2] +
          env.model.sys.cov_partial[3] > 0,
        "the run made no partial outcome");
    env.check_status();
  endtask
endclass
