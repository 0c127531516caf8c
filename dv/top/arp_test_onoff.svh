// OFF -> ON -> OFF on every domain in software mode, one domain at a time and then all at once,
// in expander and in sequencer distributor mode. The scoreboard checks the whole order at the
// pins (device entry, clock stop, isolation, reset, steps, clocks open, reset release, isolation
// off, device exit) and every record against the step table; status registers against the model.
class arp_test_onoff extends arp_test_base;
  function new(arp_env env);
    super.new(env, "onoff");
  endfunction

  task body();
    setup_default();
    for (int dm = 0; dm < 2; dm++) begin
      for (int d = 0; d < NUM_PD; d++) env.wr(env.regs.pd_addr(d, PD_CTRL), 32'(dm << 1));
      for (int d = 0; d < NUM_PD; d++) begin
        req(d, 3);
        settle($sformatf("PD%0d ON", d));
        env.rd(env.regs.pd_addr(d, PD_STATUS));
        check(env.mon.settled[d] == 3, $sformatf("PD%0d did not reach ON", d));
        req(d, 0);
        settle($sformatf("PD%0d OFF", d));
        env.rd(env.regs.pd_addr(d, PD_STATUS));
        check(env.mon.settled[d] == 0, $sformatf("PD%0d did not reach OFF", d));
      end
      for (int d = 0; d < NUM_PD; d++) req(d, 3);
      settle("all ON");
      env.check_status();
      for (int d = 0; d < NUM_PD; d++) req(d, 0);
      settle("all OFF");
      env.check_status();
    end
    // Every domain must have run OFF -> ON and ON -> OFF
    for (int d = 0; d < NUM_PD; d++) begin
      check(env.cov.pair_hits[d][0][3] >= 2 && env.cov.pair_hits[d][3][0] >= 2, $sformatf(
            "PD%0d: OFF->ON or ON->OFF not seen twice", d));
    end
  endtask
endclass
