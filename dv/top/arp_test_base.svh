// Base of the top-level tests: power-on reset, common set-up, tasks for requests, settling and
// status checks, and the final verdict (TEST PASSED, or $fatal after every failure is reported).
class arp_test_base;

  arp_env env;
  string  name;
  int     n_local_errors;
  bit     skip_pll_bringup;  // set by tests that start the PLLs themselves

  function new(arp_env env, string name);
    this.env         = env;
    this.name        = name;
    n_local_errors   = 0;
    skip_pll_bringup = 1'b0;
  endfunction

  virtual task body();
  endtask

  function void check(bit cond, string msg);
    if (!cond) begin
      n_local_errors++;
      $error("%s: %s", name, msg);
    end
  endfunction

  task run();
    $display("TEST %s configuration %s", name, CFG_NAME);
    env.run_loops();
    env.por();
    body();
    finish();
  endtask

  // Every clock device busy (no idle auto-gating), idle auto-gating off on every clock, devices
  // answering within a few cycles, switches acknowledging after a few cycles.
  task setup_default();
    // Software's first access after reset: the identification register
    env.rd(REG_ID);
    env.drv.set_dev_behaviour(0, 0, 3);
    env.drv.set_brg_behaviour(0, 0, 2);
    env.drv.set_clk_behaviour(0, 0, 2, 1'b0);
    env.drv.set_seg_behaviour(2, 6, 1, 4);
    for (int c = 0; c < NUM_CLK; c++) env.wr(env.regs.clk_addr(c, CLK_CFG), 32'h0000_0000);
    if (!skip_pll_bringup) pll_bringup();
  endtask

  // PLL bring-up: after power-on reset every PLL is off and a clock whose source is a PLL runs on
  // the reference clock until that PLL locks. Enables every PLL (setting 0) and waits until each
  // reports LOCKED with its clocks back on it.
  task pll_bringup(int unsigned max_polls = 200);
    logic                  [31:0] v;
    arp_pkg::arp_pll_sts_t        st;
    bit                           up;
    for (int p = 0; p < NUM_PLL; p++) begin
      env.wr(env.regs.pll_addr(p, arp_tb_reg_pkg::PLL_CTRL), 32'(1) << arp_tb_reg_pkg::PLL_CTRL_EN);
    end
    for (int p = 0; p < NUM_PLL; p++) begin
      up = 1'b0;
      for (int n = 0; n < max_polls && !up; n++) begin
        env.read(env.regs.pll_addr(p, arp_tb_reg_pkg::PLL_STATUS), v, 1'b0);
        st = arp_pkg::arp_pll_sts_t'(v[$bits(arp_pkg::arp_pll_sts_t)-1:0]);
        up = (st.state == arp_pkg::PLL_ST_LOCKED) && !st.fallback;
      end
      check(up, $sformatf("PLL %0d not locked after %0d status reads", p, max_polls));
    end
  endtask

  task req(int unsigned d, int m);
    env.wr(env.regs.pd_addr(d, PD_REQ), 32'(m));
  endtask

  task settle(string what, int unsigned timeout = 20000);
    env.wait_settled(timeout, what);
  endtask

  // Writes a dependency row: expected PSLVERR comes from the model.
  task dep(int unsigned child, logic [31:0] parents, output bit err);
    arp_apb_txn t;
    env.write(env.regs.pd_addr(child, PD_DEP), parents, 4'hF, 0, t);
    err = t.err;
  endtask

  task finish();
    int unsigned e;
    string       msg;
    env.wait_cycles(20);
    env.cov.report(name, get_cov_path());
    e = env.total_errors() + n_local_errors + env.pmu_vif.n_runt_total;
    msg = $sformatf(
        "SUMMARY %s: %0d transitions checked, %0d denied, %0d APB transfers",
        name,
        env.sb.n_records,
        env.sb.n_deny_records,
        env.apb.n_xfer
    );
    msg = {
      msg,
      $sformatf(
          {
            " (max wait states: posted %0d, other %0d), model states per domain up to %0d,",
            " %0d errors"
          },
          env.apb.max_wait_posted,
          env.apb.max_wait_other,
          env.model.max_hyp,
          e
      )
    };
    $display("%s", msg);
    if (e != 0) begin
      msg = $sformatf(
          "%s: %0d errors (scoreboard %0d, model %0d, APB %0d, reads %0d,",
          name,
          e,
          env.sb.n_errors,
          env.model.n_errors,
          env.apb.n_err_mismatch,
          env.n_read_mismatch
      );
      msg = {
        msg, $sformatf(" test %0d, runt pulses %0d)", n_local_errors, env.pmu_vif.n_runt_total)
      };
      $error("%s", msg);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  endtask

  function string get_cov_path();
    string p;
    if ($value$plusargs("COV_FILE=%s", p)) return p;
    return "";
  endfunction
endclass
