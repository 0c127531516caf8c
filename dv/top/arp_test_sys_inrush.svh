// Whole system wake against the inrush bound, the target of the system power-state controller
// section ("Targets"): with every domain in the wake row, the whole wake (the last domain's
// sequence finished at the pins) within 1.1 times the bound set by the inrush budget. The bound
// is computed here as the inrush test does it: max(sum over every segment of weight x charge
// time / budget, the longest single-domain OFF to ON time measured alone by a software request),
// with weight 4 on every segment, budget 16, logic segments charging in 100 cycles and RAM
// segments in 120; the charge times are the measured ones of the wake itself. The wake runs from
// the wake pin's edge (the sleep row turns every domain OFF, the wake row every domain ON) to the
// close of the last domain's OFF to ON record.
class arp_test_sys_inrush extends arp_test_sys_base;
  localparam int unsigned Weight = 4;
  localparam int unsigned Budget = 16;
  localparam int unsigned ChgLgc = 100;
  localparam int unsigned ChgRam = 120;

  function new(arp_env env);
    super.new(env, "sys_inrush");
  endfunction

  function arp_dom_record last_record_of(int unsigned dm);
    for (int i = env.mon.closed_q.size() - 1; i >= 0; i--) begin
      if (env.mon.closed_q[i].d == dm) return env.mon.closed_q[i];
    end
    return null;
  endfunction

  task body();
    longint               t0;
    longint               alone;
    longint               alone_max;
    longint               t_last;
    real                  wsum;
    real                  bound;
    arp_dom_record        r;
    arp_apb_txn           t;
    logic          [31:0] all;
    all = 32'((64'd1 << NUM_PD) - 1);
    setup_default();
    foreach (env.drv.lseg[dm, k]) begin
      env.drv.lseg[dm][k].chg_min = ChgLgc;
      env.drv.lseg[dm][k].chg_max = ChgLgc;
    end
    foreach (env.drv.rseg[dm, k]) begin
      env.drv.rseg[dm][k].chg_min = ChgRam;
      env.drv.rseg[dm][k].chg_max = ChgRam;
    end
    for (int dm = 0; dm < NUM_PD; dm++) begin
      env.wr(env.regs.pd_addr(dm, PD_WEIGHT), 32'((Weight << 8) | Weight));
    end
    env.wr(REG_INRUSH_BUDGET, Budget);
    // Each domain alone, by a software request
    alone_max = 0;
    for (int dm = 0; dm < NUM_PD; dm++) begin
      env.write(env.regs.pd_addr(dm, PD_REQ), 32'd3, 4'hF, 0, t);
      t0 = env.cycle();
      settle($sformatf("PD%0d ON alone", dm));
      r     = last_record_of(dm);
      alone = (r != null) ? r.t_close - t0 : 0;
      if (alone > alone_max) alone_max = alone;
      req(dm, 0);
      settle($sformatf("PD%0d OFF", dm));
    end
    // Row 0: every domain ON (the wake row); row 1: every domain OFF (the sleep row)
    masks[0]    = all;
    masks[1]    = all;
    wake_row[0] = 0;
    wake_row[1] = 0;
    for (int dm = 0; dm < NUM_PD; dm++) begin
      modes[0][dm] = ModeOn;
      modes[1][dm] = ModeOff;
    end
    write_row(0);
    write_row(1);
    sys_ctrl(1'b1, 1'b0, 1);
    enable_cause(CauseWake);
    wait_sys_idle("idle before the sleep");
    env.drv.sleep_req(1'b1);
    wait_ack(1'b1, "asleep");
    wait_sys_sleep("asleep, quiet");
    @(posedge env.pmu_vif.aon_clk);
    #1ps;
    env.pmu_vif.wake[n_wake_w] = 1'b1;
    t0                         = env.cycle();
    wait_ack(1'b0, "every domain ON after the wake", 50000);
    t_last = 0;
    for (int dm = 0; dm < NUM_PD; dm++) begin
      r = last_record_of(dm);
      check(r != null && r.to_mode == 3 && r.t_open >= t0, $sformatf(
            "PD%0d did not reach ON in the wake", dm));
      if (r != null && r.t_close - t0 > t_last) t_last = r.t_close - t0;
    end
    wsum = 0.0;
    foreach (env.drv.lseg[dm, k]) begin
      wsum += real'(Weight) * real'(env.drv.lseg[dm][k].t_ack_rise - env.drv.lseg[dm][k].t_en_rise);
    end
    foreach (env.drv.rseg[dm, k]) begin
      wsum += real'(Weight) * real'(env.drv.rseg[dm][k].t_ack_rise - env.drv.rseg[dm][k].t_en_rise);
    end
    wsum  = wsum / Budget;
    bound = (wsum > real'(alone_max)) ? wsum : real'(alone_max);
    $display("%s", $sformatf({"SYS INRUSH %s: %0d domains woken at once: last finished %0d ",
                              "aon_clk cycles after the wake pin; bound %.1f (weight x charge / ",
                              "budget %.1f, longest alone %0d); ratio %.3f (limit 1.100)"},
                               CFG_NAME, NUM_PD, t_last, bound, wsum, alone_max,
                               real'(t_last) / bound));
    check(
        real'(t_last) <= 1.1 * bound, $sformatf(
        "system wake inrush target missed: %0d cycles, above 1.1 x bound %.1f", t_last, 1.1 * bound
        ));
    env.drv.sleep_req(1'b0);
    remove_cause(CauseWake);
    wait_sys_idle("idle after the wake");
    check_sys("after the wake");
    settle("after the wake");
    env.check_status();
  endtask
endclass
