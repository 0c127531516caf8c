// Inrush test: every domain requests ON at once (back-to-back PD_REQ writes, the closest the
// register port allows). Bound = max(sum over all segments of weight x charge time / budget,
// the longest single-domain OFF -> ON time measured alone). The last domain must finish within
// 1.1 x bound. Charge time: the measured cycles from a segment's enable rising to its
// acknowledge rising at the pins. Times run from the completion of the first PD_REQ write to the
// cycle the domain's devices have all exited (end of its transition at the pins).
class arp_test_inrush extends arp_test_base;
  localparam int unsigned WEIGHT = 4;
  localparam int unsigned BUDGET = 16;
  localparam int unsigned CHG_LGC = 100;
  localparam int unsigned CHG_RAM = 120;

  function new(arp_env env);
    super.new(env, "inrush");
  endfunction

  function arp_dom_record last_record_of(int unsigned d);
    for (int i = env.mon.closed_q.size() - 1; i >= 0; i--) begin
      if (env.mon.closed_q[i].d == d) return env.mon.closed_q[i];
    end
    return null;
  endfunction

  task body();
    longint        t0;
    longint        alone;
    longint        alone_max;
    longint        t_last;
    real           wsum;
    real           bound;
    arp_dom_record r;
    arp_apb_txn    t;
    string         msg;
    setup_default();
    foreach (env.drv.lseg[d, k]) begin
      env.drv.lseg[d][k].chg_min = CHG_LGC;
      env.drv.lseg[d][k].chg_max = CHG_LGC;
    end
    foreach (env.drv.rseg[d, k]) begin
      env.drv.rseg[d][k].chg_min = CHG_RAM;
      env.drv.rseg[d][k].chg_max = CHG_RAM;
    end
    for (int d = 0; d < NUM_PD; d++) begin
      env.wr(env.regs.pd_addr(d, PD_WEIGHT), 32'((WEIGHT << 8) | WEIGHT));
    end
    env.wr(REG_INRUSH_BUDGET, BUDGET);
    // Each domain alone
    alone_max = 0;
    for (int d = 0; d < NUM_PD; d++) begin
      env.write(env.regs.pd_addr(d, PD_REQ), 32'd3, 4'hF, 0, t);
      t0 = env.cycle();
      settle($sformatf("PD%0d ON alone", d));
      r     = last_record_of(d);
      alone = (r != null) ? r.t_close - t0 : 0;
      if (alone > alone_max) alone_max = alone;
      req(d, 0);
      settle($sformatf("PD%0d OFF", d));
    end
    // All at once
    for (int d = 0; d < NUM_PD; d++) begin
      env.write(env.regs.pd_addr(d, PD_REQ), 32'd3, 4'hF, 0, t);
      if (d == 0) t0 = env.cycle();
    end
    settle("all ON together", 50000);
    t_last = 0;
    for (int d = 0; d < NUM_PD; d++) begin
      r = last_record_of(d);
      check(r != null && r.to_mode == 3, $sformatf("PD%0d did not reach ON", d));
      if (r != null && r.t_close - t0 > t_last) t_last = r.t_close - t0;
    end
    wsum = 0.0;
    foreach (env.drv.lseg[d, k]) begin
      wsum += real'(WEIGHT) * real'(env.drv.lseg[d][k].t_ack_rise - env.drv.lseg[d][k].t_en_rise);
    end
    foreach (env.drv.rseg[d, k]) begin
      wsum += real'(WEIGHT) * real'(env.drv.rseg[d][k].t_ack_rise - env.drv.rseg[d][k].t_en_rise);
    end
    wsum = wsum / BUDGET;
    bound = (wsum > real'(alone_max)) ? wsum : real'(alone_max);
    msg = $sformatf("INRUSH: %0d domains ON at once: last finished %0d aon_clk cycles after",
                    NUM_PD, t_last);
    msg = {
      msg, $sformatf(" the first request; bound %.1f (weight x charge / budget %.1f,", bound, wsum)
    };
    msg = {
      msg,
      $sformatf(" longest alone %0d); ratio %.3f (limit 1.100);", alone_max, real'(t_last) / bound)
    };
    msg = {
      msg,
      $sformatf(" largest weight charging at once %0d of budget %0d", env.sb.max_charging, BUDGET)
    };
    $display("%s", msg);
    check(real'(t_last) <= 1.1 * bound, $sformatf(
          "inrush target missed: %0d cycles, above 1.1 x bound %.1f", t_last, 1.1 * bound));
    env.check_status();
    for (int d = 0; d < NUM_PD; d++) req(d, 0);
    settle("all OFF");
  endtask
endclass
