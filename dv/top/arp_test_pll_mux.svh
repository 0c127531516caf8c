// PLL lock loss during a clock mux switch (a corner case of the requirements; specification:
// PLL manager, FB_ENTER, and the clock generator's forced release): a clock switching from the
// reference clock to a PLL (and one switching from the PLL to the reference clock) while the PLL
// loses its lock, with its clock stopped, at several delays after the CLK_CFG write. Every switch
// completes, no pulse is shorter than allowed (clock monitors), the clocks run on the reference
// clock during the relock and on the PLL after it; CLK_STATUS shows the source and ratio in use.
class arp_test_pll_mux extends arp_pdt_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  // CLK_CFG write of clock c with the run window of a PLL that may stop set at once (clk_set
  // alone sets the window of the new setting, too short while a fallback may be in flight)
  task clk_set_stop(int unsigned c, int unsigned src, int unsigned div_m1);
    clk_set(c, src, div_m1);
    stop_win(c, 300, 80);
  endtask

  task pdt_body();
    int unsigned        n;
    int unsigned        nl;
    int unsigned        fc [$];
    int unsigned        c0;
    int unsigned        c1;
    int unsigned        p;
    logic        [31:0] v;
    free_clocks(fc);
    p  = NUM_PLL - 1;
    c0 = fc[0];
    c1 = fc[fc.size()-1];
    env.wr(REG_ACK_TIMEOUT, 32'd300);
    pll_timing(1024, 4, 2, 2);
    env.drv.pll[p].lock_min      = 40;
    env.drv.pll[p].lock_max      = 80;
    env.drv.pll[p].stop_unlocked = 1'b1;
    start_stop_driver(p);
    clk_set(c0, 0, 1);
    if (c1 != c0) clk_set(c1, 1 + p, 1);
    stop_win(c0, 300, 80);
    stop_win(c1, 300, 80);
    req(clk_pd(c0), 3);
    if (c1 != c0) req(clk_pd(c1), 3);
    settle("clock domains ON");
    pll_start(p, 8'h42, "start");
    for (int dly = 0; dly < 24; dly += 3) begin
      // c0: reference -> PLL, c1: PLL -> reference, the loss dly cycles after the writes
      clk_set_stop(c0, 1 + p, 1);
      if (c1 != c0) clk_set_stop(c1, 0, 2);
      env.wait_cycles(dly);
      if (dly <= 3) env.cov.hit_corner(4);
      // The loss: the model sees it after the filter, then the relock
      nl = chk.pll.n_loss[p];
      env.drv.pll[p].lose_lock(0);
      n = 0;
      while (chk.pll.n_loss[p] == nl && n < 200) begin
        env.wait_cycles(1);
        n++;
      end
      check(chk.pll.n_loss[p] != nl, $sformatf("loss %0d cycles in: no lock loss seen", dly));
      wait_pll(p, arp_pll_ref::P_LOCKED, 4000, $sformatf("relock, loss %0d cycles in", dly));
      wait_period(c0, 2 * src_period_ps(1 + p) / 1000.0, 2000, $sformatf("c0 on PLL, %0d", dly));
      if (c1 != c0)
        wait_period(c1, 3 * REF_PERIOD_PS / 1000.0, 2000, $sformatf("c1 on ref, %0d", dly));
      env.read(env.regs.clk_addr(c0, 4), v, 1'b0);
      check(v[2] == 1'b0 && v[7:4] == 4'(1 + p) && v[11:8] == 4'd1, $sformatf(
            "loss %0d cycles into the switch: CLK_STATUS[%0d] 0x%08h, expected PLL %0d ratio 2",
            dly,
            c0,
            v,
            p
            ));
      // And back
      clk_set_stop(c0, 0, 1);
      if (c1 != c0) clk_set_stop(c1, 1 + p, 1);
      wait_period(c0, 2 * REF_PERIOD_PS / 1000.0, 2000, $sformatf("c0 back on ref, %0d", dly));
      if (c1 != c0)
        wait_period(c1, 2 * src_period_ps(1 + p) / 1000.0, 2000, $sformatf("c1 back, %0d", dly));
    end
    end_stop_driver(p);
    chk.check_regs("after the switches");
  endtask
endclass
