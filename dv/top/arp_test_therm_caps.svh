// Caps lowering and releasing the operating point of the mapped DVFS domains (specification:
// thermal manager, caps; DVFS controller, effective target): each DVFS domain requests its top
// point; a sensor mapped to some domains goes warm, then hot, then back to normal; the mapped
// domains step down to the warm cap, the hot cap and back to the requested point, the others do
// not move; a disabled sensor no longer caps; the cap applies at the next step.
class arp_test_therm_caps extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task expect_points(int exp[NUM_DVFS], string what);
    for (int k = 0; k < NUM_DVFS; k++) begin
      wait_dvfs(k, 8000, what);
      check(chk.dvfs.freq[k] == exp[k] && chk.dvfs.volt[k] == exp[k], $sformatf(
            "%s: DVFS %0d at point %0d/%0d, expected %0d (specification: min(requested, cap))",
            what,
            k,
            chk.dvfs.volt[k],
            chk.dvfs.freq[k],
            exp[k]
            ));
    end
  endtask

  task pdt_body();
    logic [31:0] map;
    int          exp [NUM_DVFS];
    int          wc;
    int          hc;
    for (int k = 0; k < NUM_DVFS; k++) dvfs_setup(k, 8'h10);
    therm_setup(8'h00, 0, 50, 400, 300, 500, 600, 1000);
    // Sensor 0 caps the even DVFS domains, the last sensor caps domain 0 only
    map = '0;
    for (int k = 0; k < NUM_DVFS; k += 2) map[k] = 1'b1;
    map[4*(NUM_SENSOR-1)] = 1'b1;
    th_map(map);
    wc = NUM_OPP - 2;
    hc = 1;
    for (int k = 0; k < NUM_DVFS; k++) th_cap(k, wc, hc);
    th_ctrl(8'h01 | 8'(1 << (NUM_SENSOR - 1)), 0);
    for (int k = 0; k < NUM_DVFS; k++) dvfs_req(k, NUM_OPP - 1);
    for (int k = 0; k < NUM_DVFS; k++) exp[k] = NUM_OPP - 1;
    expect_points(exp, "normal");
    // Warm on sensor 0: even domains to the warm cap
    env.drv.ts[0].set_temp(520);
    for (int k = 0; k < NUM_DVFS; k++) exp[k] = (k % 2 == 0) ? wc : NUM_OPP - 1;
    env.wait_cycles(200);
    expect_points(exp, "sensor 0 warm");
    chk.check_regs("warm cap");
    // Hot: the hot cap
    env.drv.ts[0].set_temp(650);
    for (int k = 0; k < NUM_DVFS; k++) exp[k] = (k % 2 == 0) ? hc : NUM_OPP - 1;
    env.wait_cycles(200);
    expect_points(exp, "sensor 0 hot");
    // A request below the cap is followed; above it, capped
    dvfs_req(0, 0);
    exp[0] = 0;
    expect_points(exp, "request below the cap");
    dvfs_req(0, NUM_OPP - 1);
    exp[0] = hc;
    expect_points(exp, "request above the cap");
    chk.check_regs("hot cap");
    // The last sensor warm as well; sensor 0 back to normal: domain 0 keeps the warm cap
    env.drv.ts[NUM_SENSOR-1].set_temp(530);
    env.drv.ts[0].set_temp(300);
    for (int k = 0; k < NUM_DVFS; k++) exp[k] = (k == 0) ? wc : NUM_OPP - 1;
    env.wait_cycles(200);
    expect_points(exp, "sensor 0 normal, last sensor warm");
    // The last sensor disabled: no cap left
    th_ctrl(8'h01, 0);
    exp[0] = NUM_OPP - 1;
    env.wait_cycles(100);
    expect_points(exp, "last sensor disabled");
    chk.check_regs("caps released");
  endtask
endclass
