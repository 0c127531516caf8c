// System sleep through the four-phase handshake (specification: system power-state controller
// section, "Sleep handshake", "Wake condition"): every row is the sleep row once per round and
// the wake row of the row before it (row r gives domain d mode (r + d + 1) mod 4, its wake row is
// r + 1), two rounds; the wake causes in turn: an enabled wake input, a wake-up timer comparator
// enabled with a value in the past, one with a value a few hundred cycles ahead, the secure
// interrupt line (a DEP_ERR pending with its enable), and the sleep request withdrawn before the
// exit (a protocol error served as a wake). Each sleep: the acknowledge rises once every domain of
// the sleep row is at its mode at the pins (checked at the edge), the registers while asleep, the
// cause, the acknowledge's fall once the wake row is reached, the registers after the wake (the
// wake cause, the sleep count, WAKE_DONE, IRQ_RAW bit 20).
class arp_test_sys_sleep extends arp_test_sys_base;
  function new(arp_env env);
    super.new(env, "sys_sleep");
  endfunction

  task body();
    logic [31:0] all;
    int          causes[5];
    causes = '{CauseWake, CauseTimer, CauseTimerNear, CauseIrq, CauseReqLow};
    all    = 32'((64'd1 << NUM_PD) - 1);
    setup_default();
    for (int r = 0; r < NUM_SYS_ROW; r++) begin
      masks[r]    = all;
      wake_row[r] = (r + 1) % NUM_SYS_ROW;
      for (int d = 0; d < NUM_PD; d++) modes[r][d] = (r + d + 1) % 4;
      write_row(r);
    end
    for (int n = 0; n < 2 * NUM_SYS_ROW; n++) begin
      int r;
      int c;
      r = n % NUM_SYS_ROW;
      c = causes[n%5];
      sleep_once(r, c, $sformatf("sleep %0d (row %0d, cause %0d)", n, r, c));
      settle($sformatf("after sleep %0d", n));
      env.check_status();
      clear_evt();
      check_sys($sformatf("after sleep %0d, events cleared", n));
    end
  endtask
endclass
