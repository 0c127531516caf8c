// Staged reset release across power domains that power up together (the reset controller
// section: a reset domain may release when it is not held and every reset domain of a lower
// stage that is not held is released and acknowledged; stages order reset domains of every power
// domain, not only within one). Power domains A = 1 and B = 2 are requested ON in consecutive
// writes. Every reset domain of B has stage 1 and releases in a slow clock (clock 2, the
// reference clock at ratio 16: 64 ns), every reset domain of A has stage 4 and releases in the
// reference clock at ratio 1 (4 ns); the other reset domains stage 0 (their power domains stay
// OFF, so they are held and block nothing). A's power-up is delayed against B's by an LGC_ON
// delay swept from 0 to 120 cycles, so that A becomes ready to release before B is, while B's
// release is in flight, and after it.
// Check, for every run and every pair (rA of A, rB of B), on exact rst_no edge times: rA does not
// rise in (t_rB - 52 ns, t_rB + 5 ns]. Reasoning: B's release synchronizer needs two edges of
// its 64 ns clock after B's release decision, so B's decision is at least 64 ns before t_rB; A's
// release takes at most 12 ns after A's decision (aon flop, two edges of a 4 ns clock). If A
// decided before B's decision (B still held), t_rA <= t_rB - 52 ns; if after, A must wait for B
// to be released and acknowledged back in aon_clk, so t_rA > t_rB + 5 ns. Coverage: some run
// must show A released first by more than 52 ns and some run A released within 40 ns after B
// (A waited for B's acknowledge), so the sweep reached the case the rule decides.
class arp_test_rststage_pd extends arp_clkrst_base;
  localparam int unsigned PdDly0 = 'h20;
  localparam realtime WinLo = 52.0;  // ns before t_rB
  localparam realtime WinHi = 5.0;  // ns after t_rB
  localparam realtime WaitMax = 40.0;

  function new(arp_env env);
    super.new(env, "rststage_pd");
  endfunction

  task body();
    int unsigned a;
    int unsigned b;
    int unsigned ra      [$];
    int unsigned rb      [$];
    int          n_first;
    int          n_wait;
    int          n_after;
    env.watchdog_cycles = 150000;
    setup_default();
    start_rst_recorder();
    a = 1;
    b = 2;
    dom_resets(a, ra);
    dom_resets(b, rb);
    check(ra.size() > 0 && rb.size() > 0, "topology: a power domain without reset domains");
    for (int r = 0; r < NUM_RST; r++) set_stage(r, 0);
    foreach (ra[i]) set_stage(ra[i], 4);
    foreach (rb[i]) set_stage(rb[i], 1);
    // B's reset domains release in clock 2 (every reset domain r runs on clock r % NUM_PD)
    foreach (rb[i]) check(rst_clk(rb[i]) == b, "topology: a reset domain of B not on clock 2");
    set_clk(b, 0, 15, 1'b0, 0);
    n_first = 0;
    n_wait  = 0;
    n_after = 0;
    for (int unsigned dly = 0; dly <= 120; dly += 3) begin
      env.wr(env.regs.pd_addr(a, PdDly0), {16'd0, 8'(dly), 8'd0});
      clear_rst_rec();
      req(b, 3);
      req(a, 3);
      settle($sformatf("A delayed by %0d: both ON", dly));
      foreach (ra[i]) begin
        foreach (rb[j]) begin
          realtime ta;
          realtime tb;
          ta = rst_rise_t[ra[i]];
          tb = rst_rise_t[rb[j]];
          check(rst_n_rise[ra[i]] == 1 && rst_n_rise[rb[j]] == 1, $sformatf(
                "A delayed by %0d: reset domains %0d and %0d released %0d and %0d times",
                dly,
                ra[i],
                rb[j],
                rst_n_rise[ra[i]],
                rst_n_rise[rb[j]]
                ));
          check(!(ta > tb - WinLo && ta <= tb + WinHi), $sformatf(
                {
                  "A delayed by %0d: reset domain %0d (stage 4) released at %.3f ns, %.3f ns ",
                  "after reset domain %0d (stage 1): between B's release decision and its ",
                  "acknowledge"
                },
                dly,
                ra[i],
                ta,
                ta - tb,
                rb[j]
                ));
          if (ta <= tb - WinLo) n_first++;
          else if (ta > tb + WinHi && ta <= tb + WaitMax) n_wait++;
          else if (ta > tb + WaitMax) n_after++;
        end
      end
      $display("STAGE %s: A delayed by %0d: A released at %.1f ns, B at %.1f ns (%.1f)", CFG_NAME,
               dly, rst_rise_t[ra[0]], rst_rise_t[rb[0]], rst_rise_t[ra[0]] - rst_rise_t[rb[0]]);
      req(a, 0);
      req(b, 0);
      settle($sformatf("A delayed by %0d: both OFF", dly));
    end
    $display("STAGE %s: pairs with A first %0d, A waiting for B %0d, A well after B %0d", CFG_NAME,
             n_first, n_wait, n_after);
    check(n_first > 0, "no run released A before B was ready (the sweep starts too late)");
    check(n_wait > 0, "no run had A wait for B's release (the sweep missed the ordered case)");
    env.check_status();
  endtask
endclass
