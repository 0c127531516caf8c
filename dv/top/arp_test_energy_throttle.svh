// Budget throttling down to the floor and back (specification: energy counters and budget
// throttling, cycle behaviour of the budget throttle): every DVFS domain requests its top point
// (so the requested index never limits a lowering); a budget below the group's energy lowers the
// throttle cap one point per window to the floor, then gives FLOOR decisions; a release level
// above it with two release windows raises the cap one point every two windows to the top, then
// under at the top; a budget and release level around the energy hold the cap; a disable in a
// window abandons it and returns the cap to the top; with a thermal cap the DVFS controller takes
// the lower of both. Events in EB_EVT, the interrupt pulse and IRQ_RAW bit 19 (ENERGY) with
// irq_s_o, every cap output cycle and every register read against the model; each DVFS domain
// settles at min(requested, thermal cap, throttle cap).
class arp_test_energy_throttle extends arp_test_energy_base;
  localparam int unsigned WIN = 8;  // 256-cycle windows

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction


  task check_irq_raw(bit exp, string what);
    logic [31:0] v;
    env.read(REG_IRQ_RAW, v);
    check(v[IRQ_ENERGY] == exp, $sformatf(
          "%s: IRQ_RAW bit %0d (ENERGY) is %0b, expected %0b", what, IRQ_ENERGY, v[IRQ_ENERGY], exp
          ));
    check(env.pmu_vif.irq === exp, $sformatf(
          "%s: irq_s_o is %b with only ENERGY enabled, expected %0b", what, env.pmu_vif.irq, exp));
  endtask

  task expect_all(int exp[NUM_DVFS], string what);
    for (int k = 0; k < NUM_DVFS; k++) expect_point(k, exp[k], 8000, what);
  endtask

  task en_body();
    int unsigned f;
    int          exp[NUM_DVFS];
    int          wc;
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10);
    // Factors rising with the point, weights per domain
    for (int d = 0; d < NUM_PD; d++)
      set_weights(d, 16'(400 + 10 * d), 16'(90), 16'(30), 16'(10), 0);
    for (int k = 0; k < NUM_DVFS; k++) begin
      for (int i = 0; i < NUM_OPP; i++) set_pf(k, i, 16'(16'h0080 + 16'h0020 * i));
      dvfs_req(k, NUM_OPP - 1);
    end
    for (int k = 0; k < NUM_DVFS; k++) exp[k] = NUM_OPP - 1;
    expect_all(exp, "top point requested");
    // Only ENERGY enabled: irq_s_o follows its pending bit
    env.wr(REG_IRQ_EN, 32'h1 << IRQ_ENERGY);
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_ENERGY);
    env.wait_cycles(20);
    en.irq_line_chk = 1'b1;
    check_irq_raw(1'b0, "before the throttle");
    // Down to the floor: a budget of 1 per cycle is below every window's energy
    // (the domains' throttles run side by side: each domain's decisions are counted from one
    // mark and checked by their number)
    f = (NUM_OPP > 2) ? 1 : 0;
    dec_mark();
    for (int k = 0; k < NUM_DVFS; k++) begin
      env.wr(eb_addr(k, EB_BUDGET), 32'd1);
      eb_ctrl(k, 1'b1, WIN, f, 1);
    end
    wait_dec_all(NUM_OPP + 1 - f, "every DVFS domain down to the floor and over at the floor");
    for (int k = 0; k < NUM_DVFS; k++) begin
      for (int n = 1; n <= NUM_OPP - 1 - f; n++) begin
        check_dec(k, n, arp_en_thr::DEC_LOWERED, NUM_OPP - 1 - n, "lowering");
      end
      for (int n = NUM_OPP - f; n <= NUM_OPP + 1 - f; n++) begin
        check_dec(k, n, arp_en_thr::DEC_FLOOR, f, "over the budget at the floor");
      end
      check(en.thr[k].evt == 3'b011, $sformatf(
            "DVFS %0d: EB_EVT 0x%0h in the model after lowerings and FLOOR, expected 0x3",
            k,
            en.thr[k].evt
            ));
      rd_eb(k);
      exp[k] = f;
    end
    expect_all(exp, "throttled to the floor");
    check_irq_raw(1'b1, "after the lowerings");
    chk.check_regs("throttled to the floor", 1'b0);
    // Events cleared (write one to clear) while decisions go on
    for (int k = 0; k < NUM_DVFS; k++) env.wr(eb_addr(k, EB_EVT), 32'h1);
    for (int k = 0; k < NUM_DVFS; k++) rd_eb(k);
    // Back up: release level above the energy, two release windows per raise
    dec_mark();
    for (int k = 0; k < NUM_DVFS; k++) begin
      env.wr(eb_addr(k, EB_BUDGET), 32'hFFFF_FFFF);
      env.wr(eb_addr(k, EB_RELEASE), 32'hFFFF_FFFF);
      eb_ctrl(k, 1'b1, WIN, f, 2);
    end
    wait_dec_all(2 * (NUM_OPP - 1 - f) + 1, "every DVFS domain back to the top");
    for (int k = 0; k < NUM_DVFS; k++) begin
      rd_eb(k);
      check(en.thr[k].T == NUM_OPP - 1, $sformatf(
            "DVFS %0d: cap %0d after the raises, expected %0d", k, en.thr[k].T, NUM_OPP - 1));
      // One release window: every window under the release level is a release, at the top
      eb_ctrl(k, 1'b1, WIN, f, 1);
    end
    dec_mark();
    wait_dec_all(2, "under at the top");
    for (int k = 0; k < NUM_DVFS; k++) begin
      check_last_dec(k, arp_en_thr::DEC_UNDER_TOP, NUM_OPP - 1,
                     "under the release level at the top");
      check(en.thr[k].evt[2], $sformatf("DVFS %0d: no RAISED event in the model", k));
      exp[k] = NUM_OPP - 1;
    end
    expect_all(exp, "released to the top");
    // Hold: the energy between the release level (0) and the budget
    for (int k = 0; k < NUM_DVFS; k++) env.wr(eb_addr(k, EB_RELEASE), 32'd0);
    for (int k = 0; k < NUM_DVFS; k++) begin
      wait_decisions(k, 3, "hold");
      check_last_dec(k, arp_en_thr::DEC_HOLD, NUM_OPP - 1, "neither over nor under");
      rd_eb(k);
    end
    // Interrupt cleared with the throttle disabled: no event can set it again
    for (int k = 0; k < NUM_DVFS; k++) eb_ctrl(k, 1'b0, WIN, f, 2);
    env.wait_cycles(8);
    en.irq_line_chk = 1'b0;
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_ENERGY);
    for (int k = 0; k < NUM_DVFS; k++) env.wr(eb_addr(k, EB_EVT), 32'h7);
    env.wait_cycles(20);
    check_irq_raw(1'b0, "after the clear");
    for (int k = 0; k < NUM_DVFS; k++) rd_eb(k);
    // A window abandoned by a disable: two lowerings, then a disable half-way through a window
    for (int k = 0; k < NUM_DVFS; k++) begin
      env.wr(eb_addr(k, EB_BUDGET), 32'd1);
      eb_ctrl(k, 1'b1, WIN, 0, 1);
    end
    for (int k = 0; k < NUM_DVFS; k++) wait_decisions(k, 2, "two lowerings before a disable");
    env.wait_cycles(100);
    for (int k = 0; k < NUM_DVFS; k++) eb_ctrl(k, 1'b0, WIN, 0, 1);
    env.wait_cycles(8);
    for (int k = 0; k < NUM_DVFS; k++) begin
      check(en.thr[k].n_abandoned > 0 && en.thr[k].T == NUM_OPP - 1, $sformatf(
            "DVFS %0d: cap %0d after a disable in a window (%0d abandoned), expected %0d",
            k,
            en.thr[k].T,
            en.thr[k].n_abandoned,
            NUM_OPP - 1
            ));
      rd_eb(k);
    end
    expect_all(exp, "throttle disabled");
    // With a thermal cap: the warm cap on every DVFS domain, then the throttle below it
    therm_setup(8'h00, 0, 50, 400, 300, 500, 600, 1000);
    th_map(32'h0000_000F);
    wc = NUM_OPP - 2;
    for (int k = 0; k < NUM_DVFS; k++) th_cap(k, wc, 0);
    th_ctrl(8'h01, 0);
    env.drv.ts[0].set_temp(520);
    env.wait_cycles(300);
    for (int k = 0; k < NUM_DVFS; k++) exp[k] = wc;
    expect_all(exp, "thermal warm cap");
    // The throttle floor at the warm cap: the throttle cap stops there, the point stays; then the
    // floor one point lower: the throttle cap is the lower one
    for (int k = 0; k < NUM_DVFS; k++) eb_ctrl(k, 1'b1, WIN, wc, 1);
    for (int k = 0; k < NUM_DVFS; k++) begin
      wait_decisions(k, 2, "lowerings under the thermal cap");
      check_last_dec(k, arp_en_thr::DEC_FLOOR, wc, "throttle at its floor, the warm cap");
    end
    expect_all(exp, "throttle cap at the thermal cap");
    for (int k = 0; k < NUM_DVFS; k++) eb_ctrl(k, 1'b1, WIN, NUM_OPP - 3, 1);
    for (int k = 0; k < NUM_DVFS; k++) begin
      wait_decisions(k, 2, "throttle below the thermal cap");
      exp[k] = NUM_OPP - 3;
      rd_eb(k);
    end
    expect_all(exp, "throttle cap below the thermal cap");
    // Thermal cap back to none, throttle released
    env.drv.ts[0].set_temp(300);
    for (int k = 0; k < NUM_DVFS; k++) begin
      env.wr(eb_addr(k, EB_BUDGET), 32'hFFFF_FFFF);
      env.wr(eb_addr(k, EB_RELEASE), 32'hFFFF_FFFF);
    end
    for (int k = 0; k < NUM_DVFS; k++) wait_decisions(k, 4, "release after the thermal cap");
    for (int k = 0; k < NUM_DVFS; k++) exp[k] = NUM_OPP - 1;
    expect_all(exp, "both caps released");
    rd_all("end of test");
  endtask
endclass
