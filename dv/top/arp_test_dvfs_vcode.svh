// Software raising the voltage code of the operating point in use (specification: DVFS
// controller, operating points and steps; DVFS controller microarchitecture, readings): table
// writes are never refused, a write to the point in use starts no step and takes effect at the
// next step that targets it, and voltage up is decided against the code acknowledged at the
// pins, so a rewritten code of the voltage point never lets a frequency step start above the
// voltage the rail carries. Per DVFS domain, on the reset-style table (code 0x40 + 8 i):
// - at point 1 (rail 0x48) its code is raised to the code of point 2: no step; a request for
//   point 2 raises the voltage to point 2's code first (it is above the acknowledged 0x48, not
//   above the table's new code of the voltage point), then the frequency;
// - at point 2 its code is raised above point 3's: a request for point 3 raises the voltage
//   first in the same way (Phone and Bring-up both have a point 3);
// - point 2 requested again from point 3: the rewritten code applies, above the rail, so the
//   voltage rises before the frequency falls;
// - the code of point 2 restored while in use (no step), then point 0: frequency, then voltage.
// An independent watcher holds every divider command against the regulator model's last
// acknowledged code: the code of the point being set must not be above it. The checker's rail
// check, which holds every clock to the table as it stands, is off from each rewrite until the
// voltage step that follows it has been acknowledged (a point in use whose code was raised runs
// above its new code until then, as the specification allows).
class arp_test_dvfs_vcode extends arp_pdt_base;
  bit          watch_on;
  int unsigned n_div_checked;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  // Every divider command of DVFS domain k: the point whose ratio it sets must have a code at or
  // below the rail acknowledged at the pins (the regulator model)
  task div_watch(int unsigned k);
    logic q;
    q = 1'b0;
    while (watch_on) begin
      @(posedge env.pmu_vif.aon_clk);
      #(1ns);
      if (arp_pdt_probe_pkg::div_req[k] === 1'b1 && q !== 1'b1) begin
        int unsigned m1;
        m1 = arp_pdt_probe_pkg::div_m1[k];
        for (int i = 0; i < NUM_OPP; i++) begin
          if (chk.dvfs.div_m1(k, i) != m1) continue;
          n_div_checked++;
          check(env.drv.vreg[k].rail_known && chk.dvfs.vcode(k, i) <= env.drv.vreg[k].rail,
                $sformatf(
                "DVFS %0d: frequency step to point %0d (code 0x%02h) with the rail at 0x%02h",
                k,
                i,
                chk.dvfs.vcode(
                    k, i
                ),
                env.drv.vreg[k].rail
                ));
        end
      end
      q = arp_pdt_probe_pkg::div_req[k];
    end
  endtask

  // Point i of domain k with voltage code code (setting 0x10, the ratio of the reset table)
  task set_code(int unsigned k, int unsigned i, logic [7:0] code);
    opp(k, i, code, 8'h10, NUM_OPP - 1 - i);
  endtask

  // Requests point i and checks the steps the model followed (the specification's order, given
  // by the caller) and the regulator handshakes at the pins
  task go(int unsigned k, int unsigned i, string exp, int unsigned n_vreg, string what);
    int unsigned n0;
    string       got;
    n0 = env.drv.vreg[k].n_req;
    dvfs_go(k, i, what);
    got = steps(k);
    check(got == exp, $sformatf("%s: steps '%s', expected '%s'", what, got, exp));
    check(env.drv.vreg[k].n_req - n0 == n_vreg, $sformatf(
          "%s: %0d regulator handshakes, expected %0d", what, env.drv.vreg[k].n_req - n0, n_vreg));
    chk.check_regs(what);
  endtask

  // A write to the point in use starts nothing: no regulator request, no divider command
  task no_step(int unsigned k, string what);
    int unsigned nv;
    int unsigned nd;
    nv = env.drv.vreg[k].n_req;
    nd = arp_pdt_probe_pkg::n_div_req[k];
    env.wait_cycles(300);
    check(env.drv.vreg[k].n_req == nv && arp_pdt_probe_pkg::n_div_req[k] == nd, $sformatf(
          "%s: a step started after a write to the point in use", what));
    check(steps(k) == "", $sformatf("%s: the model saw a step", what));
  endtask

  task pdt_body();
    watch_on      = 1'b1;
    n_div_checked = 0;
    for (int k = 0; k < NUM_DVFS; k++) begin
      automatic int unsigned kk = k;
      fork
        div_watch(kk);
      join_none
    end
    for (int k = 0; k < NUM_DVFS; k++) begin
      string w;
      w = $sformatf("DVFS %0d", k);
      dvfs_setup(k, 8'h10);
      go(k, 1, "V1 F1", 1, {w, ": point 1"});
      // The code of point 1, in use, raised to point 2's
      chk.volt_check_en = 1'b0;
      set_code(k, 1, 8'h50);
      no_step(k, {w, ": code of point 1 raised while in use"});
      go(k, 2, "V2 F2", 1, {w, ": point 2 after point 1's code was raised"});
      chk.volt_check_en = 1'b1;
      // The code of point 2, in use, raised above point 3's
      chk.volt_check_en = 1'b0;
      set_code(k, 2, 8'h60);
      no_step(k, {w, ": code of point 2 raised while in use"});
      go(k, 3, "V3 F3", 1, {w, ": point 3 after point 2's code was raised"});
      chk.volt_check_en = 1'b1;
      // Back to point 2: its new code is above the rail, so the voltage rises first
      go(k, 2, "V2 F2", 1, {w, ": point 2 with its raised code"});
      // The code restored while in use (no step), then down to point 0
      set_code(k, 2, 8'h50);
      no_step(k, {w, ": code of point 2 restored while in use"});
      set_code(k, 1, 8'h48);
      go(k, 0, "F0 V0", 1, {w, ": point 0"});
      dvfs_evt_clear(k, 2'b11);
    end
    watch_on = 1'b0;
    env.wait_cycles(2);
    check(n_div_checked >= 5 * NUM_DVFS, $sformatf(
          "%0d divider commands checked against the rail, expected at least %0d",
          n_div_checked,
          5 * NUM_DVFS
          ));
    $display("PDT VCODE %s: %0d divider commands checked against the acknowledged rail", name,
             n_div_checked);
  endtask
endclass
