// Corner cases of the requirements reachable with the units built: a parent OFF request and a
// child ON request landing as close together as the register port allows (back-to-back posted
// writes reach the dispatcher in consecutive aon_clk cycles), in both orders; and a deny after
// other devices have accepted (expander: the last slot denies after the others accepted;
// sequencer: the last slot of the chain denies).
class arp_test_corner extends arp_test_base;
  function new(arp_env env);
    super.new(env, "corner");
  endfunction

  task body();
    bit e;
    int pairs;
    setup_default();
    pairs = (NUM_PD >= 8) ? 4 : 1;
    // Child 2k+1 depends on parent 2k
    for (int k = 0; k < pairs; k++) dep(2 * k + 1, 32'(1) << (2 * k), e);
    // Parent ON, child OFF; then parent OFF and child ON back to back
    for (int k = 0; k < pairs; k++) req(2 * k, 3);
    settle("parents ON");
    for (int k = 0; k < pairs; k++) begin
      req(2 * k, 0);
      req(2 * k + 1, 3);
    end
    env.cov.hit_corner(2);
    settle("parent OFF then child ON, back to back");
    env.check_status();
    // Both down, then child ON and parent OFF back to back (other order)
    for (int k = 0; k < pairs; k++) req(2 * k + 1, 0);
    settle("children OFF");
    for (int k = 0; k < pairs; k++) req(2 * k, 3);
    settle("parents ON again");
    for (int k = 0; k < pairs; k++) begin
      req(2 * k + 1, 3);
      req(2 * k, 0);
    end
    env.cov.hit_corner(2);
    settle("child ON then parent OFF, back to back");
    env.check_status();
    for (int k = 0; k < pairs; k++) req(2 * k + 1, 0);
    settle("all OFF");
    env.check_status();
    // Deny after the other devices accepted, both distributor modes
    for (int dm = 0; dm < 2; dm++) begin
      int unsigned d;
      d = NUM_PD - 1;
      env.wr(env.regs.pd_addr(d, PD_CTRL), 32'(dm << 1));
      req(d, 3);
      settle("ON before the deny");
      for (int s = 0; s < NUM_SLOT; s++) begin
        env.drv.qdev[d][s].force_next = (s == NUM_SLOT - 1) ? 1 : 0;
        env.drv.pdev[d][s].force_next = (s == NUM_SLOT - 1) ? 1 : 0;
        env.drv.qdev[d][s].lat_min    = (s == NUM_SLOT - 1) ? 8 : 0;
        env.drv.qdev[d][s].lat_max    = (s == NUM_SLOT - 1) ? 8 : 0;
        env.drv.pdev[d][s].lat_min    = (s == NUM_SLOT - 1) ? 8 : 0;
        env.drv.pdev[d][s].lat_max    = (s == NUM_SLOT - 1) ? 8 : 0;
      end
      req(d, 0);
      settle("deny after acceptance");
      env.check_status();
      env.drv.set_dev_behaviour(0, 0, 3);
      req(d, 0);
      settle("OFF");
    end
    check(env.cov.corner[1] >= 2, "no deny after partial acceptance seen in both modes");
  endtask
endclass
