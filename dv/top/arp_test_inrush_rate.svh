// Inrush target at the arbiter's grant rate (architecture, targets: with every domain requesting
// ON at once, every sequence finishes within 10 % of the bound set by the inrush budget). Every
// domain in dynamic mode, no activity, the same wake input in its PD_WAKE_MASK, so one wake edge
// makes every domain request ON in the same cycle; PD_WEIGHT at its reset value, INRUSH_BUDGET at
// its reset value or at the value given to the constructor; switch segment, device, bridge and
// clock models answering at once; every step delay zero. Each domain alone first (only its mask
// bit set), then all together. Times run from the wake pin's edge (1 ps after an aon_clk edge) to
// the close of the domain's OFF to ON record (its transition ended at the pins, every device
// exited). Bound = max(sum over every segment of weight x charge time / budget, the longest
// domain alone): weights and budget as programmed (the register model), charge times the ones
// measured at the pins in the run of all together (enable rising to acknowledge rising; zero
// with models answering at once, so that the bound is the longest domain alone). Fails if the
// last domain ends after 1.1 x bound.
class arp_test_inrush_rate extends arp_test_dyn_base;
  localparam real Limit = 1.1;

  int unsigned budget_wr;  // budget written before the runs; 0: the reset value is kept
  int unsigned w;  // the wake input

  function new(arp_env env, string name, int unsigned budget = 0);
    super.new(env, name);
    budget_wr = budget;
    w         = NUM_WAKE - 1;
  endfunction

  function arp_dom_record last_record_of(int unsigned d);
    for (int i = env.mon.closed_q.size() - 1; i >= 0; i--) begin
      if (env.mon.closed_q[i].d == d) return env.mon.closed_q[i];
    end
    return null;
  endfunction

  // Raises the wake input 1 ps after an aon_clk edge; returns the cycle of that edge.
  task wake_edge(output longint t0);
    @(posedge env.pmu_vif.aon_clk);
    #1ps;
    env.pmu_vif.wake[w] = 1'b1;
    t0                  = env.cycle();
  endtask

  // Waits until every domain of set m is settled ON (the wake high), then drops the wake and
  // waits until they are OFF again (the own target falls after the hysteresis).
  task wake_cycle(logic [31:0] m, string what, output longint t0);
    wake_edge(t0);
    for (int d = 0; d < NUM_PD; d++) if (m[d]) wait_mode(d, ModeOn, {what, ": ON"}, 20000);
    env.pmu_vif.wake[w] = 1'b0;
    for (int d = 0; d < NUM_PD; d++) if (m[d]) wait_mode(d, ModeOff, {what, ": OFF again"}, 20000);
  endtask

  task body();
    longint               t0;
    longint               t_all;
    longint               alone;
    longint               alone_max;
    longint               t_last;
    int unsigned          last_d;
    int unsigned          budget;
    int unsigned          n_seg;
    real                  wsum;
    real                  bound;
    logic          [31:0] v;
    arp_dom_record        r;
    longint               en_before_l[NUM_PD][NUM_LGC_SEG];  // enable rises before the run
    longint               en_before_r[NUM_PD][NUM_RAM_SEG];
    setup_default();
    env.drv.set_dev_behaviour(0, 0, 0);
    env.drv.set_brg_behaviour(0, 0, 0);
    env.drv.set_clk_behaviour(0, 0, 0, 1'b0);
    env.drv.set_seg_behaviour(0, 0, 0, 0);
    all_inactive();
    env.wr(RegDlyPrescale, 32'h0);
    if (budget_wr != 0) env.wr(REG_INRUSH_BUDGET, 32'(budget_wr));
    for (int d = 0; d < NUM_PD; d++) begin
      clear_step_delays(d);
      set_wake_mask(d, 32'h0);
      set_ctrl(d, 1'b1, ModeOff, 8);
    end
    for (int d = 0; d < NUM_PD; d++) wait_mode(d, ModeOff, "OFF before the runs");
    // Each domain alone
    alone_max = 0;
    for (int d = 0; d < NUM_PD; d++) begin
      set_wake_mask(d, 32'h1 << w);
      env.wait_cycles(20);
      wake_cycle(32'h1 << d, $sformatf("PD%0d alone", d), t0);
      r = null;
      for (int i = env.mon.closed_q.size() - 1; i >= 0; i--) begin
        if (env.mon.closed_q[i].d == d && env.mon.closed_q[i].to_mode == ModeOn) begin
          r = env.mon.closed_q[i];
          break;
        end
      end
      check(r != null && r.t_open >= t0, $sformatf("PD%0d alone: no OFF to ON record", d));
      alone = (r != null) ? r.t_close - t0 : 0;
      $display("INRUSH RATE %s: PD%0d alone %0d aon_clk cycles from the wake pin", CFG_NAME, d,
               alone);
      if (alone > alone_max) alone_max = alone;
      set_wake_mask(d, 32'h0);
    end
    // All together: one wake edge
    for (int d = 0; d < NUM_PD; d++) set_wake_mask(d, 32'h1 << w);
    env.wait_cycles(20);
    foreach (en_before_l[d, k]) en_before_l[d][k] = env.drv.lseg[d][k].t_en_rise;
    foreach (en_before_r[d, k]) en_before_r[d][k] = env.drv.rseg[d][k].t_en_rise;
    wake_edge(t_all);
    for (int d = 0; d < NUM_PD; d++) wait_mode(d, ModeOn, "all together: ON", 50000);
    t_last = 0;
    last_d = 0;
    for (int d = 0; d < NUM_PD; d++) begin
      r = last_record_of(d);
      check(r != null && r.to_mode == ModeOn && r.t_open >= t_all, $sformatf(
            "PD%0d did not reach ON in the run of all together", d));
      if (r != null && r.t_close - t_all > t_last) begin
        t_last = r.t_close - t_all;
        last_d = d;
      end
    end
    v      = env.regs.get_rw(REG_INRUSH_BUDGET);
    budget = v[9:0];
    wsum   = 0.0;
    n_seg  = 0;
    for (int d = 0; d < NUM_PD; d++) begin
      v = env.regs.get_rw(env.regs.pd_addr(d, PD_WEIGHT));
      for (int k = 0; k < NUM_LGC_SEG; k++) begin
        check(
            env.drv.lseg[d][k].t_en_rise > en_before_l[d][k] &&
                  env.drv.lseg[d][k].t_ack_rise >= env.drv.lseg[d][k].t_en_rise,
            $sformatf("PD%0d logic segment %0d not charged in the run of all together", d, k));
        wsum += real'(v[7:0]) * real'(env.drv.lseg[d][k].t_ack_rise - env.drv.lseg[d][k].t_en_rise);
        n_seg++;
      end
      for (int k = 0; k < NUM_RAM_SEG; k++) begin
        check(
            env.drv.rseg[d][k].t_en_rise > en_before_r[d][k] &&
                  env.drv.rseg[d][k].t_ack_rise >= env.drv.rseg[d][k].t_en_rise,
            $sformatf("PD%0d RAM segment %0d not charged in the run of all together", d, k));
        wsum += real'(v[15:8]) *
            real'(env.drv.rseg[d][k].t_ack_rise - env.drv.rseg[d][k].t_en_rise);
        n_seg++;
      end
    end
    check(budget != 0, "INRUSH_BUDGET reads zero in the register model");
    wsum  = (budget != 0) ? wsum / real'(budget) : 0.0;
    bound = (wsum > real'(alone_max)) ? wsum : real'(alone_max);
    $display("%s", $sformatf({"INRUSH RATE %s: %0d domains (%0d segments) ON at one wake edge: ",
                              "last (PD%0d) finished %0d aon_clk cycles after it; bound %.1f ",
                              "(weight x charge / budget %.1f with budget %0d, longest alone ",
                              "%0d); ratio %.3f (limit %.3f); largest weight charging at once ",
                              "%0d"}, CFG_NAME, NUM_PD, n_seg, last_d, t_last, bound, wsum, budget,
                               alone_max, (bound > 0.0) ? real'(t_last) / bound : 0.0, Limit,
                               env.sb.max_charging));
    check(bound > 0.0 && real'(t_last) <= Limit * bound, $sformatf(
          "inrush target missed: %0d cycles, above %.3f x bound %.1f", t_last, Limit, bound));
    env.pmu_vif.wake[w] = 1'b0;
    for (int d = 0; d < NUM_PD; d++) wait_mode(d, ModeOff, "all OFF after the wake fell", 20000);
    for (int d = 0; d < NUM_PD; d++) set_ctrl(d, 1'b0);
    env.wr(RegPdWake, 32'hFFFF_FFFF);
    env.wr(RegIrqRaw, 32'h1 << IrqWake);
    env.check_status();
  endtask
endclass
