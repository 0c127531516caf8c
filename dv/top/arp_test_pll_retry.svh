// The driver's PLL enable retried after a lock error (specification: PLL manager, ERROR: "enable
// 1 starts a new attempt"; registers, access classes, "Read behind a command": a driver that
// writes a command and then polls its status sees the command from the first read on). The
// driver's arp_pmu_pll_enable is mirrored here step by step in SystemVerilog: write PLL_CTRL with
// enable and the setting, then poll PLL_STATUS: the error bit gives ARP_PMU_ERR_PLL; LOCKED with
// request pending low and the setting in use gives ARP_PMU_OK; max_polls reads without either
// give ARP_PMU_ERR_TIMEOUT. (The C driver itself is not run: Verilator 5.052 rejects timing
// controls in a DPI-exported task, so the driver's accessors cannot call the bench's APB tasks.)
// The PLL model fails the first lock attempt (lock timeout, no retry left: ERROR) and locks on the
// next; the sequence, four times from a PLL in OFF with a new setting each time: the enable
// returns the lock error, and the retry, the documented way out of ERROR, must return OK. The
// first poll of each call is the read right behind the write, timed by arp_order_pair.
class arp_test_pll_retry extends arp_pdt_base;
  localparam int ArpPmuOk = 0;
  localparam int ArpPmuErrTimeout = -3;
  localparam int ArpPmuErrPll = -8;
  localparam int unsigned MaxPolls = 400;
  localparam int unsigned LockTimeout = 200;
  localparam int unsigned Rounds = 4;

  arp_order_pair o;
  int unsigned   n_retry_ok;

  function new(arp_env env, string name);
    super.new(env, name);
    o          = new(env, name);
    n_retry_ok = 0;
  endfunction

  // arp_pmu_pll_enable(pmu, p, setting, max_polls): rc, and the status reads it made
  task drv_pll_enable(int unsigned p, logic [7:0] setting, int unsigned max_polls, output int rc,
                      output int unsigned polls, input string what);
    logic [31:0] v;
    int          g;
    rc    = ArpPmuErrTimeout;
    polls = 0;
    o.start();
    pll_ctrl(p, 1'b1, setting);
    for (int unsigned n = 0; n < max_polls; n++) begin
      if (n == 0) begin
        o.read_behind(chk.regs.pll_addr(p, arp_pdt_regs::PLL_CTRL), chk.regs.pll_addr(
                      p, arp_pdt_regs::PLL_STATUS), v, g, {what, ": first poll"}, 1'b0);
      end else begin
        env.read(chk.regs.pll_addr(p, arp_pdt_regs::PLL_STATUS), v, 1'b0);
      end
      polls++;
      if (v[5]) begin
        rc = ArpPmuErrPll;
        break;
      end
      if (v[2:0] == arp_pkg::PLL_ST_LOCKED && !v[6] && v[14:7] == setting) begin
        rc = ArpPmuOk;
        break;
      end
    end
    $display("PLL RETRY %s: %s: rc %0d after %0d status reads (last 0x%08h, state %0d)", name,
             what, rc, polls, v, v[2:0]);
  endtask

  task pdt_body();
    int unsigned p;
    int          rc;
    int unsigned polls;
    p = NUM_PLL - 1;
    pll_timing(LockTimeout, 4, 0, 2);
    for (int unsigned i = 0; i < Rounds; i++) begin
      logic  [7:0] s;
      string       w;
      s                            = 8'(8'h11 * (i + 1));
      w                            = $sformatf("round %0d", i);
      // The first attempt never locks; no retry: ERROR
      env.drv.pll[p].fail_attempts = 1;
      drv_pll_enable(p, s, MaxPolls, rc, polls, {w, ": enable"});
      check(rc == ArpPmuErrPll, $sformatf(
            "%s: enable with a failing lock attempt returned %0d, expected the lock error %0d",
            w,
            rc,
            ArpPmuErrPll
            ));
      wait_pll(p, arp_pll_ref::P_ERROR, 2000, {w, ": ERROR"});
      // The retry: the next attempt locks
      drv_pll_enable(p, s, MaxPolls, rc, polls, {w, ": retry"});
      check(rc == ArpPmuOk, $sformatf(
            "%s: the retry out of ERROR returned %0d, expected ARP_PMU_OK (the PLL locks)", w, rc));
      if (rc == ArpPmuOk) n_retry_ok++;
      wait_pll(p, arp_pll_ref::P_LOCKED, 4000, {w, ": locked"});
      // Back to OFF for the next round
      pll_ctrl(p, 1'b0, 8'h00);
      wait_pll(p, arp_pll_ref::P_OFF, 2000, {w, ": disabled"});
    end
    $display("PLL RETRY %s: %0d of %0d retries returned OK", name, n_retry_ok, Rounds);
    o.report();
    n_local_errors += o.n_errors;
  endtask
endclass
