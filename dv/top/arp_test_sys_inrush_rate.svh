// Whole system wake against the inrush bound at the arbiter's grant rate (system power-state
// controller section, targets: the whole wake within 1.1 times the bound set by the inrush
// budget). PD_WEIGHT and INRUSH_BUDGET at their reset values; switch segment, device, bridge and
// clock models answering at once; every step delay zero. The sleep row (row 1) turns every
// domain OFF; the wake row (row 0) turns ON first one domain (each domain alone, one sleep and
// wake each), then every domain. Times run from the wake pin's edge to the close of the domain's
// OFF to ON record. Bound = max(sum over every segment of weight x charge time / budget, the
// longest domain alone woken the same way): weights and budget from the register model, charge
// times those measured at the pins in the wake of every domain. Fails if the last domain ends
// after 1.1 x bound.
class arp_test_sys_inrush_rate extends arp_test_sys_base;
  localparam real Limit = 1.1;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  function arp_dom_record last_on_record_of(int unsigned dm);
    for (int i = env.mon.closed_q.size() - 1; i >= 0; i--) begin
      if (env.mon.closed_q[i].d == dm && env.mon.closed_q[i].to_mode == ModeOn) begin
        return env.mon.closed_q[i];
      end
    end
    return null;
  endfunction

  // One sleep (row 1) and a wake by the wake pin into row 0 with mask m; returns the cycle of the
  // wake pin's edge.
  task sleep_wake(logic [31:0] m, string what, output longint t0);
    masks[0] = m;
    write_row(0);
    wait_sys_idle({what, ": idle before the sleep"});
    env.drv.sleep_req(1'b1);
    wait_ack(1'b1, {what, ": asleep"});
    wait_sys_sleep({what, ": asleep, quiet"});
    @(posedge env.pmu_vif.aon_clk);
    #1ps;
    env.pmu_vif.wake[n_wake_w] = 1'b1;
    t0                         = env.cycle();
    wait_ack(1'b0, {what, ": the wake row reached"}, 50000);
    for (int dm = 0; dm < NUM_PD; dm++) begin
      if (m[dm]) wait_mode(dm, ModeOn, {what, ": ON"}, 20000);
    end
    env.drv.sleep_req(1'b0);
    remove_cause(CauseWake);
    wait_sys_idle({what, ": idle after the wake"});
  endtask

  task body();
    longint               t0;
    longint               alone;
    longint               alone_max;
    longint               t_last;
    int unsigned          last_d;
    int unsigned          budget;
    real                  wsum;
    real                  bound;
    logic          [31:0] v;
    logic          [31:0] all;
    arp_dom_record        r;
    longint               en_before_l[NUM_PD][NUM_LGC_SEG];  // enable rises before the run
    longint               en_before_r[NUM_PD][NUM_RAM_SEG];
    all = 32'((64'd1 << NUM_PD) - 1);
    setup_default();
    env.drv.set_dev_behaviour(0, 0, 0);
    env.drv.set_brg_behaviour(0, 0, 0);
    env.drv.set_clk_behaviour(0, 0, 0, 1'b0);
    env.drv.set_seg_behaviour(0, 0, 0, 0);
    env.wr(RegDlyPrescale, 32'h0);
    for (int dm = 0; dm < NUM_PD; dm++) clear_step_delays(dm);
    masks[1]    = all;
    wake_row[0] = 0;
    wake_row[1] = 0;
    for (int dm = 0; dm < NUM_PD; dm++) begin
      modes[0][dm] = ModeOn;
      modes[1][dm] = ModeOff;
    end
    write_row(1);
    sys_ctrl(1'b1, 1'b0, 1);
    enable_cause(CauseWake);
    // Each domain alone
    alone_max = 0;
    for (int dm = 0; dm < NUM_PD; dm++) begin
      sleep_wake(32'h1 << dm, $sformatf("PD%0d alone", dm), t0);
      r = last_on_record_of(dm);
      check(r != null && r.t_open >= t0, $sformatf("PD%0d alone: no OFF to ON record", dm));
      alone = (r != null) ? r.t_close - t0 : 0;
      $display("SYS INRUSH RATE %s: PD%0d alone %0d aon_clk cycles from the wake pin", CFG_NAME,
               dm, alone);
      if (alone > alone_max) alone_max = alone;
    end
    // Every domain in the wake row
    foreach (en_before_l[dm, k]) en_before_l[dm][k] = env.drv.lseg[dm][k].t_en_rise;
    foreach (en_before_r[dm, k]) en_before_r[dm][k] = env.drv.rseg[dm][k].t_en_rise;
    sleep_wake(all, "every domain", t0);
    t_last = 0;
    last_d = 0;
    for (int dm = 0; dm < NUM_PD; dm++) begin
      r = last_on_record_of(dm);
      check(r != null && r.t_open >= t0, $sformatf("PD%0d did not reach ON in the wake", dm));
      if (r != null && r.t_close - t0 > t_last) begin
        t_last = r.t_close - t0;
        last_d = dm;
      end
    end
    v      = env.regs.get_rw(REG_INRUSH_BUDGET);
    budget = v[9:0];
    wsum   = 0.0;
    for (int dm = 0; dm < NUM_PD; dm++) begin
      v = env.regs.get_rw(env.regs.pd_addr(dm, PD_WEIGHT));
      for (int k = 0; k < NUM_LGC_SEG; k++) begin
        check(
            env.drv.lseg[dm][k].t_en_rise > en_before_l[dm][k] &&
                  env.drv.lseg[dm][k].t_ack_rise >= env.drv.lseg[dm][k].t_en_rise,
            $sformatf("PD%0d logic segment %0d not charged in the wake", dm, k));
        wsum += real'(v[7:0]) *
            real'(env.drv.lseg[dm][k].t_ack_rise - env.drv.lseg[dm][k].t_en_rise);
      end
      for (int k = 0; k < NUM_RAM_SEG; k++) begin
        check(
            env.drv.rseg[dm][k].t_en_rise > en_before_r[dm][k] &&
                  env.drv.rseg[dm][k].t_ack_rise >= env.drv.rseg[dm][k].t_en_rise,
            $sformatf("PD%0d RAM segment %0d not charged in the wake", dm, k));
        wsum += real'(v[15:8]) *
            real'(env.drv.rseg[dm][k].t_ack_rise - env.drv.rseg[dm][k].t_en_rise);
      end
    end
    check(budget != 0, "INRUSH_BUDGET reads zero in the register model");
    wsum  = (budget != 0) ? wsum / real'(budget) : 0.0;
    bound = (wsum > real'(alone_max)) ? wsum : real'(alone_max);
    $display("%s", $sformatf({"SYS INRUSH RATE %s: %0d domains woken at once: last (PD%0d) ",
                              "finished %0d aon_clk cycles after the wake pin; bound %.1f ",
                              "(weight x charge / budget %.1f with budget %0d, longest alone ",
                              "%0d); ratio %.3f (limit %.3f)"}, CFG_NAME, NUM_PD, last_d, t_last,
                               bound, wsum, budget, alone_max,
                               (bound > 0.0) ? real'(t_last) / bound : 0.0, Limit));
    check(bound > 0.0 && real'(t_last) <= Limit * bound, $sformatf(
          "system wake inrush target missed: %0d cycles, above %.3f x bound %.1f",
          t_last,
          Limit,
          bound
          ));
    check_sys("after the wake");
    settle("after the wake");
    env.check_status();
  endtask
endclass
