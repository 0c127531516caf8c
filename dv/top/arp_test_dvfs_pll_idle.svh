// DVFS requests while the domain's PLL is OFF and while it is in ERROR (specification: PLL
// manager, requests; DVFS controller, frequency step, regulator handshake and FAULT): a relock
// request while the PLL is OFF or in ERROR stores the setting for the next enable, drives it on
// pll_cfg_o (so PLL_STATUS shows it) and is answered at once, ok high (OFF) or low (ERROR); a
// relock answered ok low puts the domain in FAULT, and the re-apply after a fault clear asks the
// PLL again. The table alternates two PLL settings (A even points, B odd), ratios falling with
// the index. Per DVFS domain:
// - PLL disabled by software: point 1 (relock first, stored, then the divider), point 0 (divider
//   first, then the relock, stored), point 2 (the stored setting: divider only), each completing
//   with no FAULT, the enable never rising, the clocks on the reference clock at the point's
//   ratio, PLL_STATUS showing the stored setting; a software enable with its own setting C locks
//   at C; point 3 then relocks at B as usual;
// - PLL in ERROR (a lock that never comes): point 1, divider first then the relock: FAULT with
//   the divider applied and the frequency point unchanged, the setting B stored; a fault clear
//   while still in ERROR re-applies point 3 (now the stored setting: divider only) and goes on
//   to point 1; point 2 (relock first): FAULT with no divider command; the PLL recovered by a
//   software enable at A, a fault clear re-applies point 1 (relock to B) and goes on to point 2.
// Steps and status from the DVFS and PLL reference models; the clock check holds every clock of
// the domain to the reference clock while the PLL is OFF or in ERROR and to the ratio in use.
class arp_test_dvfs_pll_idle extends arp_pdt_base;
  localparam logic [7:0] SET_A = 8'h10;
  localparam logic [7:0] SET_B = 8'h20;
  localparam logic [7:0] SET_C = 8'h30;
  localparam logic [7:0] SET_D = 8'h44;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  function logic [7:0] pset(int unsigned i);
    return (i % 2 == 1) ? SET_B : SET_A;
  endfunction

  // Requests point i (or only waits, for i < 0) and checks the steps the model followed and, with
  // the PLL not locked, every clock of the domain on the reference clock at the ratio in use
  task go(int unsigned k, int i, string exp, string what, int unsigned timeout = 6000);
    string got;
    int    m1;
    if (i >= 0) dvfs_req(k, i);
    wait_dvfs(k, timeout, what);
    got = steps(k);
    check(got == exp, $sformatf("%s: steps '%s', expected '%s'", what, got, exp));
    if (chk.pll.st[dvfs_pll(k)] != arp_pll_ref::P_LOCKED && chk.dvfs.ratio_now(k, m1)) begin
      for (int unsigned c = 0; c < NUM_CLK; c++) begin
        if (clk_dvfs(c) != k || env.mon.settled[clk_pd(c)] != 3) continue;
        wait_clk_checked(c, REF_PERIOD_PS * (m1 + 1) / 1000.0, 3, 600, what);
      end
    end
    if (chk.pll.st[dvfs_pll(k)] == arp_pll_ref::P_LOCKED && chk.dvfs.at_target(k)) begin
      wait_dvfs_clocks(k, chk.dvfs.eff(k), what);
    end
    chk.check_regs(what);
  endtask

  // The setting field of PLL_STATUS and the setting pins of PLL p
  task check_setting(int unsigned p, logic [7:0] s, string what);
    logic [31:0] v;
    chk.urd(chk.regs.pll_addr(p, arp_pdt_regs::PLL_STATUS), v);
    check(v[14:7] == s && env.pmu_vif.pll_cfg[p] == s, $sformatf(
          "%s: PLL %0d setting in status 0x%02h, on the pins 0x%02h, expected 0x%02h",
          what,
          p,
          v[14:7],
          env.pmu_vif.pll_cfg[p],
          s
          ));
  endtask

  task fault_state(int unsigned k, bit exp, string what);
    logic [31:0] v;
    chk.urd(chk.regs.dvfs_addr(k, arp_pdt_regs::DVFS_STATUS), v);
    check(v[17] == exp, $sformatf("%s: DVFS_STATUS 0x%08h, fault expected %0b", what, v, exp));
  endtask

  task one_domain(int unsigned k);
    int unsigned p;
    int unsigned n_en;
    int unsigned nd;
    string       w;
    p = dvfs_pll(k);
    w = $sformatf("DVFS %0d", k);
    pll_timing(120, 4, 1, 2);
    dvfs_setup(k, SET_A);
    for (int i = 0; i < NUM_OPP; i++) opp(k, i, 8'(8'h40 + 8 * i), pset(i), NUM_OPP - 1 - i);
    // ---- PLL OFF ----
    pll_ctrl(p, 1'b0, 8'h00);
    wait_pll(p, arp_pll_ref::P_OFF, 3000, {w, ": PLL disabled"});
    n_en = env.drv.pll[p].n_enable;
    go(k, 1, "V1 F1", {w, ", PLL OFF: point 1 (relock first, stored)"});
    check_setting(p, SET_B, {w, ", PLL OFF, point 1"});
    go(k, 0, "F0 V0", {w, ", PLL OFF: point 0 (divider first, relock stored)"});
    check_setting(p, SET_A, {w, ", PLL OFF, point 0"});
    go(k, 2, "V2 F2", {w, ", PLL OFF: point 2 (the stored setting, divider only)"});
    check_setting(p, SET_A, {w, ", PLL OFF, point 2"});
    check(env.drv.pll[p].n_enable == n_en && env.pmu_vif.pll_en[p] === 1'b0, $sformatf(
          "%s: PLL enable rose while OFF with DVFS requests", w));
    fault_state(k, 1'b0, {w, ", PLL OFF"});
    // A software enable uses the setting of its own write
    pll_ctrl(p, 1'b1, SET_C);
    wait_pll(p, arp_pll_ref::P_LOCKED, 3000, {w, ": PLL enabled at C"});
    check_setting(p, SET_C, {w, ", PLL enabled"});
    wait_dvfs_clocks(k, 2, {w, ": PLL enabled, point 2"});
    go(k, 3, "V3 F3", {w, ", PLL locked: point 3 (relock at B)"});
    check_setting(p, SET_B, {w, ", point 3"});
    dvfs_evt_clear(k, 2'b11);
    pll_evt_clear(32'h00FF_FFFF);
    // ---- PLL in ERROR ----
    env.drv.pll[p].never_lock = 1'b1;
    pll_ctrl(p, 1'b1, SET_D);
    wait_pll(p, arp_pll_ref::P_ERROR, 3000, {w, ": PLL in ERROR"});
    check_setting(p, SET_D, {w, ", PLL in ERROR"});
    // Point 1: the ratio grows, the divider goes first; the relock is answered ok low: FAULT
    go(k, 1, "F1", {w, ", PLL ERROR: point 1 (divider first, then FAULT)"});
    fault_state(k, 1'b1, {w, ", PLL ERROR, point 1"});
    check_setting(p, SET_B, {w, ", PLL ERROR, point 1"});
    // A clear while still in ERROR: point 3 re-applied (setting B stored: divider only), then 1
    dvfs_clear_fault(k);
    go(k, -1, "V3 F3 F1 V1", {w, ", PLL ERROR: clear, re-apply, point 1"});
    fault_state(k, 1'b0, {w, ", PLL ERROR, cleared"});
    // Point 2: setting A, the ratio falls, the relock goes first: FAULT, no divider command
    nd = arp_pdt_probe_pkg::n_div_req[k];
    go(k, 2, "V2 F2", {w, ", PLL ERROR: point 2 (relock first, FAULT)"});
    fault_state(k, 1'b1, {w, ", PLL ERROR, point 2"});
    check(arp_pdt_probe_pkg::n_div_req[k] == nd, $sformatf(
          "%s: a divider command in a step whose relock failed first", w));
    check_setting(p, SET_A, {w, ", PLL ERROR, point 2"});
    // The PLL recovered by software, then the clear: point 1 re-applied (relock at B), then 2
    env.drv.pll[p].never_lock = 1'b0;
    pll_ctrl(p, 1'b1, SET_A);
    wait_pll(p, arp_pll_ref::P_LOCKED, 3000, {w, ": PLL recovered at A"});
    dvfs_clear_fault(k);
    go(k, -1, "V1 F1 V2 F2", {w, ", PLL recovered: clear, re-apply, point 2"});
    fault_state(k, 1'b0, {w, ", PLL recovered"});
    check_setting(p, SET_A, {w, ", end"});
    dvfs_evt_clear(k, 2'b11);
    pll_evt_clear(32'h00FF_FFFF);
  endtask

  task pdt_body();
    for (int k = 0; k < NUM_DVFS; k++) one_domain(k);
    chk.check_regs("end");
  endtask
endclass
