// Base of the top-level tests: power-on reset, common set-up, tasks for requests, settling and
// status checks, and the final verdict (TEST PASSED, or $fatal after every failure is reported).
// Cycle budget: every wait of a test is bounded in aon_clk cycles. A bounded wait (env.wait_cycles,
// `ARP_WAIT_UNTIL, settle and the helpers on them) ends by its own count, and one that runs out
// ends the test naming what it waited for; an APB transfer is bounded by the APB agent; and the
// test's own code between them (its loops on pins) may go at most StallCycles cycles without a
// bounded wait or a finished APB transfer. So a test's budget is what its stimulus sums to, and
// a hang costs no more than the wait it hangs in. env.watchdog_cycles still caps the whole test.

// Waits until COND holds, at most MAX aon_clk cycles (COND is tested before each cycle and after
// the last); past them the test fails and ends, naming WHAT. A macro, since a task cannot take an
// expression to evaluate again every cycle. For a test class (env, wait_expired).
`define ARP_WAIT_UNTIL(COND, MAX, WHAT) \
  begin \
    longint unsigned arp_wait_n; \
    arp_wait_n = 0; \
    env.drv.wait_begin(WHAT); \
    while (!(COND) && arp_wait_n < (MAX)) begin \
      env.wait_cycles(1); \
      arp_wait_n++; \
    end \
    env.drv.wait_end(WHAT); \
    if (!(COND)) wait_expired(WHAT, MAX); \
  end

class arp_test_base;
  // Cycles of the test's own code with no bounded wait and no APB transfer ended (finish prints
  // the test's longest such stretch)
  localparam longint unsigned StallCycles = 20000;

  arp_env env;
  string  name;
  int     n_local_errors;
  bit     skip_pll_bringup;  // set by tests that start the PLLs themselves
  longint max_stall;  // the longest stretch of the test's own code (see StallCycles)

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
    fork
      stall_watchdog();
    join_none
    env.por();
    body();
    finish();
  endtask

  // A bounded wait ran out (`ARP_WAIT_UNTIL and the helpers): the test fails and ends here.
  // detail: what the wait's models showed at the end.
  task wait_expired(string what, longint unsigned max_cycles, string detail = "");
    n_local_errors++;
    $error("WAIT %s: %s not reached within %0d aon_clk cycles%s", name, what, max_cycles,
           detail == "" ? "" : {": ", detail});
    finish();
  endtask

  // Ends the test once its own code runs StallCycles cycles with no bounded wait in progress
  // and no APB transfer ended
  task stall_watchdog();
    longint      n;
    int unsigned x;
    n         = 0;
    x         = env.apb.n_xfer;
    max_stall = 0;
    forever begin
      @(negedge env.pmu_vif.aon_clk);
      if (env.drv.n_waiting != 0 || env.apb.n_xfer != x) begin
        n = 0;
        x = env.apb.n_xfer;
      end else begin
        n++;
        if (n > max_stall) max_stall = n;
        if (n > StallCycles) begin
          $error("STALL %s: %0d aon_clk cycles with no bounded wait and no APB transfer ended, %s",
                 name, StallCycles, env.drv.wait_text());
          $fatal(1, "TEST FAILED");
        end
      end
    end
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
      string what;
      what = $sformatf("PLL %0d locked at bring-up (up to %0d status reads)", p, max_polls);
      up   = 1'b0;
      env.drv.wait_begin(what);
      for (int n = 0; n < max_polls && !up; n++) begin
        env.read(env.regs.pll_addr(p, arp_tb_reg_pkg::PLL_STATUS), v, 1'b0);
        st = arp_pkg::arp_pll_sts_t'(v[$bits(arp_pkg::arp_pll_sts_t)-1:0]);
        up = (st.state == arp_pkg::PLL_ST_LOCKED) && !st.fallback;
      end
      env.drv.wait_end(what);
      check(up, $sformatf("PLL %0d not locked after %0d status reads", p, max_polls));
    end
  endtask

  task req(int unsigned d, int m);
    env.wr(env.regs.pd_addr(d, PD_REQ), 32'(m));
  endtask

  task settle(string what, int unsigned timeout = 20000);
    string w;
    w = $sformatf("every domain settled (%s; up to %0d cycles)", what, timeout);
    env.drv.wait_begin(w);
    env.wait_settled(timeout, what);
    env.drv.wait_end(w);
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
    $display("%s", $sformatf(
                       {"READ WINDOWS %s: CLK_STATUS compared settled %0d, inside a change %0d; ",
                        "PD_STATUS busy compared from the pins %0d"}, name,
                         env.model.reads.n_clk_settled, env.model.reads.n_clk_window,
                         env.model.reads.n_busy_pins));
    $display(
        "CYCLES %s: %0d aon_clk cycles, longest stretch of the test's own code %0d (limit %0d)",
        name, env.cycle(), max_stall, StallCycles);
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
