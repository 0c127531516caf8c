// Operating points at their reset values (specification: DVFS range, OPP_i reset: voltage code
// 0x40 + 8 i, PLL setting 0, ratio minus one NUM_OPP - 1 - i; adaptive voltage scaling: the
// effective code table is reset to the OPP_i reset codes, and with AVS disabled, its reset
// state, the controller drives the effective codes). No OPP_i, AVS or governor register is
// written: the domain's PLL is started at setting 0, the regulator timing is set, the domain's
// power domains go ON, then every point is requested in turn, down from the top and back up;
// the DVFS reference model checks each regulator code at the pins and each settled point against
// the register model's OPP_i reset values, and the clocks run at each point's ratio.
class arp_test_mut2_opprst extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task pdt_body();
    int unsigned k;
    k = 0;
    pll_start(dvfs_pll(k), 8'h00, $sformatf("DVFS %0d PLL", k));
    dvfs_timing(k, 8, 400);
    env.drv.vreg[k].ack_min = 2;
    env.drv.vreg[k].ack_max = 12;
    env.drv.vreg[k].rel_min = 1;
    env.drv.vreg[k].rel_max = 7;
    dvfs_power_up(k);
    for (int i = NUM_OPP - 1; i >= 0; i--) dvfs_go(k, i, $sformatf("reset point %0d", i));
    for (int i = 1; i < NUM_OPP; i++) dvfs_go(k, i, $sformatf("reset point %0d, going up", i));
    $display("MUT2 OPPRST: %0d points requested at their reset values", 2 * NUM_OPP - 1);
  endtask
endclass
