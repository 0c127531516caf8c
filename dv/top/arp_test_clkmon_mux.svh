// A PLL clock stopped during a clock mux switch, found by its monitor (specification: clock
// frequency monitors, rule 2 and the fallback; clock controller, the forced release; the
// requirements' corner case of a PLL failure during a mux switch): clock c0 switches from the
// reference clock to PLL NUM_PLL - 1 and clock c1 from the PLL to the reference clock; the PLL's
// clock stops with its lock still shown 0 to 22 cycles after the CLK_CFG writes. The monitor
// (window 64, FB_EN set) gives a no-edge fault, taken as a lock loss: the fallback completes
// through the forced release, the PLL restarts (its clock runs again at the new enable) and
// relocks; both switches complete, no pulse is shorter than allowed (runt monitors), c0 runs on
// the PLL and c1 on the reference clock, CLK_STATUS shows c0's source and ratio; then both switch
// back.
class arp_test_clkmon_mux extends arp_test_clkmon_base;
  localparam int unsigned W = 64;
  localparam int unsigned ACK_TO = 300;

  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task clk_set_halt(int unsigned c, int unsigned src, int unsigned div_m1);
    clk_set(c, src, div_m1);
    halt_win(c, W, ACK_TO, 80);
  endtask

  task cm_body();
    int unsigned        fc [$];
    int unsigned        p;
    int unsigned        c0;
    int unsigned        c1;
    int unsigned        nl;
    int unsigned        nn;
    int unsigned        dl [5];
    logic        [31:0] v;
    free_clocks(fc);
    p  = NUM_PLL - 1;
    c0 = fc[0];
    c1 = fc[fc.size()-1];
    dl = '{0, 4, 9, 15, 22};
    env.wr(REG_ACK_TIMEOUT, 32'(ACK_TO));
    pll_timing(1024, 4, 2, 2);
    env.drv.pll[p].lock_min       = 40;
    env.drv.pll[p].lock_max       = 80;
    env.drv.pll[p].may_halt       = 1'b1;
    env.drv.pll[p].cure_at_enable = 1'b1;
    clk_set_halt(c0, 0, 1);
    clk_set_halt(c1, 1 + p, 1);
    req(clk_pd(c0), 3);
    if (clk_pd(c1) != clk_pd(c0)) req(clk_pd(c1), 3);
    settle("clock domains ON");
    pll_start(p, 8'h42, "start");
    cm_nominal(p, W, 1, 1'b1);
    wait_dec(p, 4, "nominal");
    foreach (dl[i]) begin
      clk_set_halt(c0, 1 + p, 1);
      clk_set_halt(c1, 0, 2);
      env.wait_cycles(dl[i]);
      if (dl[i] <= 3) env.cov.hit_corner(4);
      nl = cm.n_loss[p];
      nn = cm.n_noedge[p];
      env.drv.pll[p].halt();
      wait_fault(p, 1'b1, 3, $sformatf("stop %0d cycles into the switch", dl[i]));
      check(cm.n_loss[p] == nl + 1, $sformatf(
            "stop %0d cycles into the switch: the fault not taken as a lock loss", dl[i]));
      wait_pll(p, arp_pll_ref::P_LOCKED, 4000, $sformatf("relock, stop %0d cycles in", dl[i]));
      wait_period(c0, 2 * nom_ps(p) / 1000.0, 2000, $sformatf("c0 on the PLL, %0d", dl[i]));
      wait_period(c1, 3 * REF_PERIOD_PS / 1000.0, 2000, $sformatf("c1 on ref, %0d", dl[i]));
      env.read(env.regs.clk_addr(c0, 4), v, 1'b0);
      check(v[2] == 1'b0 && v[7:4] == 4'(1 + p) && v[11:8] == 4'd1, $sformatf(
            "stop %0d cycles into the switch: CLK_STATUS[%0d] 0x%08h, expected PLL %0d ratio 2",
            dl[i],
            c0,
            v,
            p
            ));
      wait_dec(p, 4, $sformatf("judging after the relock, %0d", dl[i]));
      check(cm.n_noedge[p] == nn + 1, $sformatf(
            "stop %0d cycles in: %0d no-edge faults, expected 1", dl[i], cm.n_noedge[p] - nn));
      // And back
      clk_set_halt(c0, 0, 1);
      clk_set_halt(c1, 1 + p, 1);
      wait_period(c0, 2 * REF_PERIOD_PS / 1000.0, 2000, $sformatf("c0 back on ref, %0d", dl[i]));
      wait_period(c1, 2 * nom_ps(p) / 1000.0, 2000, $sformatf("c1 back on the PLL, %0d", dl[i]));
    end
    check(env.drv.pll[p].n_enable == 1 + $size(dl), $sformatf(
          "PLL %0d enabled %0d times, expected %0d", p, env.drv.pll[p].n_enable, 1 + $size(dl)));
    chk.check_regs("after the switches");
    cm_check(p, arp_cm_model::O_EVT, "end");
    check_irq("end");
    cm_disable(p);
  endtask
endclass
