// Interrupt sources of the thermal manager and of the DVFS domains' units on their lines
// (specification: register section, "Interrupt lines and banks"): each source made to fire for
// a known instance by the event its unit's section gives, the unit's event register read against
// the bits that event sets, then both banks' IRQ_RAW and IRQ_STATUS and both lines compared with
// the interrupt model and the source's bit with the table's rule (an instance counts in the bank
// of its attribute; a secure-only source in the secure bank only); a clear from the other world
// leaves the bit (a non-secure one of a secure-only bit is a violation), a clear from its own
// world removes it. The unit's own event bit is cleared first: the pending bit stays.
// - AVS: the loop enabled with no monitor taking part enters STOPPED (event none, AVS_EVT[3]);
// - GOV: thresholds that make every window a down decision and a minimum and maximum point of 1,
//   so the first window's decision requests point 1 (event request, GOV_EVT[0]) and no later one
//   requests again; the DVFS step it makes fires DVFS (done), and so does the step back to 0;
// - ENERGY: a budget of 0 with an OFF weight in the group, so the first window is over the
//   budget and lowers the throttle cap from NUM_OPP - 1 (event LOWERED, EB_EVT[0]); the throttle
//   is disabled before the second window ends.
// Two rounds: DVFS domain 0 secure, then DVFS domain 1 (Bring-up: domain 0 again) non-secure, the
// other DVFS domains of the opposite attribute; every write to a DVFS domain's unit comes from
// the world that owns it. Then the thermal sources with every resource non-secure: sensor 0 above
// its warm threshold (THERM_WARN, warm enter), above hot (THERM_HOT, hot enter), the last sensor
// not answering within the sample timeout (SENSOR_FAIL, failed), and sensor 0 above critical
// (THERM_CRIT: critical, then the emergency, which with TH_EMG_MASK zero and every DVFS domain at
// point 0 runs to the trip at once: started, DVFS at lowest, masked domains OFF, trip); a
// power-on reset ends the trip.
class arp_test_sec_src_dvfs extends arp_test_sec_base;
  localparam int unsigned POLL = 20;  // cycles between the reads of a wait
  localparam int unsigned TH_PER = 64;  // thermal sample period
  localparam int unsigned TH_TMO = 100;  // thermal sample timeout
  localparam int unsigned GOV_WIN = 256;  // governor window (exponent 0)
  localparam int unsigned EB_WIN_EXP = 8;  // budget window 2^8 cycles
  // Reset values of the thermal thresholds (TS_THR, TS_CRIT) and the temperatures driven
  localparam int T_WARM = 750;  // between warm (700) and hot (800)
  localparam int T_HOT = 850;  // between hot and critical (900)
  localparam int T_CRIT = 950;
  localparam int T_NORMAL = 300;

  function new(arp_env env);
    super.new(env, "sec_src_dvfs");
  endfunction

  // ---- Waits and checks ---------------------------------------------------------------------
  // Reads register a from the world given every POLL cycles until every bit of bits reads one,
  // at most max_cycles; fails when they do not. chk: the models compare each read.
  task poll_bits(logic [15:0] a, logic [31:0] bits, bit nonsec, int unsigned max_cycles,
                 string what, output logic [31:0] v, input bit chk = 1'b0);
    int unsigned n;
    n = 0;
    phase(what, acc_cycles(max_cycles / POLL + 2) + max_cycles);
    do begin
      env.wait_cycles(POLL);
      n += POLL;
      env.read(a, v, chk, nonsec);
    end while ((v & bits) != bits && n < max_cycles);
    check((v & bits) == bits, $sformatf(
          "%s: 0x%04h reads 0x%08h after %0d cycles, expected bits 0x%08h set", what, a, v, n, bits
          ));
  endtask

  // Register a read from the world given: expected value exp in the bits of mask.
  task expect_reg(logic [15:0] a, logic [31:0] exp, logic [31:0] mask, bit nonsec, string what);
    logic [31:0] v;
    phase(what, acc_cycles(1));
    env.read(a, v, 1'b1, nonsec);
    check(((v ^ exp) & mask) == 0, $sformatf(
          "%s: 0x%04h reads 0x%08h, expected 0x%08h (bits 0x%08h)", what, a, v, exp, mask));
  endtask

  // Both banks' IRQ_RAW and IRQ_STATUS, compared with the interrupt model; source src expected
  // pending (pend) in the bank of world ns only (IRQ_EN has every source in both banks), zero in
  // the other; then both lines.
  task check_src(int unsigned src, bit ns, bit pend, string what);
    phase({"the interrupt registers: ", what}, acc_cycles(4));
    for (int w = 0; w < 2; w++) begin
      logic [31:0] raw;
      logic [31:0] st;
      bit          e;
      e = pend && (w[0] == ns);
      env.read(REG_IRQ_RAW, raw, 1'b1, w[0]);
      env.read(REG_IRQ_STATUS, st, 1'b1, w[0]);
      check(raw[src] == e && st[src] == e, $sformatf(
            "%s: %s bank IRQ_RAW 0x%08h, IRQ_STATUS 0x%08h: source %0d expected %0d",
            what,
            w ? "non-secure" : "secure",
            raw,
            st,
            src,
            e
            ));
    end
    lines(what);
  endtask

  // Source src fired for an instance of world ns: read in both banks, cleared from the other
  // world (nothing cleared), then from its own world (cleared).
  task fire_clear(int unsigned src, bit ns, string what);
    $display("%t SRC %s: source %0d pending in the %s bank (cycle %0d)", $realtime, what, src,
             ns ? "non-secure" : "secure", env.cycle());
    check_src(src, ns, 1'b1, what);
    env.wr(REG_IRQ_RAW, 32'h1 << src, 4'hF, !ns);
    // A non-secure one in a secure-only bit is a violation, whose SEC_VIOL pending bit the
    // register block sets in the cycle after the violation's (the interrupt model takes it as
    // set at once): a read in between keeps the next read of IRQ_RAW from that cycle
    env.rd(REG_ID);
    check_src(src, ns, 1'b1, {what, ": after a clear from the other world"});
    env.wr(REG_IRQ_RAW, 32'h1 << src, 4'hF, ns);
    check_src(src, ns, 1'b0, {what, ": after a clear from its own world"});
  endtask

  // Waits until DVFS domain k is settled at point i (frequency and voltage point, not busy)
  task wait_dvfs(int unsigned k, int unsigned i);
    logic        [31:0] v;
    int unsigned        n;
    n = 0;
    phase($sformatf("DVFS domain %0d settled at point %0d", k, i), acc_cycles(200) + 200 * 50);
    do begin
      env.wait_cycles(50);
      env.read(env.regs.dvfs_addr(k, DVFS_STATUS), v, 1'b0);
      n++;
    end while (!(v[3:0] == i && v[7:4] == i && !v[16]) && n < 200);
    check(v[3:0] == i && v[7:4] == i && !v[16], $sformatf(
          "DVFS domain %0d not at point %0d: DVFS_STATUS 0x%08h", k, i, v));
    env.wait_cycles(5);
  endtask

  // ---- DVFS domains' units ------------------------------------------------------------------
  // AVS of domain k (world ns): enabled with every monitor disabled, no monitor takes part and
  // the loop enters STOPPED, event none; then disabled (OFF, monitors at their reset enables).
  task avs_event(int unsigned k, bit ns);
    logic [15:0] a;
    logic [31:0] v;
    a = 16'(AVS_BASE + 16'h100 * k);
    env.wr(a + AVS_CTRL, 32'h1, 4'hF, ns);
    poll_bits(a + AVS_EVT, 32'h8, ns, 200, $sformatf("AVS %0d: event none", k), v);
    check(v == 32'h8, $sformatf("AVS %0d: AVS_EVT 0x%08h, expected only none (0x8)", k, v));
    env.sec.irqm.event_inst(IRQ_AVS, k);
    expect_reg(a + AVS_STATUS, 32'h6, 32'h7, ns, $sformatf("AVS %0d: STOPPED", k));
    env.wr(a + AVS_CTRL, 32'(((1 << NUM_ROSC) - 1) << 8), 4'hF, ns);
    env.wr(a + AVS_EVT, 32'hF, 4'hF, ns);
    expect_reg(a + AVS_EVT, 32'h0, 32'hF, ns, $sformatf("AVS %0d: AVS_EVT cleared", k));
  endtask

  // Governor of domain k (world ns): every window a down decision (U below 0x1FF, never above
  // it; runs of one window), bounded to point 1: the first window requests point 1 from 0; the
  // DVFS step follows (DVFS done). Then disabled, its registers at their reset values.
  task gov_event(int unsigned k, bit ns);
    logic [15:0] a;
    logic [31:0] v;
    a = 16'(GOV_BASE + 16'h100 * k);
    env.wr(a + GOV_THR, 32'h01FF_01FF, 4'hF, ns);
    env.wr(a + GOV_HYST, 32'h0000_0101, 4'hF, ns);
    env.wr(a + GOV_PTS, 32'h0001_0101, 4'hF, ns);
    // The governor's request moves the domain's clocks to the point's ratio (clock monitors)
    env.dvfs_req_written(k);
    env.wr(a + GOV_CTRL, 32'h3, 4'hF, ns);
    poll_bits(a + GOV_EVT, 32'h1, ns, 2 * GOV_WIN + 200, $sformatf("governor %0d: request", k), v);
    check(v == 32'h1, $sformatf("governor %0d: GOV_EVT 0x%08h, expected 0x1", k, v));
    env.sec.irqm.event_inst(IRQ_GOV, k);
    wait_dvfs(k, 1);
    env.sec.irqm.event_inst(IRQ_DVFS, k);
    expect_reg(a + GOV_STATUS, 32'h0000_1000, 32'h0000_F000, ns, $sformatf(
               "governor %0d: last request point 1", k));
    env.wr(a + GOV_CTRL, 32'h0, 4'hF, ns);
    env.wr(a + GOV_THR, GOV_THR_RST, 4'hF, ns);
    env.wr(a + GOV_HYST, GOV_HYST_RST, 4'hF, ns);
    env.wr(a + GOV_PTS, {12'd0, 4'(NUM_OPP - 1), 4'd0, 4'(NUM_OPP - 1), 8'd0}, 4'hF, ns);
    env.wr(a + GOV_EVT, 32'h1, 4'hF, ns);
  endtask

  // Budget throttle of domain k (world ns): PD0's OFF weight 1 (PD0 is OFF) and a group of PD0
  // alone, budget 0: the first window's energy (2^8) is over it and the cap falls from
  // NUM_OPP - 1 to max(0, min(T, R) - 1) = 0 with R = 0, event LOWERED. Disabled before the second
  // window ends; the registers then back at their values.
  task energy_event(int unsigned k, bit ns);
    logic [15:0] a;
    logic [15:0] w;
    logic [31:0] g0;
    logic [31:0] v;
    a  = 16'(ENERGY2_BASE + 16'h80 * k);
    w  = 16'(ENERGY_BASE + EN_W_OFF);
    g0 = env.regs.get_rw(a + EB_GROUP);
    env.wr(w, 32'h1, 4'hF, env.regs.pd_ns(0));
    env.wr(a + EB_GROUP, 32'h1, 4'hF, ns);
    env.wr(a + EB_BUDGET, 32'h0, 4'hF, ns);
    env.wr(a + EB_CTRL, 32'(EB_WIN_EXP << 8) | 32'h1, 4'hF, ns);
    poll_bits(a + EB_EVT, 32'h1, ns, 2 * (1 << EB_WIN_EXP) + 200, $sformatf(
              "budget throttle %0d: LOWERED", k), v, 1'b1);
    env.wr(a + EB_CTRL, EB_CTRL_RST, 4'hF, ns);
    check(v == 32'h1, $sformatf("budget throttle %0d: EB_EVT 0x%08h, expected 0x1", k, v));
    env.sec.irqm.event_inst(IRQ_ENERGY, k);
    env.wr(a + EB_BUDGET, 32'hFFFF_FFFF, 4'hF, ns);
    env.wr(a + EB_GROUP, g0, 4'hF, ns);
    env.wr(w, 32'h0, 4'hF, env.regs.pd_ns(0));
    env.wr(a + EB_EVT, 32'h7, 4'hF, ns);
    expect_reg(a + EB_EVT, 32'h0, 32'h7, ns, $sformatf("budget throttle %0d: EB_EVT cleared", k));
  endtask

  // Round r: DVFS domain k of attribute ns = r, the others of the opposite attribute.
  task dvfs_round(int unsigned r);
    int unsigned        k;
    bit                 ns;
    logic        [31:0] dv;
    string              tag;
    k   = r % NUM_DVFS;
    ns  = r[0];
    dv  = 32'((1 << NUM_DVFS) - 1) & (ns ? (32'h1 << k) : ~(32'h1 << k));
    tag = $sformatf("DVFS domain %0d %s", k, ns ? "non-secure" : "secure");
    set_attrs(32'h0, dv, 32'h0);
    irq_regs();
    lines({tag, ": attributes set"});
    avs_event(k, ns);
    fire_clear(IRQ_AVS, ns, {"AVS, ", tag});
    gov_event(k, ns);
    fire_clear(IRQ_GOV, ns, {"GOV, ", tag});
    env.wr(env.regs.dvfs_addr(k, DVFS_REQ), 32'h0, 4'hF, ns);
    wait_dvfs(k, 0);
    env.sec.irqm.event_inst(IRQ_DVFS, k);
    irq_regs();
    lines({"DVFS back at point 0, ", tag});
    env.wr(REG_IRQ_RAW, 32'h1 << IRQ_DVFS, 4'hF, ns);
    energy_event(k, ns);
    fire_clear(IRQ_ENERGY, ns, {"ENERGY, ", tag});
  endtask

  // ---- Thermal manager ----------------------------------------------------------------------
  function logic [15:0] th(logic [9:0] off);
    return env.regs.th_addr(off);
  endfunction

  // Waits for TH_EVT<which> bit b; checks both event words (exp0, exp1), then clears them.
  task th_event(int which, int unsigned b, logic [31:0] exp0, logic [31:0] exp1, string what);
    logic [31:0] v;
    poll_bits(th(which ? TH_EVT1 : TH_EVT0), 32'h1 << b, 1'b0, 3 * (TH_PER + TH_TMO) + 400, what,
              v);
    expect_reg(th(TH_EVT0), exp0, 32'hFFFF_FFFF, 1'b0, {what, ": TH_EVT0"});
    expect_reg(th(TH_EVT1), exp1, 32'hFFFF_FFFF, 1'b0, {what, ": TH_EVT1"});
  endtask

  task th_evt_clear();
    env.wr(th(TH_EVT0), 32'hFFFF_FFFF);
    env.wr(th(TH_EVT1), 32'hFFFF_FFFF);
  endtask

  task thermal();
    int unsigned sf;
    sf = NUM_SENSOR - 1;
    // Every resource non-secure: the thermal sources still count on the secure line only
    set_attrs(32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    env.wr(th(TH_EMG_MASK), 32'h0);
    env.wr(th(TH_PERIOD), {16'(TH_TMO), 16'(TH_PER)});
    for (int s = 0; s < NUM_SENSOR; s++) begin
      env.drv.ts[s].ack_min = 2;
      env.drv.ts[s].ack_max = 6;
      env.drv.ts[s].set_temp(T_NORMAL);
    end
    // THERM_WARN: sensor 0 (one sample per average, thresholds at reset) above warm
    env.drv.ts[0].set_temp(T_WARM);
    env.wr(th(TH_CTRL), 32'h0000_0001);
    th_event(0, 0, 32'h1, 32'h0, "sensor 0 warm enter");
    env.sec.irqm.event_inst(IRQ_THERM_WARN, 0);
    th_evt_clear();
    fire_clear(IRQ_THERM_WARN, 1'b0, "THERM_WARN");
    // THERM_HOT: above hot (the warm flag stays: no warm event)
    env.drv.ts[0].set_temp(T_HOT);
    th_event(0, 16, 32'h1 << 16, 32'h0, "sensor 0 hot enter");
    env.sec.irqm.event_inst(IRQ_THERM_HOT, 0);
    th_evt_clear();
    fire_clear(IRQ_THERM_HOT, 1'b0, "THERM_HOT");
    // SENSOR_FAIL: the last sensor does not answer within the sample timeout
    env.drv.ts[sf].never_ack = 1'b1;
    env.wr(th(TH_CTRL), 32'(1 | (1 << sf)));
    th_event(1, 8 + sf, 32'h0, 32'h1 << (8 + sf), $sformatf("sensor %0d failed", sf));
    env.sec.irqm.event_inst(IRQ_SENSOR_FAIL, 0);
    expect_reg(th(TH_STATUS), 32'(1 << sf), 32'h0000_0CFF, 1'b0, "TH_STATUS: the sensor failed");
    th_evt_clear();
    fire_clear(IRQ_SENSOR_FAIL, 1'b0, "SENSOR_FAIL");
    // The sensor answers late and is disabled: its failed flag clears (no event)
    env.drv.ts[sf].recover();
    env.wait_cycles(50);
    env.wr(th(TH_CTRL), 32'h0000_0001);
    env.wait_cycles(100);
    expect_reg(th(TH_STATUS), 32'h0, 32'h0000_0CFF, 1'b0, "TH_STATUS: the sensor disabled");
    expect_reg(th(TH_EVT1), 32'h0, 32'hFFFF_FFFF, 1'b0, "TH_EVT1 after the disable");
    // THERM_CRIT: sensor 0 above critical; the emergency runs to the trip (no masked domain,
    // every DVFS domain at point 0). The trip holds every reset domain (the thermal cause).
    fork
      begin
        @(posedge env.pmu_vif.thermtrip);
        env.sb.sys_rst_active = 1'b1;
      end
    join_none
    env.drv.ts[0].set_temp(T_CRIT);
    th_event(1, 19, 32'h0, 32'h000F_0001, "sensor 0 critical, the emergency and its trip");
    check(env.pmu_vif.thermtrip === 1'b1, "thermtrip_o low after the trip event");
    env.sec.irqm.event_inst(IRQ_THERM_CRIT, 0);
    expect_reg(th(TH_STATUS), 32'h0001_0000, 32'h00FF_0CFF, 1'b0,
               "TH_STATUS: sensor 0 critical, trip by neither timeout nor TH_TRIG");
    th_evt_clear();
    fire_clear(IRQ_THERM_CRIT, 1'b0, "THERM_CRIT");
    check_viol("after the non-secure clears of the thermal bits");
    env.drv.ts[0].set_temp(T_NORMAL);
    // Power-on reset ends the trip
    env.por(5);
  endtask

  task sec_body();
    setup_default();
    set_attrs(32'h0, 32'h0, 32'h0);
    env.wr(REG_IRQ_EN, 32'hFFFF_FFFF);
    env.wr(REG_IRQ_EN, 32'hFFFF_FFFF, 4'hF, 1'b1);
    // The bring-up's PLL events cleared
    env.wr(REG_IRQ_RAW, 32'hFFFF_FFFF);
    irq_regs();
    lines("after the PLL bring-up's events cleared");
    for (int unsigned r = 0; r < 2; r++) dvfs_round(r);
    thermal();
  endtask
endclass
