// Debug power request while software asks for OFF (specification: debug power requests,
// behaviour: software requests do not remove the domain's power while the request is high): the
// debug request brings domain D ON (acknowledge); software then requests OFF and MEM_RET: D stays
// ON with the acknowledge high for 1,500 cycles (the model's states and the acknowledge are
// compared every cycle, the pins checked here); after the request falls D goes to the requested
// modes and settles at MEM_RET, the last request. Cycle budget: 4,000 cycles per transition.
class arp_test_dbg_swoff extends arp_test_wkup_base;
  function new(arp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    int unsigned d;
    d = NUM_PD - 1;
    wkdv_setup();
    dbg_set(d, 1'b1);
    wait_ack(d, 1'b1, 4000, "acknowledge of the request");
    sw_req(d, ModeOff);
    sw_req(d, ModeMemRet);
    for (int i = 0; i < 1500; i++) begin
      env.wait_cycles(1);
      if (!env.mon.pin_on(d) || env.pmu_vif.dbg_ack[d] !== 1'b1) begin
        check(1'b0, $sformatf("PD%0d left ON (or its acknowledge fell) under the debug request", d
              ));
        break;
      end
    end
    dbg_set(d, 1'b0);
    wait_ack(d, 1'b0, 4, "acknowledge fall after the request fell");
    settle("request released: the software requests served");
    check(env.mon.settled[d] == ModeMemRet, $sformatf(
          "PD%0d settled at %0d after the request fell, expected MEM_RET", d, env.mon.settled[d]));
    check(dbg.c_swoff > 0, "no software request below ON under the hold (cover point)");
    env.check_status();
    wkdv_finish();
  endtask
endclass
