// Debug power request under dynamic mode (specification: debug power requests, behaviour:
// dynamic-mode decisions do not remove the domain's power while the request is high; the clock
// controller's idle auto-gating is not affected): domain D in dynamic mode, floor OFF, its
// devices inactive, settles OFF; the debug request brings it ON (acknowledge) and it stays ON for
// 2,000 cycles with no activity; after the request falls its own decision takes it back OFF.
// Cycle budget: 4,000 cycles per transition.
class arp_test_dbg_dyn extends arp_test_wkup_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    int unsigned d;
    d = NUM_PD - 1;
    wkdv_setup();
    all_inactive();
    set_ctrl(d, 1'b1, ModeOff, 16);
    settle("dynamic-mode domain idle");
    wait_mode(d, ModeOff, "dynamic-mode domain with no activity");
    dbg_set(d, 1'b1);
    wait_ack(d, 1'b1, 4000, "acknowledge of the request under dynamic mode");
    for (int i = 0; i < 2000; i++) begin
      env.wait_cycles(1);
      if (!env.mon.pin_on(d) || env.pmu_vif.dbg_ack[d] !== 1'b1) begin
        check(1'b0, $sformatf("PD%0d left ON under the debug request in dynamic mode", d));
        break;
      end
    end
    dbg_set(d, 1'b0);
    wait_ack(d, 1'b0, 4, "acknowledge fall after the request fell");
    wait_mode(d, ModeOff, "dynamic-mode domain back OFF after the request fell");
    settle("request released");
    check(dbg.c_dyn > 0, "no request under dynamic mode (cover point)");
    env.check_status();
    wkdv_finish();
  endtask
endclass
